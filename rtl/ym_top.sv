// Yuma-LDPC top level

module ym_top
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter int unsigned DEC_CORES = 2,
  parameter int unsigned HARQ_CELLS = 8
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
  logic harq_part_release;
  logic [HARQ_CELL_W-1:0] harq_part_release_cell;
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

  // Encode ring registers, state and events
  logic enc_enable;
  logic [AXI_ADDR_W-1:0] enc_desc_base;
  logic [16:0] enc_desc_size;
  logic [15:0] enc_desc_prod;
  logic [AXI_ADDR_W-1:0] enc_cmpl_base;
  logic [16:0] enc_cmpl_size;
  logic [15:0] enc_cmpl_cons;
  logic enc_srst_request;
  logic enc_srst_active;
  logic enc_srst_quiesce;
  logic enc_srst_clear;
  logic enc_busy;
  logic enc_halted;
  logic [15:0] enc_desc_cons;
  logic [15:0] enc_cmpl_prod;
  logic enc_cmpl_event;
  logic enc_cmpl_write_err;
  logic enc_halt_event;
  logic enc_desc_err_event;
  logic enc_read_err_event;
  logic enc_out_err_event;
  logic enc_perf_block;
  logic enc_axi_idle;
  logic enc_in_axi_idle;
  logic enc_out_axi_idle;

  // Encode pipeline channels
  logic tb_enc_in_valid;
  logic tb_enc_in_ready;
  ym_tb_ctx_t tb_enc_in;
  logic tb_enc_out_valid;
  logic tb_enc_out_ready;
  ym_tb_ctx_t tb_enc_out;
  logic enc_cb_valid;
  logic enc_cb_ready;
  ym_enc_cb_t enc_cb;
  logic enc_in_done_valid;
  logic enc_in_done_ready;
  ym_tb_done_t enc_in_done;
  logic enc_out_done_valid;
  logic enc_out_done_ready;
  ym_tb_done_t enc_out_done;

  // Host read sources in arbiter order
  localparam int unsigned HOST_RD_SOURCES = 3;
  localparam logic [AXI_ID_W-1:0] HOST_RD_IDS[HOST_RD_SOURCES] = '{
      HOST_ID_DESC,
      HOST_ID_ENC_DESC,
      HOST_ID_PAYLOAD
  };

  logic [HOST_RD_SOURCES-1:0] host_rd_block;
  logic [HOST_RD_SOURCES-1:0] host_rd_arvalid;
  logic [HOST_RD_SOURCES-1:0] host_rd_arready;
  logic [AXI_ADDR_W-1:0] host_rd_araddr[HOST_RD_SOURCES];
  logic [AXI_LEN_W-1:0] host_rd_arlen[HOST_RD_SOURCES];
  logic [HOST_RD_SOURCES-1:0] host_rd_rvalid;
  logic [HOST_RD_SOURCES-1:0] host_rd_rready;
  logic [AXI_ID_W-1:0] host_rd_rid;
  logic [AXI_DATA_W-1:0] host_rd_rdata;
  logic [1:0] host_rd_rresp;
  logic host_rd_rlast;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only a payload read can be withdrawn by a soft reset, so only its held flag is read
  logic [HOST_RD_SOURCES-1:0] host_rd_held;
  /* verilator lint_on UNUSEDSIGNAL */

  // Encode pipeline between its units
  logic enc_info_we;
  logic enc_info_side;
  logic [4:0] enc_info_col;
  logic [Z_MAX-1:0] enc_info_data;
  logic enc_blk_valid;
  logic enc_blk_ready;
  ym_enc_cb_t enc_blk;
  logic enc_blk_side;
  logic enc_info_release;
  logic enc_info_release_side;
  logic enc_cw_valid;
  logic enc_cw_ready;
  ym_enc_cb_t enc_cw;
  logic enc_cw_side;
  logic enc_cw_release;
  logic enc_cw_release_side;
  logic enc_cw_rd_en;
  logic enc_cw_rd_side;
  logic [7:0] enc_cw_rd_word;
  logic [2*ENC_SEG_BITS-1:0] enc_cw_rd_data;
  logic enc_bits_valid;
  logic enc_bits_ready;
  logic [ENC_SEG_BITS-1:0] enc_bits_data;
  logic [$clog2(ENC_SEG_BITS+1)-1:0] enc_bits_count;
  logic enc_bits_blk_last;
  logic enc_bits_tb_last;

  // Encode write requests
  logic enc_out_awvalid;
  logic enc_out_awready;
  logic [AXI_ADDR_W-1:0] enc_out_awaddr;
  logic [AXI_LEN_W-1:0] enc_out_awlen;
  logic enc_out_wvalid;
  logic enc_out_wready;
  logic [AXI_DATA_W-1:0] enc_out_wdata;
  logic [AXI_STRB_W-1:0] enc_out_wstrb;
  logic enc_out_wlast;
  logic enc_out_bvalid;
  logic enc_out_bready;
  logic [1:0] enc_out_bresp;
  logic enc_cmpl_awvalid;
  logic enc_cmpl_awready;
  logic [AXI_ADDR_W-1:0] enc_cmpl_awaddr;
  logic [AXI_LEN_W-1:0] enc_cmpl_awlen;
  logic enc_cmpl_wvalid;
  logic enc_cmpl_wready;
  logic [AXI_DATA_W-1:0] enc_cmpl_wdata;
  logic [AXI_STRB_W-1:0] enc_cmpl_wstrb;
  logic enc_cmpl_wlast;
  logic enc_cmpl_bvalid;
  logic enc_cmpl_bready;
  logic [1:0] enc_cmpl_bresp;

  // Decoder activity, left for a performance monitor with no register yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEC_CORES-1:0] dec_busy;
  logic [DEC_CORES-1:0] dec_issue;
  logic [DEC_CORES-1:0] dec_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  // Let the soft reset wait for the AXI masters only, never for a core, because a core can
  // wait forever for a side that the quiesced intake no longer completes
  assign axi_idle = harq_axi_idle && out_axi_idle && soft_axi_idle;

  // Let the encode soft reset wait only for the bursts of the encode IDs. A payload read that
  // the arbiter already shows on the master must be taken before the clear withdraws it.
  assign enc_axi_idle = enc_in_axi_idle && enc_out_axi_idle && !host_rd_held[2];

  // Hold the dispatch while either the output order or the soft order is full
  assign order_full = out_order_full || soft_order_full;

  // Count the blocks each core hands to the output
  assign core_block = dec_res_valid & dec_res_ready;


  /* verilator lint_off PINCONNECTEMPTY */
  // Descriptors, registers and completions. The read arbiter gives the ID and the fixed
  // burst attributes of the descriptor reads.
  ym_front #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(DUAL_ISSUE),
    .HARQ_COMPAND(HARQ_COMPAND),
    .DEC_CORES(DEC_CORES),
    .HARQ_CELLS(HARQ_CELLS)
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
    .o_m_axi_host_arvalid(host_rd_arvalid[0]),
    .i_m_axi_host_arready(host_rd_arready[0]),
    .o_m_axi_host_arid(),
    .o_m_axi_host_araddr(host_rd_araddr[0]),
    .o_m_axi_host_arlen(host_rd_arlen[0]),
    .o_m_axi_host_arsize(),
    .o_m_axi_host_arburst(),
    .o_m_axi_host_arcache(),
    .o_m_axi_host_arprot(),
    .i_m_axi_host_rvalid(host_rd_rvalid[0]),
    .o_m_axi_host_rready(host_rd_rready[0]),
    .i_m_axi_host_rid(host_rd_rid),
    .i_m_axi_host_rdata(host_rd_rdata),
    .i_m_axi_host_rresp(host_rd_rresp),
    .i_m_axi_host_rlast(host_rd_rlast),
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
    .i_part_release(harq_part_release),
    .i_part_release_cell(harq_part_release_cell),
    .o_time_load(time_load),
    .o_time_value(time_value),
    .i_time(budget_time),
    .o_reserve_unit(reserve_unit),
    .i_iter_cycles(iter_cycles),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(axi_idle),
    .o_enc_enable(enc_enable),
    .o_enc_desc_base(enc_desc_base),
    .o_enc_desc_size(enc_desc_size),
    .o_enc_desc_prod(enc_desc_prod),
    .o_enc_cmpl_base(enc_cmpl_base),
    .o_enc_cmpl_size(enc_cmpl_size),
    .o_enc_cmpl_cons(enc_cmpl_cons),
    .o_enc_srst_request(enc_srst_request),
    .i_enc_srst_active(enc_srst_active),
    .i_enc_srst_clear(enc_srst_clear),
    .i_enc_busy(enc_busy),
    .i_enc_halted(enc_halted),
    .i_enc_desc_cons(enc_desc_cons),
    .i_enc_cmpl_prod(enc_cmpl_prod),
    .i_enc_cmpl_event(enc_cmpl_event),
    .i_enc_cmpl_write_err(enc_cmpl_write_err),
    .i_enc_halt_event(enc_halt_event),
    .i_enc_desc_err_event(enc_desc_err_event),
    .i_enc_read_err_event(enc_read_err_event),
    .i_enc_out_err_event(enc_out_err_event),
    .i_enc_perf_block(enc_perf_block),
    .o_irq(o_irq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Host read arbiter
  ym_host_rd_arb #(
    .SOURCES(HOST_RD_SOURCES),
    .SOURCE_IDS(HOST_RD_IDS)
  ) u_host_rd_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_block(host_rd_block),
    .i_arvalid(host_rd_arvalid),
    .o_arready(host_rd_arready),
    .i_araddr(host_rd_araddr),
    .i_arlen(host_rd_arlen),
    .o_rvalid(host_rd_rvalid),
    .i_rready(host_rd_rready),
    .o_rid(host_rd_rid),
    .o_rdata(host_rd_rdata),
    .o_rresp(host_rd_rresp),
    .o_rlast(host_rd_rlast),
    .o_ar_held(host_rd_held),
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
    .i_m_axi_host_rlast(i_m_axi_host_rlast)
  );

  // Block only the payload reads in a soft reset. A descriptor fetch stops issuing by itself
  // and waits for every request it has raised, so blocking one raised just as the quiesce
  // starts would hold its soft reset forever.
  assign host_rd_block = {enc_srst_quiesce, 2'b00};

  // Encode descriptors, checks and completions
  ym_enc_front #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_enc_front (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_enable(enc_enable),
    .i_desc_base(enc_desc_base),
    .i_desc_size(enc_desc_size),
    .i_desc_prod(enc_desc_prod),
    .i_cmpl_base(enc_cmpl_base),
    .i_cmpl_size(enc_cmpl_size),
    .i_cmpl_cons(enc_cmpl_cons),
    .i_srst_request(enc_srst_request),
    .o_srst_active(enc_srst_active),
    .o_busy(enc_busy),
    .o_halted(enc_halted),
    .o_desc_cons(enc_desc_cons),
    .o_cmpl_prod(enc_cmpl_prod),
    .o_cmpl_event(enc_cmpl_event),
    .o_cmpl_write_err(enc_cmpl_write_err),
    .o_halt_event(enc_halt_event),
    .o_desc_err_event(enc_desc_err_event),
    .o_read_err_event(enc_read_err_event),
    .o_out_err_event(enc_out_err_event),
    .o_arvalid(host_rd_arvalid[1]),
    .i_arready(host_rd_arready[1]),
    .o_araddr(host_rd_araddr[1]),
    .o_arlen(host_rd_arlen[1]),
    .i_rvalid(host_rd_rvalid[1]),
    .o_rready(host_rd_rready[1]),
    .i_rid(host_rd_rid),
    .i_rdata(host_rd_rdata),
    .i_rresp(host_rd_rresp),
    .i_rlast(host_rd_rlast),
    .o_cmpl_awvalid(enc_cmpl_awvalid),
    .i_cmpl_awready(enc_cmpl_awready),
    .o_cmpl_awaddr(enc_cmpl_awaddr),
    .o_cmpl_awlen(enc_cmpl_awlen),
    .o_cmpl_wvalid(enc_cmpl_wvalid),
    .i_cmpl_wready(enc_cmpl_wready),
    .o_cmpl_wdata(enc_cmpl_wdata),
    .o_cmpl_wstrb(enc_cmpl_wstrb),
    .o_cmpl_wlast(enc_cmpl_wlast),
    .i_cmpl_bvalid(enc_cmpl_bvalid),
    .o_cmpl_bready(enc_cmpl_bready),
    .i_cmpl_bresp(enc_cmpl_bresp),
    .o_tb_in_valid(tb_enc_in_valid),
    .i_tb_in_ready(tb_enc_in_ready),
    .o_tb_in(tb_enc_in),
    .o_tb_out_valid(tb_enc_out_valid),
    .i_tb_out_ready(tb_enc_out_ready),
    .o_tb_out(tb_enc_out),
    .o_cb_valid(enc_cb_valid),
    .i_cb_ready(enc_cb_ready),
    .o_cb(enc_cb),
    .i_in_done_valid(enc_in_done_valid),
    .o_in_done_ready(enc_in_done_ready),
    .i_in_done(enc_in_done),
    .i_out_done_valid(enc_out_done_valid),
    .o_out_done_ready(enc_out_done_ready),
    .i_out_done(enc_out_done),
    .o_srst_quiesce(enc_srst_quiesce),
    .o_srst_clear(enc_srst_clear),
    .i_axi_idle(enc_axi_idle)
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
    .o_part_release(harq_part_release),
    .o_part_release_cell(harq_part_release_cell),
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

  // Payload reads, CRC attachment and segmentation
  ym_enc_in #(
    .Z_MAX(Z_MAX)
  ) u_enc_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(enc_srst_quiesce),
    .i_srst_clear(enc_srst_clear),
    .o_axi_idle(enc_in_axi_idle),
    .i_tb_valid(tb_enc_in_valid),
    .o_tb_ready(tb_enc_in_ready),
    .i_tb(tb_enc_in),
    .o_arvalid(host_rd_arvalid[2]),
    .i_arready(host_rd_arready[2]),
    .o_araddr(host_rd_araddr[2]),
    .o_arlen(host_rd_arlen[2]),
    .i_rvalid(host_rd_rvalid[2]),
    .o_rready(host_rd_rready[2]),
    .i_rdata(host_rd_rdata),
    .i_rresp(host_rd_rresp),
    .i_rlast(host_rd_rlast),
    .i_cb_valid(enc_cb_valid),
    .o_cb_ready(enc_cb_ready),
    .i_cb(enc_cb),
    .o_info_we(enc_info_we),
    .o_info_side(enc_info_side),
    .o_info_col(enc_info_col),
    .o_info_data(enc_info_data),
    .o_blk_valid(enc_blk_valid),
    .i_blk_ready(enc_blk_ready),
    .o_blk(enc_blk),
    .o_blk_side(enc_blk_side),
    .i_info_release(enc_info_release),
    .i_info_release_side(enc_info_release_side),
    .o_done_valid(enc_in_done_valid),
    .i_done_ready(enc_in_done_ready),
    .o_done(enc_in_done)
  );

  // LDPC encoding into the codeword buffer
  ym_enc_core #(
    .Z_MAX(Z_MAX)
  ) u_enc_core (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(enc_srst_quiesce),
    .i_srst_clear(enc_srst_clear),
    .i_info_we(enc_info_we),
    .i_info_side(enc_info_side),
    .i_info_col(enc_info_col),
    .i_info_data(enc_info_data),
    .i_blk_valid(enc_blk_valid),
    .o_blk_ready(enc_blk_ready),
    .i_blk(enc_blk),
    .i_blk_side(enc_blk_side),
    .o_info_release(enc_info_release),
    .o_info_release_side(enc_info_release_side),
    .o_cw_valid(enc_cw_valid),
    .i_cw_ready(enc_cw_ready),
    .o_cw(enc_cw),
    .o_cw_side(enc_cw_side),
    .i_cw_release(enc_cw_release),
    .i_cw_release_side(enc_cw_release_side),
    .i_cw_rd_en(enc_cw_rd_en),
    .i_cw_rd_side(enc_cw_rd_side),
    .i_cw_rd_word(enc_cw_rd_word),
    .o_cw_rd_data(enc_cw_rd_data)
  );

  // Bit selection and interleaving
  ym_enc_rm #(
    .Z_MAX(Z_MAX)
  ) u_enc_rm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(enc_srst_quiesce),
    .i_srst_clear(enc_srst_clear),
    .i_cw_valid(enc_cw_valid),
    .o_cw_ready(enc_cw_ready),
    .i_cw(enc_cw),
    .i_cw_side(enc_cw_side),
    .o_cw_release(enc_cw_release),
    .o_cw_release_side(enc_cw_release_side),
    .o_cw_rd_en(enc_cw_rd_en),
    .o_cw_rd_side(enc_cw_rd_side),
    .o_cw_rd_word(enc_cw_rd_word),
    .i_cw_rd_data(enc_cw_rd_data),
    .o_bits_valid(enc_bits_valid),
    .i_bits_ready(enc_bits_ready),
    .o_bits_data(enc_bits_data),
    .o_bits_count(enc_bits_count),
    .o_bits_blk_last(enc_bits_blk_last),
    .o_bits_tb_last(enc_bits_tb_last),
    .o_perf_block(enc_perf_block)
  );

  // Concatenation and write-out of the encoded bits
  ym_enc_out u_enc_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(enc_srst_quiesce),
    .i_srst_clear(enc_srst_clear),
    .o_axi_idle(enc_out_axi_idle),
    .i_tb_valid(tb_enc_out_valid),
    .o_tb_ready(tb_enc_out_ready),
    .i_tb(tb_enc_out),
    .i_bits_valid(enc_bits_valid),
    .o_bits_ready(enc_bits_ready),
    .i_bits_data(enc_bits_data),
    .i_bits_count(enc_bits_count),
    .i_bits_blk_last(enc_bits_blk_last),
    .i_bits_tb_last(enc_bits_tb_last),
    .o_awvalid(enc_out_awvalid),
    .i_awready(enc_out_awready),
    .o_awaddr(enc_out_awaddr),
    .o_awlen(enc_out_awlen),
    .o_wvalid(enc_out_wvalid),
    .i_wready(enc_out_wready),
    .o_wdata(enc_out_wdata),
    .o_wstrb(enc_out_wstrb),
    .o_wlast(enc_out_wlast),
    .i_bvalid(enc_out_bvalid),
    .o_bready(enc_out_bready),
    .i_bresp(enc_out_bresp),
    .o_done_valid(enc_out_done_valid),
    .i_done_ready(enc_out_done_ready),
    .o_done(enc_out_done)
  );


  // Host write sources in arbiter order
  localparam int unsigned HOST_WR_SOURCES = 5;
  localparam logic [AXI_ID_W-1:0] HOST_WR_IDS[HOST_WR_SOURCES] = '{
      HOST_ID_OUT,
      HOST_ID_CMPL,
      HOST_ID_SOFT,
      HOST_ID_ENC_OUT,
      HOST_ID_ENC_CMPL
  };

  logic [HOST_WR_SOURCES-1:0] host_wr_block;
  logic [HOST_WR_SOURCES-1:0] host_wr_awvalid;
  logic [HOST_WR_SOURCES-1:0] host_wr_awready;
  logic [AXI_ADDR_W-1:0] host_wr_awaddr[HOST_WR_SOURCES];
  logic [AXI_LEN_W-1:0] host_wr_awlen[HOST_WR_SOURCES];
  logic [HOST_WR_SOURCES-1:0] host_wr_wvalid;
  logic [HOST_WR_SOURCES-1:0] host_wr_wready;
  logic [AXI_DATA_W-1:0] host_wr_wdata[HOST_WR_SOURCES];
  logic [AXI_STRB_W-1:0] host_wr_wstrb[HOST_WR_SOURCES];
  logic [HOST_WR_SOURCES-1:0] host_wr_wlast;
  logic [HOST_WR_SOURCES-1:0] host_wr_bvalid;
  logic [HOST_WR_SOURCES-1:0] host_wr_bready;
  logic [1:0] host_wr_bresp[HOST_WR_SOURCES];

  assign host_wr_block = {enc_srst_quiesce, enc_srst_quiesce, {3{srst_quiesce}}};
  assign host_wr_awvalid = {enc_cmpl_awvalid, enc_out_awvalid, soft_awvalid, cmpl_awvalid, out_awvalid};
  assign {enc_cmpl_awready, enc_out_awready, soft_awready, cmpl_awready, out_awready} = host_wr_awready;
  assign host_wr_awaddr = '{out_awaddr, cmpl_awaddr, soft_awaddr, enc_out_awaddr, enc_cmpl_awaddr};
  assign host_wr_awlen = '{out_awlen, cmpl_awlen, soft_awlen, enc_out_awlen, enc_cmpl_awlen};
  assign host_wr_wvalid = {enc_cmpl_wvalid, enc_out_wvalid, soft_wvalid, cmpl_wvalid, out_wvalid};
  assign {enc_cmpl_wready, enc_out_wready, soft_wready, cmpl_wready, out_wready} = host_wr_wready;
  assign host_wr_wdata = '{out_wdata, cmpl_wdata, soft_wdata, enc_out_wdata, enc_cmpl_wdata};
  assign host_wr_wstrb = '{out_wstrb, cmpl_wstrb, soft_wstrb, enc_out_wstrb, enc_cmpl_wstrb};
  assign host_wr_wlast = {enc_cmpl_wlast, enc_out_wlast, soft_wlast, cmpl_wlast, out_wlast};
  assign {enc_cmpl_bvalid, enc_out_bvalid, soft_bvalid, cmpl_bvalid, out_bvalid} = host_wr_bvalid;
  assign host_wr_bready = {enc_cmpl_bready, enc_out_bready, soft_bready, cmpl_bready, out_bready};
  assign out_bresp = host_wr_bresp[0];
  assign cmpl_bresp = host_wr_bresp[1];
  assign soft_bresp = host_wr_bresp[2];
  assign enc_out_bresp = host_wr_bresp[3];
  assign enc_cmpl_bresp = host_wr_bresp[4];

  // Host write arbiter
  ym_host_wr_arb #(
    .SOURCES(HOST_WR_SOURCES),
    .SOURCE_IDS(HOST_WR_IDS)
  ) u_host_wr_arb (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_block(host_wr_block),
    .i_awvalid(host_wr_awvalid),
    .o_awready(host_wr_awready),
    .i_awaddr(host_wr_awaddr),
    .i_awlen(host_wr_awlen),
    .i_wvalid(host_wr_wvalid),
    .o_wready(host_wr_wready),
    .i_wdata(host_wr_wdata),
    .i_wstrb(host_wr_wstrb),
    .i_wlast(host_wr_wlast),
    .o_bvalid(host_wr_bvalid),
    .i_bready(host_wr_bready),
    .o_bresp(host_wr_bresp),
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

  // A soft reset clears its sources only after the arbiters' response stages have handed them
  // every response of theirs
  a_srst_responses_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    srst_clear |-> !host_rd_rvalid[0] && host_wr_bvalid[2:0] == '0);
  a_enc_srst_responses_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enc_srst_clear |-> host_rd_rvalid[2:1] == '0 && host_wr_bvalid[4:3] == '0);
`endif

endmodule
