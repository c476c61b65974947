// Yuma-LDPC top level

module ym_top
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter int unsigned DEC_CORES = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Register slave
  input  logic i_s_axil_awvalid,
  output logic o_s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic i_s_axil_wvalid,
  output logic o_s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  output logic o_s_axil_bvalid,
  input  logic i_s_axil_bready,
  output logic [1:0] o_s_axil_bresp,
  input  logic i_s_axil_arvalid,
  output logic o_s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  output logic o_s_axil_rvalid,
  input  logic i_s_axil_rready,
  output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  output logic [1:0] o_s_axil_rresp,

  // Host master
  output logic o_m_axi_host_awvalid,
  input  logic i_m_axi_host_awready,
  output logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_host_awlen,
  output logic [2:0] o_m_axi_host_awsize,
  output logic [1:0] o_m_axi_host_awburst,
  output logic [3:0] o_m_axi_host_awcache,
  output logic [2:0] o_m_axi_host_awprot,
  output logic o_m_axi_host_wvalid,
  input  logic i_m_axi_host_wready,
  output logic [AXI_DATA_W-1:0] o_m_axi_host_wdata,
  output logic [AXI_STRB_W-1:0] o_m_axi_host_wstrb,
  output logic o_m_axi_host_wlast,
  input  logic i_m_axi_host_bvalid,
  output logic o_m_axi_host_bready,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input  logic [1:0] i_m_axi_host_bresp,
  output logic o_m_axi_host_arvalid,
  input  logic i_m_axi_host_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_host_arlen,
  output logic [2:0] o_m_axi_host_arsize,
  output logic [1:0] o_m_axi_host_arburst,
  output logic [3:0] o_m_axi_host_arcache,
  output logic [2:0] o_m_axi_host_arprot,
  input  logic i_m_axi_host_rvalid,
  output logic o_m_axi_host_rready,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input  logic [1:0] i_m_axi_host_rresp,
  input  logic i_m_axi_host_rlast,

  // HARQ master
  output logic o_m_axi_harq_awvalid,
  input  logic i_m_axi_harq_awready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  output logic [2:0] o_m_axi_harq_awsize,
  output logic [1:0] o_m_axi_harq_awburst,
  output logic [3:0] o_m_axi_harq_awcache,
  output logic [2:0] o_m_axi_harq_awprot,
  output logic o_m_axi_harq_wvalid,
  input  logic i_m_axi_harq_wready,
  output logic [AXI_DATA_W-1:0] o_m_axi_harq_wdata,
  output logic [AXI_STRB_W-1:0] o_m_axi_harq_wstrb,
  output logic o_m_axi_harq_wlast,
  input  logic i_m_axi_harq_bvalid,
  output logic o_m_axi_harq_bready,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_bid,
  input  logic [1:0] i_m_axi_harq_bresp,
  output logic o_m_axi_harq_arvalid,
  input  logic i_m_axi_harq_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen,
  output logic [2:0] o_m_axi_harq_arsize,
  output logic [1:0] o_m_axi_harq_arburst,
  output logic [3:0] o_m_axi_harq_arcache,
  output logic [2:0] o_m_axi_harq_arprot,
  input  logic i_m_axi_harq_rvalid,
  output logic o_m_axi_harq_rready,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata,
  input  logic [1:0] i_m_axi_harq_rresp,
  input  logic i_m_axi_harq_rlast,

  // LLR stream
  input  logic i_s_axis_llr_tvalid,
  output logic o_s_axis_llr_tready,
  input  logic [AXI_DATA_W-1:0] i_s_axis_llr_tdata,
  input  logic [TAG_W-1:0] i_s_axis_llr_tuser,
  input  logic i_s_axis_llr_tlast,

  output logic o_irq
);

  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;

  // Unit channels
  logic tb_ing_valid;
  logic tb_ing_ready;
  ym_tb_ctx_t tb_ing;
  logic tb_harq_valid;
  logic tb_harq_ready;
  ym_tb_ctx_t tb_harq;
  logic tb_out_valid;
  logic tb_out_ready;
  ym_tb_ctx_t tb_out;
  logic tb_soft_valid;
  logic tb_soft_ready;
  ym_tb_ctx_t tb_soft;
  logic cb_rrec_valid;
  logic cb_rrec_ready;
  ym_cb_ctx_t cb_rrec;
  logic ing_done_valid;
  logic ing_done_ready;
  ym_tb_done_t ing_done;
  logic harq_done_valid;
  logic harq_done_ready;
  ym_tb_done_t harq_done;
  logic out_done_valid;
  logic out_done_ready;
  ym_tb_done_t out_done;
  logic soft_done_valid;
  logic soft_done_ready;
  ym_tb_done_t soft_done;
  logic cb_status_valid;
  logic cb_status_ready;
  ym_cb_status_t cb_status;
  logic seg_valid;
  logic seg_ready;
  ym_seg_t seg;
  logic drain_blk_valid;
  logic drain_blk_ready;
  ym_blk_t drain_blk;
  logic drain_word_valid;
  logic drain_word_ready;
  ym_word_t drain_word;
  logic ch_blk_valid;
  logic ch_blk_ready;
  ym_blk_t ch_blk;
  logic ch_word_valid;
  logic ch_word_ready;
  ym_word_t ch_word;

  // Dispatch to the cores and their results
  logic [DEC_CORES-1:0] dec_blk_valid;
  logic [DEC_CORES-1:0] dec_blk_ready;
  ym_dec_blk_t dec_blk[DEC_CORES];
  logic [DEC_CORES-1:0] dec_res_valid;
  logic [DEC_CORES-1:0] dec_res_ready;
  ym_cb_result_t dec_res[DEC_CORES];
  logic [DEC_CORES-1:0] dec_col_valid;
  logic [DEC_CORES-1:0] dec_col_ready;
  logic [Z_MAX-1:0] dec_col_data[DEC_CORES];
  logic [4:0] dec_col_index[DEC_CORES];
  logic [DEC_CORES-1:0] dec_col_last;
  logic order_push;
  logic [CORE_W-1:0] order_core;
  logic order_soft;
  logic order_full;
  logic out_order_full;
  logic soft_order_full;

  // Channel-buffer read ports, one pair per core
  logic [DEC_CORES-1:0] ch_rd0_en;
  logic [DEC_CORES-1:0] ch_rd0_side;
  logic [COL_W-1:0] ch_rd0_col[DEC_CORES];
  logic [Z_MAX*CH_W-1:0] ch_rd0_data[DEC_CORES];
  logic [DEC_CORES-1:0] ch_rd1_en;
  logic [DEC_CORES-1:0] ch_rd1_side;
  logic [COL_W-1:0] ch_rd1_col[DEC_CORES];
  logic [Z_MAX*CH_W-1:0] ch_rd1_data[DEC_CORES];
  logic [DEC_CORES-1:0] dec_release;
  logic [DEC_CORES-1:0] dec_release_side;
  logic [1:0] side_complete[DEC_CORES];

  // Drains of soft_en blocks, one set per core
  logic [DEC_CORES-1:0] soft_req;
  ym_cb_ctx_t soft_ctx[DEC_CORES];
  logic [DEC_CORES-1:0] soft_grant;
  logic [DEC_CORES-1:0] soft_col_valid;
  logic [Z_MAX*LLR_W-1:0] soft_col_data[DEC_CORES];
  logic [COL_W-1:0] soft_col_index[DEC_CORES];
  logic [DEC_CORES-1:0] soft_col_last;

  // Host write requests
  logic out_awvalid;
  logic out_awready;
  logic [AXI_ADDR_W-1:0] out_awaddr;
  logic [AXI_LEN_W-1:0] out_awlen;
  logic out_wvalid;
  logic out_wready;
  logic [AXI_DATA_W-1:0] out_wdata;
  logic [AXI_STRB_W-1:0] out_wstrb;
  logic out_wlast;
  logic out_bvalid;
  logic out_bready;
  logic [1:0] out_bresp;
  logic cmpl_awvalid;
  logic cmpl_awready;
  logic [AXI_ADDR_W-1:0] cmpl_awaddr;
  logic [AXI_LEN_W-1:0] cmpl_awlen;
  logic cmpl_wvalid;
  logic cmpl_wready;
  logic [AXI_DATA_W-1:0] cmpl_wdata;
  logic [AXI_STRB_W-1:0] cmpl_wstrb;
  logic cmpl_wlast;
  logic cmpl_bvalid;
  logic cmpl_bready;
  logic [1:0] cmpl_bresp;
  logic soft_awvalid;
  logic soft_awready;
  logic [AXI_ADDR_W-1:0] soft_awaddr;
  logic [AXI_LEN_W-1:0] soft_awlen;
  logic soft_wvalid;
  logic soft_wready;
  logic [AXI_DATA_W-1:0] soft_wdata;
  logic [AXI_STRB_W-1:0] soft_wstrb;
  logic soft_wlast;
  logic soft_bvalid;
  logic soft_bready;
  logic [1:0] soft_bresp;

  // Soft reset and events
  logic srst_quiesce;
  logic srst_clear;
  logic harq_axi_idle;
  logic out_axi_idle;
  logic soft_axi_idle;
  logic axi_idle;
  logic perf_soft_block;
  logic tag_drop;
  logic [DEC_CORES-1:0] iter_done;
  logic [DEC_CORES-1:0] core_block;

  // Iteration budget
  logic [TIME_W-1:0] budget_time;
  logic time_load;
  logic [TIME_W-1:0] time_value;
  logic [RESV_UNIT_W-1:0] reserve_unit;
  logic [DEC_CORES-1:0] core_start;
  logic [BLK_AFTER_W-1:0] core_after[DEC_CORES];
  logic [SLOT_IDX_W-1:0] core_slot[DEC_CORES];
  logic [RESV_W-1:0] core_reserve[DEC_CORES];
  logic [15:0] iter_cycles[DEC_CORES];

  // Decoder activity, left for a performance monitor with no register yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEC_CORES-1:0] dec_busy;
  logic [DEC_CORES-1:0] dec_issue;
  logic [DEC_CORES-1:0] dec_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  // Let the soft reset wait for the AXI masters only, never for a core, because a core can
  // wait forever for a side that the quiesced intake no longer completes
  assign axi_idle = harq_axi_idle && out_axi_idle && soft_axi_idle;

  // Hold the dispatch while either the output order or the soft order is full
  assign order_full = out_order_full || soft_order_full;

  // Count the blocks each core hands to the output
  assign core_block = dec_res_valid & dec_res_ready;


  // Descriptors, registers and completions
  ym_front #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(DUAL_ISSUE),
    .HARQ_COMPAND(HARQ_COMPAND),
    .DEC_CORES(DEC_CORES)
  ) u_front (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr(i_s_axil_awaddr),
    .i_s_axil_wvalid(i_s_axil_wvalid),
    .o_s_axil_wready(o_s_axil_wready),
    .i_s_axil_wdata(i_s_axil_wdata),
    .i_s_axil_wstrb(i_s_axil_wstrb),
    .o_s_axil_bvalid(o_s_axil_bvalid),
    .i_s_axil_bready(i_s_axil_bready),
    .o_s_axil_bresp(o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .i_s_axil_araddr(i_s_axil_araddr),
    .o_s_axil_rvalid(o_s_axil_rvalid),
    .i_s_axil_rready(i_s_axil_rready),
    .o_s_axil_rdata(o_s_axil_rdata),
    .o_s_axil_rresp(o_s_axil_rresp),
    .o_m_axi_host_arvalid(o_m_axi_host_arvalid),
    .i_m_axi_host_arready(i_m_axi_host_arready),
    .o_m_axi_host_arid(o_m_axi_host_arid),
    .o_m_axi_host_araddr(o_m_axi_host_araddr),
    .o_m_axi_host_arlen(o_m_axi_host_arlen),
    .o_m_axi_host_arsize(o_m_axi_host_arsize),
    .o_m_axi_host_arburst(o_m_axi_host_arburst),
    .o_m_axi_host_arcache(o_m_axi_host_arcache),
    .o_m_axi_host_arprot(o_m_axi_host_arprot),
    .i_m_axi_host_rvalid(i_m_axi_host_rvalid),
    .o_m_axi_host_rready(o_m_axi_host_rready),
    .i_m_axi_host_rid(i_m_axi_host_rid),
    .i_m_axi_host_rdata(i_m_axi_host_rdata),
    .i_m_axi_host_rresp(i_m_axi_host_rresp),
    .i_m_axi_host_rlast(i_m_axi_host_rlast),
    .o_cmpl_awvalid(cmpl_awvalid),
    .i_cmpl_awready(cmpl_awready),
    .o_cmpl_awaddr(cmpl_awaddr),
    .o_cmpl_awlen(cmpl_awlen),
    .o_cmpl_wvalid(cmpl_wvalid),
    .i_cmpl_wready(cmpl_wready),
    .o_cmpl_wdata(cmpl_wdata),
    .o_cmpl_wstrb(cmpl_wstrb),
    .o_cmpl_wlast(cmpl_wlast),
    .i_cmpl_bvalid(cmpl_bvalid),
    .o_cmpl_bready(cmpl_bready),
    .i_cmpl_bresp(cmpl_bresp),
    .o_tb_ing_valid(tb_ing_valid),
    .i_tb_ing_ready(tb_ing_ready),
    .o_tb_ing(tb_ing),
    .o_tb_harq_valid(tb_harq_valid),
    .i_tb_harq_ready(tb_harq_ready),
    .o_tb_harq(tb_harq),
    .o_tb_out_valid(tb_out_valid),
    .i_tb_out_ready(tb_out_ready),
    .o_tb_out(tb_out),
    .o_tb_soft_valid(tb_soft_valid),
    .i_tb_soft_ready(tb_soft_ready),
    .o_tb_soft(tb_soft),
    .o_cb_rrec_valid(cb_rrec_valid),
    .i_cb_rrec_ready(cb_rrec_ready),
    .o_cb_rrec(cb_rrec),
    .i_ing_done_valid(ing_done_valid),
    .o_ing_done_ready(ing_done_ready),
    .i_ing_done(ing_done),
    .i_harq_done_valid(harq_done_valid),
    .o_harq_done_ready(harq_done_ready),
    .i_harq_done(harq_done),
    .i_out_done_valid(out_done_valid),
    .o_out_done_ready(out_done_ready),
    .i_out_done(out_done),
    .i_soft_done_valid(soft_done_valid),
    .o_soft_done_ready(soft_done_ready),
    .i_soft_done(soft_done),
    .i_cb_status_valid(cb_status_valid),
    .o_cb_status_ready(cb_status_ready),
    .i_cb_status(cb_status),
    .i_tag_drop(tag_drop),
    .i_perf_block(cb_status_valid && cb_status_ready),
    .i_perf_core_block(core_block),
    .i_perf_iter(iter_done),
    .i_perf_soft_block(perf_soft_block),
    .o_time_load(time_load),
    .o_time_value(time_value),
    .i_time(budget_time),
    .o_reserve_unit(reserve_unit),
    .i_iter_cycles(iter_cycles),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(axi_idle),
    .o_irq(o_irq)
  );

  // Stream intake and de-interleaving
  ym_ingress #(
    .Z_MAX(Z_MAX)
  ) u_ingress (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_s_axis_llr_tvalid(i_s_axis_llr_tvalid),
    .o_s_axis_llr_tready(o_s_axis_llr_tready),
    .i_s_axis_llr_tdata(i_s_axis_llr_tdata),
    .i_s_axis_llr_tuser(i_s_axis_llr_tuser),
    .i_s_axis_llr_tlast(i_s_axis_llr_tlast),
    .i_tb_ing_valid(tb_ing_valid),
    .o_tb_ing_ready(tb_ing_ready),
    .i_tb_ing(tb_ing),
    .o_seg_valid(seg_valid),
    .i_seg_ready(seg_ready),
    .o_seg(seg),
    .o_ing_done_valid(ing_done_valid),
    .i_ing_done_ready(ing_done_ready),
    .o_ing_done(ing_done),
    .o_tag_drop(tag_drop)
  );

  // Rate recovery into the soft buffer
  ym_rrec #(
    .Z_MAX(Z_MAX)
  ) u_rrec (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_cb_rrec_valid(cb_rrec_valid),
    .o_cb_rrec_ready(cb_rrec_ready),
    .i_cb_rrec(cb_rrec),
    .i_seg_valid(seg_valid),
    .o_seg_ready(seg_ready),
    .i_seg(seg),
    .o_drain_blk_valid(drain_blk_valid),
    .i_drain_blk_ready(drain_blk_ready),
    .o_drain_blk(drain_blk),
    .o_drain_word_valid(drain_word_valid),
    .i_drain_word_ready(drain_word_ready),
    .o_drain_word(drain_word)
  );

  // HARQ combining
  ym_harq #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_harq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(harq_axi_idle),
    .i_tb_harq_valid(tb_harq_valid),
    .o_tb_harq_ready(tb_harq_ready),
    .i_tb_harq(tb_harq),
    .i_drain_blk_valid(drain_blk_valid),
    .o_drain_blk_ready(drain_blk_ready),
    .i_drain_blk(drain_blk),
    .i_drain_word_valid(drain_word_valid),
    .o_drain_word_ready(drain_word_ready),
    .i_drain_word(drain_word),
    .o_ch_blk_valid(ch_blk_valid),
    .i_ch_blk_ready(ch_blk_ready),
    .o_ch_blk(ch_blk),
    .o_ch_word_valid(ch_word_valid),
    .i_ch_word_ready(ch_word_ready),
    .o_ch_word(ch_word),
    .o_harq_done_valid(harq_done_valid),
    .i_harq_done_ready(harq_done_ready),
    .o_harq_done(harq_done),
    .o_m_axi_harq_awvalid(o_m_axi_harq_awvalid),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .o_m_axi_harq_awid(o_m_axi_harq_awid),
    .o_m_axi_harq_awaddr(o_m_axi_harq_awaddr),
    .o_m_axi_harq_awlen(o_m_axi_harq_awlen),
    .o_m_axi_harq_awsize(o_m_axi_harq_awsize),
    .o_m_axi_harq_awburst(o_m_axi_harq_awburst),
    .o_m_axi_harq_awcache(o_m_axi_harq_awcache),
    .o_m_axi_harq_awprot(o_m_axi_harq_awprot),
    .o_m_axi_harq_wvalid(o_m_axi_harq_wvalid),
    .i_m_axi_harq_wready(i_m_axi_harq_wready),
    .o_m_axi_harq_wdata(o_m_axi_harq_wdata),
    .o_m_axi_harq_wstrb(o_m_axi_harq_wstrb),
    .o_m_axi_harq_wlast(o_m_axi_harq_wlast),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .o_m_axi_harq_bready(o_m_axi_harq_bready),
    .i_m_axi_harq_bid(i_m_axi_harq_bid),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .o_m_axi_harq_arvalid(o_m_axi_harq_arvalid),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .o_m_axi_harq_arid(o_m_axi_harq_arid),
    .o_m_axi_harq_araddr(o_m_axi_harq_araddr),
    .o_m_axi_harq_arlen(o_m_axi_harq_arlen),
    .o_m_axi_harq_arsize(o_m_axi_harq_arsize),
    .o_m_axi_harq_arburst(o_m_axi_harq_arburst),
    .o_m_axi_harq_arcache(o_m_axi_harq_arcache),
    .o_m_axi_harq_arprot(o_m_axi_harq_arprot),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .o_m_axi_harq_rready(o_m_axi_harq_rready),
    .i_m_axi_harq_rid(i_m_axi_harq_rid),
    .i_m_axi_harq_rdata(i_m_axi_harq_rdata),
    .i_m_axi_harq_rresp(i_m_axi_harq_rresp),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast)
  );

  // Channel-buffer pool and dispatch
  ym_chbuf #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_chbuf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_ch_blk_valid(ch_blk_valid),
    .o_ch_blk_ready(ch_blk_ready),
    .i_ch_blk(ch_blk),
    .i_ch_word_valid(ch_word_valid),
    .o_ch_word_ready(ch_word_ready),
    .i_ch_word(ch_word),
    .o_dec_blk_valid(dec_blk_valid),
    .i_dec_blk_ready(dec_blk_ready),
    .o_dec_blk(dec_blk),
    .o_order_push(order_push),
    .o_order_core(order_core),
    .o_order_soft(order_soft),
    .i_order_full(order_full),
    .i_ch_rd0_en(ch_rd0_en),
    .i_ch_rd0_side(ch_rd0_side),
    .i_ch_rd0_col(ch_rd0_col),
    .o_ch_rd0_data(ch_rd0_data),
    .i_ch_rd1_en(ch_rd1_en),
    .i_ch_rd1_side(ch_rd1_side),
    .i_ch_rd1_col(ch_rd1_col),
    .o_ch_rd1_data(ch_rd1_data),
    .i_dec_release(dec_release),
    .i_dec_release_side(dec_release_side),
    .o_side_complete(side_complete)
  );

  // Time base and reserves
  ym_budget #(
    .DEC_CORES(DEC_CORES)
  ) u_budget (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_time_load(time_load),
    .i_time_value(time_value),
    .o_time(budget_time),
    .i_reserve_unit(reserve_unit),
    .i_start(core_start),
    .i_start_slot(core_slot),
    .i_start_after(core_after),
    .i_core_slot(core_slot),
    .o_reserve(core_reserve)
  );

  // Decoder cores
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    ym_dec #(
      .Z_MAX(Z_MAX),
      .DUAL_ISSUE(DUAL_ISSUE)
    ) u_dec (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_srst_clear(srst_clear),
      .i_dec_blk_valid(dec_blk_valid[c]),
      .o_dec_blk_ready(dec_blk_ready[c]),
      .i_dec_blk(dec_blk[c]),
      .i_time(budget_time),
      .i_reserve(core_reserve[c]),
      .o_budget_slot(core_slot[c]),
      .o_budget_start(core_start[c]),
      .o_budget_after(core_after[c]),
      .o_iter_cycles(iter_cycles[c]),
      .o_ch_rd0_en(ch_rd0_en[c]),
      .o_ch_rd0_side(ch_rd0_side[c]),
      .o_ch_rd0_col(ch_rd0_col[c]),
      .i_ch_rd0_data(ch_rd0_data[c]),
      .o_ch_rd1_en(ch_rd1_en[c]),
      .o_ch_rd1_side(ch_rd1_side[c]),
      .o_ch_rd1_col(ch_rd1_col[c]),
      .i_ch_rd1_data(ch_rd1_data[c]),
      .i_side_complete(side_complete[c]),
      .o_dec_release(dec_release[c]),
      .o_dec_release_side(dec_release_side[c]),
      .o_dec_res_valid(dec_res_valid[c]),
      .i_dec_res_ready(dec_res_ready[c]),
      .o_dec_res(dec_res[c]),
      .o_dec_col_valid(dec_col_valid[c]),
      .i_dec_col_ready(dec_col_ready[c]),
      .o_dec_col_data(dec_col_data[c]),
      .o_dec_col_index(dec_col_index[c]),
      .o_dec_col_last(dec_col_last[c]),
      .o_soft_req(soft_req[c]),
      .o_soft_ctx(soft_ctx[c]),
      .i_soft_grant(soft_grant[c]),
      .o_soft_col_valid(soft_col_valid[c]),
      .o_soft_col_data(soft_col_data[c]),
      .o_soft_col_index(soft_col_index[c]),
      .o_soft_col_last(soft_col_last[c]),
      .o_busy(dec_busy[c]),
      .o_iter_done(iter_done[c]),
      .o_issue(dec_issue[c]),
      .o_stall(dec_stall[c])
    );
  end

  // Transport-block assembly and write-out
  ym_out #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(out_axi_idle),
    .i_time(budget_time),
    .i_tb_out_valid(tb_out_valid),
    .o_tb_out_ready(tb_out_ready),
    .i_tb_out(tb_out),
    .i_dec_res_valid(dec_res_valid),
    .o_dec_res_ready(dec_res_ready),
    .i_dec_res(dec_res),
    .i_dec_col_valid(dec_col_valid),
    .o_dec_col_ready(dec_col_ready),
    .i_dec_col_data(dec_col_data),
    .i_dec_col_index(dec_col_index),
    .i_dec_col_last(dec_col_last),
    .i_order_push(order_push),
    .i_order_core(order_core),
    .o_order_full(out_order_full),
    .o_cb_status_valid(cb_status_valid),
    .i_cb_status_ready(cb_status_ready),
    .o_cb_status(cb_status),
    .o_out_done_valid(out_done_valid),
    .i_out_done_ready(out_done_ready),
    .o_out_done(out_done),
    .o_out_awvalid(out_awvalid),
    .i_out_awready(out_awready),
    .o_out_awaddr(out_awaddr),
    .o_out_awlen(out_awlen),
    .o_out_wvalid(out_wvalid),
    .i_out_wready(out_wready),
    .o_out_wdata(out_wdata),
    .o_out_wstrb(out_wstrb),
    .o_out_wlast(out_wlast),
    .i_out_bvalid(out_bvalid),
    .o_out_bready(out_bready),
    .i_out_bresp(out_bresp)
  );

  // Soft-output export
  ym_soft #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_soft (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(soft_axi_idle),
    .i_order_push(order_push),
    .i_order_core(order_core),
    .i_order_soft(order_soft),
    .o_soft_full(soft_order_full),
    .i_tb_soft_valid(tb_soft_valid),
    .o_tb_soft_ready(tb_soft_ready),
    .i_tb_soft(tb_soft),
    .i_soft_req(soft_req),
    .i_soft_ctx(soft_ctx),
    .o_soft_grant(soft_grant),
    .i_soft_col_valid(soft_col_valid),
    .i_soft_col_data(soft_col_data),
    .i_soft_col_index(soft_col_index),
    .i_soft_col_last(soft_col_last),
    .o_soft_done_valid(soft_done_valid),
    .i_soft_done_ready(soft_done_ready),
    .o_soft_done(soft_done),
    .o_perf_soft_block(perf_soft_block),
    .o_soft_awvalid(soft_awvalid),
    .i_soft_awready(soft_awready),
    .o_soft_awaddr(soft_awaddr),
    .o_soft_awlen(soft_awlen),
    .o_soft_wvalid(soft_wvalid),
    .i_soft_wready(soft_wready),
    .o_soft_wdata(soft_wdata),
    .o_soft_wstrb(soft_wstrb),
    .o_soft_wlast(soft_wlast),
    .i_soft_bvalid(soft_bvalid),
    .o_soft_bready(soft_bready),
    .i_soft_bresp(soft_bresp)
  );

  // Host write arbiter
  ym_host_wr_arb u_host_wr_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_out_awvalid(out_awvalid),
    .o_out_awready(out_awready),
    .i_out_awaddr(out_awaddr),
    .i_out_awlen(out_awlen),
    .i_out_wvalid(out_wvalid),
    .o_out_wready(out_wready),
    .i_out_wdata(out_wdata),
    .i_out_wstrb(out_wstrb),
    .i_out_wlast(out_wlast),
    .o_out_bvalid(out_bvalid),
    .i_out_bready(out_bready),
    .o_out_bresp(out_bresp),
    .i_cmpl_awvalid(cmpl_awvalid),
    .o_cmpl_awready(cmpl_awready),
    .i_cmpl_awaddr(cmpl_awaddr),
    .i_cmpl_awlen(cmpl_awlen),
    .i_cmpl_wvalid(cmpl_wvalid),
    .o_cmpl_wready(cmpl_wready),
    .i_cmpl_wdata(cmpl_wdata),
    .i_cmpl_wstrb(cmpl_wstrb),
    .i_cmpl_wlast(cmpl_wlast),
    .o_cmpl_bvalid(cmpl_bvalid),
    .i_cmpl_bready(cmpl_bready),
    .o_cmpl_bresp(cmpl_bresp),
    .i_soft_awvalid(soft_awvalid),
    .o_soft_awready(soft_awready),
    .i_soft_awaddr(soft_awaddr),
    .i_soft_awlen(soft_awlen),
    .i_soft_wvalid(soft_wvalid),
    .o_soft_wready(soft_wready),
    .i_soft_wdata(soft_wdata),
    .i_soft_wstrb(soft_wstrb),
    .i_soft_wlast(soft_wlast),
    .o_soft_bvalid(soft_bvalid),
    .i_soft_bready(soft_bready),
    .o_soft_bresp(soft_bresp),
    .o_m_axi_host_awvalid(o_m_axi_host_awvalid),
    .i_m_axi_host_awready(i_m_axi_host_awready),
    .o_m_axi_host_awid(o_m_axi_host_awid),
    .o_m_axi_host_awaddr(o_m_axi_host_awaddr),
    .o_m_axi_host_awlen(o_m_axi_host_awlen),
    .o_m_axi_host_awsize(o_m_axi_host_awsize),
    .o_m_axi_host_awburst(o_m_axi_host_awburst),
    .o_m_axi_host_awcache(o_m_axi_host_awcache),
    .o_m_axi_host_awprot(o_m_axi_host_awprot),
    .o_m_axi_host_wvalid(o_m_axi_host_wvalid),
    .i_m_axi_host_wready(i_m_axi_host_wready),
    .o_m_axi_host_wdata(o_m_axi_host_wdata),
    .o_m_axi_host_wstrb(o_m_axi_host_wstrb),
    .o_m_axi_host_wlast(o_m_axi_host_wlast),
    .i_m_axi_host_bvalid(i_m_axi_host_bvalid),
    .o_m_axi_host_bready(o_m_axi_host_bready),
    .i_m_axi_host_bid(i_m_axi_host_bid),
    .i_m_axi_host_bresp(i_m_axi_host_bresp)
  );

`ifndef SYNTHESIS
  a_one_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(dec_blk_valid & dec_blk_ready));
`endif

endmodule
