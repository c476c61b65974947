// Completion order proof of ym_front

module ym_front_order
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16,
  parameter int unsigned DEC_CORES = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic i_s_axil_awvalid,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic i_s_axil_wvalid,
  input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  input  logic i_s_axil_bready,
  input  logic i_s_axil_arvalid,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  input  logic i_s_axil_rready,

  input  logic i_m_axi_host_arready,
  input  logic i_m_axi_host_rvalid,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input  logic [1:0] i_m_axi_host_rresp,
  input  logic i_m_axi_host_rlast,

  input  logic i_cmpl_awready,
  input  logic i_cmpl_wready,
  input  logic i_cmpl_bvalid,
  input  logic [1:0] i_cmpl_bresp,

  input  logic i_tb_ing_ready,
  input  logic i_tb_harq_ready,
  input  logic i_tb_out_ready,
  input  logic i_cb_rrec_ready,
  input  logic i_tb_soft_ready,

  input  logic i_ing_done_valid,
  input  ym_tb_done_t i_ing_done,
  input  logic i_harq_done_valid,
  input  ym_tb_done_t i_harq_done,
  input  logic i_out_done_valid,
  input  ym_tb_done_t i_out_done,
  input  logic i_soft_done_valid,
  input  ym_tb_done_t i_soft_done,
  input  logic i_cb_status_valid,
  input  ym_cb_status_t i_cb_status,

  input  logic i_tag_drop,
  input  logic i_perf_block,
  input  logic i_perf_soft_block,
  input  logic [DEC_CORES-1:0] i_perf_core_block,
  input  logic [DEC_CORES-1:0] i_perf_iter,
  input  logic i_axi_idle,

  // Status and events of the encode direction
  input  logic i_enc_srst_active,
  input  logic i_enc_srst_clear,
  input  logic i_enc_busy,
  input  logic i_enc_halted,
  input  logic [15:0] i_enc_desc_cons,
  input  logic [15:0] i_enc_cmpl_prod,
  input  logic i_enc_cmpl_event,
  input  logic i_enc_cmpl_write_err,
  input  logic i_enc_halt_event,
  input  logic i_enc_desc_err_event,
  input  logic i_enc_read_err_event,
  input  logic i_enc_out_err_event,
  input  logic i_enc_perf_block,

  // Tag that marks the watched descriptor, and the choice of which one it is
  input  logic [TAG_W-1:0] i_watch_tag,
  input  logic i_watch_pick
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned INFO_DEPTH = 8;
  localparam int unsigned SLOTS = INFO_DEPTH + 2 + DESC_DEPTH;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned ENV_W = 6;
  localparam logic [4:0] DERIVE_IDLE = 5'd0;
  localparam logic [4:0] DERIVE_LAST = 5'd21;
  localparam logic [1:0] SRST_IDLE = 2'd0;
  localparam logic [1:0] SRST_CLEAR = 2'd3;

  logic o_s_axil_awready;
  logic o_s_axil_wready;
  logic o_s_axil_bvalid;
  logic [1:0] o_s_axil_bresp;
  logic o_s_axil_arready;
  logic o_s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] o_s_axil_rdata;
  logic [1:0] o_s_axil_rresp;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rready;
  logic cmpl_awvalid;
  logic [AXI_ADDR_W-1:0] cmpl_awaddr;
  logic [AXI_LEN_W-1:0] cmpl_awlen;
  logic cmpl_wvalid;
  logic [AXI_DATA_W-1:0] cmpl_wdata;
  logic [AXI_STRB_W-1:0] cmpl_wstrb;
  logic cmpl_wlast;
  logic cmpl_bready;
  logic tb_ing_valid;
  ym_tb_ctx_t tb_ing;
  logic tb_harq_valid;
  ym_tb_ctx_t tb_harq;
  logic tb_out_valid;
  ym_tb_ctx_t tb_out;
  logic tb_soft_valid;
  ym_tb_ctx_t tb_soft;
  logic soft_done_ready;
  logic cb_rrec_valid;
  ym_cb_ctx_t cb_rrec;
  logic ing_done_ready;
  logic harq_done_ready;
  logic out_done_ready;
  logic cb_status_ready;
  logic srst_quiesce;
  logic srst_clear;
  logic irq;
  logic enc_enable;
  logic [AXI_ADDR_W-1:0] enc_desc_base;
  logic [16:0] enc_desc_size;
  logic [15:0] enc_desc_prod;
  logic [AXI_ADDR_W-1:0] enc_cmpl_base;
  logic [16:0] enc_cmpl_size;
  logic [15:0] enc_cmpl_cons;
  logic enc_srst_request;

  ym_front #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(1'b1),
    .HARQ_COMPAND(1'b1),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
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
    .o_m_axi_host_arvalid(arvalid),
    .i_m_axi_host_arready(i_m_axi_host_arready),
    .o_m_axi_host_arid(arid),
    .o_m_axi_host_araddr(araddr),
    .o_m_axi_host_arlen(arlen),
    .o_m_axi_host_arsize(arsize),
    .o_m_axi_host_arburst(arburst),
    .o_m_axi_host_arcache(arcache),
    .o_m_axi_host_arprot(arprot),
    .i_m_axi_host_rvalid(i_m_axi_host_rvalid),
    .o_m_axi_host_rready(rready),
    .i_m_axi_host_rid(i_m_axi_host_rid),
    .i_m_axi_host_rdata(i_m_axi_host_rdata),
    .i_m_axi_host_rresp(i_m_axi_host_rresp),
    .i_m_axi_host_rlast(i_m_axi_host_rlast),
    .o_cmpl_awvalid(cmpl_awvalid),
    .i_cmpl_awready(i_cmpl_awready),
    .o_cmpl_awaddr(cmpl_awaddr),
    .o_cmpl_awlen(cmpl_awlen),
    .o_cmpl_wvalid(cmpl_wvalid),
    .i_cmpl_wready(i_cmpl_wready),
    .o_cmpl_wdata(cmpl_wdata),
    .o_cmpl_wstrb(cmpl_wstrb),
    .o_cmpl_wlast(cmpl_wlast),
    .i_cmpl_bvalid(i_cmpl_bvalid),
    .o_cmpl_bready(cmpl_bready),
    .i_cmpl_bresp(i_cmpl_bresp),
    .o_tb_ing_valid(tb_ing_valid),
    .i_tb_ing_ready(i_tb_ing_ready),
    .o_tb_ing(tb_ing),
    .o_tb_harq_valid(tb_harq_valid),
    .i_tb_harq_ready(i_tb_harq_ready),
    .o_tb_harq(tb_harq),
    .o_tb_out_valid(tb_out_valid),
    .i_tb_out_ready(i_tb_out_ready),
    .o_tb_out(tb_out),
    .o_tb_soft_valid(tb_soft_valid),
    .i_tb_soft_ready(i_tb_soft_ready),
    .o_tb_soft(tb_soft),
    .o_cb_rrec_valid(cb_rrec_valid),
    .i_cb_rrec_ready(i_cb_rrec_ready),
    .o_cb_rrec(cb_rrec),
    .i_ing_done_valid(i_ing_done_valid),
    .o_ing_done_ready(ing_done_ready),
    .i_ing_done(i_ing_done),
    .i_harq_done_valid(i_harq_done_valid),
    .o_harq_done_ready(harq_done_ready),
    .i_harq_done(i_harq_done),
    .i_out_done_valid(i_out_done_valid),
    .o_out_done_ready(out_done_ready),
    .i_out_done(i_out_done),
    .i_soft_done_valid(i_soft_done_valid),
    .o_soft_done_ready(soft_done_ready),
    .i_soft_done(i_soft_done),
    .i_cb_status_valid(i_cb_status_valid),
    .o_cb_status_ready(cb_status_ready),
    .i_cb_status(i_cb_status),
    .i_tag_drop(i_tag_drop),
    .i_perf_block(i_perf_block),
    .i_perf_core_block(i_perf_core_block),
    .i_perf_iter(i_perf_iter),
    .i_perf_soft_block(i_perf_soft_block),
    .i_part_release(1'b0),
    .i_part_release_cell('0),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(i_axi_idle),
    .o_enc_enable(enc_enable),
    .o_enc_desc_base(enc_desc_base),
    .o_enc_desc_size(enc_desc_size),
    .o_enc_desc_prod(enc_desc_prod),
    .o_enc_cmpl_base(enc_cmpl_base),
    .o_enc_cmpl_size(enc_cmpl_size),
    .o_enc_cmpl_cons(enc_cmpl_cons),
    .o_enc_srst_request(enc_srst_request),
    .i_enc_srst_active(i_enc_srst_active),
    .i_enc_srst_clear(i_enc_srst_clear),
    .i_enc_busy(i_enc_busy),
    .i_enc_halted(i_enc_halted),
    .i_enc_desc_cons(i_enc_desc_cons),
    .i_enc_cmpl_prod(i_enc_cmpl_prod),
    .i_enc_cmpl_event(i_enc_cmpl_event),
    .i_enc_cmpl_write_err(i_enc_cmpl_write_err),
    .i_enc_halt_event(i_enc_halt_event),
    .i_enc_desc_err_event(i_enc_desc_err_event),
    .i_enc_read_err_event(i_enc_read_err_event),
    .i_enc_out_err_event(i_enc_out_err_event),
    .i_enc_perf_block(i_enc_perf_block),
    .o_irq(irq)
  );

  // Reset in the first cycle and keep the watched tag constant
  logic init_r = 1'b1;
  logic armed_r = 1'b0;
  logic [TAG_W-1:0] watch_tag_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    armed_r <= armed_r || !i_rst_n;
    watch_tag_r <= i_watch_tag;
  end

  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  assume property (@(posedge i_clk) init_r || i_watch_tag == watch_tag_r);

  // Memory: descriptor data only for an outstanding read, responses in order
  logic [ENV_W-1:0] ar_open_r;
  logic [ENV_W-1:0] aw_open_r;
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic b_take;

  assign ar_take = arvalid && i_m_axi_host_arready;
  assign r_take = i_m_axi_host_rvalid && rready;
  assign aw_take = cmpl_awvalid && i_cmpl_awready;
  assign b_take = i_cmpl_bvalid && cmpl_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_open_r <= '0;
      aw_open_r <= '0;
    end else begin
      ar_open_r <= ar_open_r + ENV_W'(ar_take) - ENV_W'(r_take);
      aw_open_r <= aw_open_r + ENV_W'(aw_take) - ENV_W'(b_take);
    end
  end

  assume property (@(posedge i_clk) !i_m_axi_host_rvalid
    || (ar_open_r != '0 && i_m_axi_host_rid == HOST_ID_DESC && i_m_axi_host_rlast));
  assume property (@(posedge i_clk) !i_cmpl_bvalid || aw_open_r != '0);
  // The host write arbiter grants no address in the quiesce phase of a soft reset
  assume property (@(posedge i_clk) !(srst_quiesce && i_cmpl_awready));

  // Units: each reports a transport block only after taking its record
  logic [ENV_W-1:0] ing_open_r;
  logic [ENV_W-1:0] harq_open_r;
  logic [ENV_W-1:0] out_open_r;
  logic [ENV_W-1:0] soft_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      ing_open_r <= '0;
      harq_open_r <= '0;
      out_open_r <= '0;
      soft_open_r <= '0;
    end else begin
      ing_open_r <= ing_open_r + ENV_W'(tb_ing_valid && i_tb_ing_ready)
                  - ENV_W'(i_ing_done_valid && ing_done_ready);
      harq_open_r <= harq_open_r + ENV_W'(tb_harq_valid && i_tb_harq_ready)
                   - ENV_W'(i_harq_done_valid && harq_done_ready);
      out_open_r <= out_open_r + ENV_W'(tb_out_valid && i_tb_out_ready)
                  - ENV_W'(i_out_done_valid && out_done_ready);
      soft_open_r <= soft_open_r + ENV_W'(tb_soft_valid && i_tb_soft_ready)
                   - ENV_W'(i_soft_done_valid && soft_done_ready);
    end
  end

  assume property (@(posedge i_clk) !i_ing_done_valid || ing_open_r != '0);
  assume property (@(posedge i_clk) !i_harq_done_valid || harq_open_r != '0);
  assume property (@(posedge i_clk) !i_out_done_valid || out_open_r != '0);
  assume property (@(posedge i_clk) !i_soft_done_valid || soft_open_r != '0);

  // Accepted and completed descriptors
  logic accept;
  logic [TAG_W-1:0] accept_tag;
  logic complete;
  logic [TAG_W-1:0] complete_tag;
  logic watch_accept;

  assign accept = u_dut.u_fetch.fifo_push;
  assign accept_tag = i_m_axi_host_rdata[TAG_W-1:0];
  assign complete = u_dut.u_cmpl.issue;
  assign complete_tag = u_dut.u_cmpl.info.tag;

  // Give the watched descriptor the watched tag and every other one a different tag
  logic [1:0] watch_state_r;
  logic [CNT_W-1:0] ahead_r;
  logic [CNT_W-1:0] inflight_r;

  assign watch_accept = accept && watch_state_r == 2'd0 && i_watch_pick;

  assume property (@(posedge i_clk) !accept || ((accept_tag == i_watch_tag) == watch_accept));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      watch_state_r <= 2'd0;
      ahead_r <= '0;
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + CNT_W'(accept) - CNT_W'(complete);
      if (watch_accept) begin
        watch_state_r <= 2'd1;
        ahead_r <= inflight_r - CNT_W'(complete);
      end else if (watch_state_r == 2'd1 && complete) begin
        if (ahead_r == '0) watch_state_r <= 2'd2;
        else ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  // The completion in turn is the watched one exactly when the watched tag comes out
  logic watch_due;

  assign watch_due = watch_state_r == 2'd1 && ahead_r == '0;

  a_no_phantom :
  assert property (@(posedge i_clk) !armed_r || !complete || inflight_r != '0);
  a_in_order :
  assert property (@(posedge i_clk) !armed_r || !complete || ((complete_tag == watch_tag_r) == watch_due));

  // Occupancy of the path from the descriptor queue to the completion queue
  logic [CNT_W-1:0] desc_count;
  logic [CNT_W-1:0] info_count;
  logic derive_holds;
  logic derive_outputs;
  logic [CNT_W-1:0] occupancy;
  logic [TAG_W-1:0] slot_tag [SLOTS];
  logic [SLOTS-1:0] slot_valid;

  assign desc_count = CNT_W'(u_dut.u_fetch.u_desc_fifo.count_r);
  assign info_count = CNT_W'(u_dut.u_cmpl.u_info_fifo.count_r);
  assign derive_holds = 5'(u_dut.u_derive.state_r) != DERIVE_IDLE;
  assign derive_outputs = u_dut.u_derive.out_valid_r;
  assign occupancy = info_count + CNT_W'(derive_outputs) + CNT_W'(derive_holds) + desc_count;

  // List the tags held, oldest first
  always_comb begin
    logic [CNT_W-1:0] base;
    for (int s = 0; s < SLOTS; s++) begin
      slot_tag[s] = '0;
      slot_valid[s] = 1'b0;
    end
    for (int k = 0; k < INFO_DEPTH; k++) begin
      if (CNT_W'(k) < info_count) begin
        slot_valid[k] = 1'b1;
        slot_tag[k] = u_dut.u_cmpl.u_info_fifo.mem_r[3'(u_dut.u_cmpl.u_info_fifo.rd_ptr_r + 3'(k))]
                      [CB_IDX_W+65+:TAG_W];
      end
    end
    base = info_count;
    if (derive_outputs) begin
      slot_valid[base] = 1'b1;
      slot_tag[base] = u_dut.u_derive.out_r.job.tag;
      base = base + 1'b1;
    end
    if (derive_holds) begin
      slot_valid[base] = 1'b1;
      slot_tag[base] = u_dut.u_derive.job_r.tag;
      base = base + 1'b1;
    end
    for (int k = 0; k < DESC_DEPTH; k++) begin
      if (CNT_W'(k) < desc_count) begin
        slot_valid[base + CNT_W'(k)] = 1'b1;
        slot_tag[base + CNT_W'(k)] =
          u_dut.u_fetch.u_desc_fifo.mem_r[2'(u_dut.u_fetch.u_desc_fifo.rd_ptr_r + 2'(k))][TAG_W-1:0];
      end
    end
  end

  // Invariants that make the proof inductive
  logic [SLOTS-1:0] slot_ok;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_ok[s] = !slot_valid[s]
                || ((slot_tag[s] == watch_tag_r) == (watch_state_r == 2'd1 && ahead_r == CNT_W'(s)));
    end
  end

  a_conserved :
  assert property (@(posedge i_clk) !armed_r || inflight_r == occupancy);
  a_watch_held :
  assert property (@(posedge i_clk) !armed_r || watch_state_r != 2'd3);
  a_watch_ahead :
  assert property (@(posedge i_clk) !armed_r || watch_state_r != 2'd1 || ahead_r < inflight_r);
  a_slot_tags :
  assert property (@(posedge i_clk) !armed_r || &slot_ok);
  a_desc_fifo :
  assert property (@(posedge i_clk) !armed_r
    || (desc_count <= CNT_W'(DESC_DEPTH) && u_dut.u_fetch.u_desc_fifo.wr_ptr_r
        == 2'(u_dut.u_fetch.u_desc_fifo.rd_ptr_r + 2'(desc_count))));
  a_info_fifo :
  assert property (@(posedge i_clk) !armed_r
    || (info_count <= CNT_W'(INFO_DEPTH) && u_dut.u_cmpl.u_info_fifo.wr_ptr_r
        == 3'(u_dut.u_cmpl.u_info_fifo.rd_ptr_r + 3'(info_count))));
  a_fetch_room :
  assert property (@(posedge i_clk) !armed_r || 32'(u_dut.u_fetch.pending_r) + 32'(desc_count) <= DESC_DEPTH);
  a_fetch_open :
  assert property (@(posedge i_clk) !armed_r
    || 32'(u_dut.u_fetch.pending_r) == 32'(ar_open_r) + 32'(arvalid));
  a_cmpl_open :
  assert property (@(posedge i_clk) !armed_r
    || 32'(u_dut.u_cmpl.writes_r) == 32'(aw_open_r) + 32'(cmpl_awvalid || u_dut.u_cmpl.job_busy_r
                                                          || u_dut.u_cmpl.gen_valid_r));
  a_cmpl_one_entry :
  assert property (@(posedge i_clk) !armed_r
    || !(u_dut.u_cmpl.awvalid_r && (u_dut.u_cmpl.job_busy_r || u_dut.u_cmpl.gen_valid_r)));
  a_cmpl_last_beat :
  assert property (@(posedge i_clk) !armed_r
    || !u_dut.u_cmpl.gen_valid_r || u_dut.u_cmpl.job_busy_r || u_dut.u_cmpl.gen_last_r);
  a_derive_state :
  assert property (@(posedge i_clk) !armed_r || 5'(u_dut.u_derive.state_r) <= DERIVE_LAST);
  a_part_holds_record :
  assert property (@(posedge i_clk) !armed_r
    || !(u_dut.u_part.step1_r || u_dut.u_part.step2_r || u_dut.u_part.done_r)
    || u_dut.u_derive.out_valid_r);
  a_part_one_step :
  assert property (@(posedge i_clk) !armed_r
    || 32'(u_dut.u_part.step1_r) + 32'(u_dut.u_part.step2_r) + 32'(u_dut.u_part.done_r) <= 1);
  a_srst_state :
  assert property (@(posedge i_clk) !armed_r
    || (u_dut.u_srst.quiesce_r == (2'(u_dut.u_srst.state_r) != SRST_IDLE)
        && u_dut.u_srst.clear_r == (2'(u_dut.u_srst.state_r) == SRST_CLEAR)));
  a_srst_drained :
  assert property (@(posedge i_clk) !armed_r
    || 2'(u_dut.u_srst.state_r) != SRST_CLEAR
    || (u_dut.u_fetch.pending_r == '0 && !arvalid && aw_open_r == '0));


  // Reachability of the watched completion behind another one
  logic behind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) behind_r <= 1'b0;
    else if (watch_accept && inflight_r != '0) behind_r <= 1'b1;
  end

  c_watch_done :
  cover property (@(posedge i_clk) armed_r && i_rst_n && behind_r && watch_state_r == 2'd2);

endmodule
