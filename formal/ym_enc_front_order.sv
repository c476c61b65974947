// Completion order proof of ym_enc_front

module ym_enc_front_order
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Encode ring registers
  input  logic i_enable,
  input  logic [AXI_ADDR_W-1:0] i_desc_base,
  input  logic [16:0] i_desc_size,
  input  logic [15:0] i_desc_prod,
  input  logic [AXI_ADDR_W-1:0] i_cmpl_base,
  input  logic [16:0] i_cmpl_size,
  input  logic [15:0] i_cmpl_cons,
  input  logic i_srst_request,

  // Descriptor reads
  input  logic i_arready,
  input  logic i_rvalid,
  input  logic [AXI_ID_W-1:0] i_rid,
  input  logic [AXI_DATA_W-1:0] i_rdata,
  input  logic [1:0] i_rresp,
  input  logic i_rlast,

  // Completion writes
  input  logic i_cmpl_awready,
  input  logic i_cmpl_wready,
  input  logic i_cmpl_bvalid,
  input  logic [1:0] i_cmpl_bresp,

  // Encode pipeline
  input  logic i_tb_in_ready,
  input  logic i_tb_out_ready,
  input  logic i_cb_ready,
  input  logic i_in_done_valid,
  input  ym_tb_done_t i_in_done,
  input  logic i_out_done_valid,
  input  ym_tb_done_t i_out_done,
  input  logic i_axi_idle,

  // Tag that marks the watched descriptor, and the choice of which one it is
  input  logic [TAG_W-1:0] i_watch_tag,
  input  logic i_watch_pick
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned INFO_DEPTH = 8;
  localparam int unsigned SLOTS = INFO_DEPTH + 2 + DESC_DEPTH;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned ENV_W = 6;
  localparam int unsigned INFO_TAG_LSB = CB_IDX_W + 65;
  localparam logic [4:0] DERIVE_IDLE = 5'd0;
  localparam logic [4:0] DERIVE_LAST = 5'd21;
  localparam logic [1:0] SRST_IDLE = 2'd0;
  localparam logic [1:0] SRST_CLEAR = 2'd3;

  logic srst_active;
  logic busy;
  logic halted;
  logic [15:0] desc_cons;
  logic [15:0] cmpl_prod;
  logic cmpl_event;
  logic cmpl_write_err;
  logic halt_event;
  logic desc_err_event;
  logic read_err_event;
  logic out_err_event;
  logic arvalid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic rready;
  logic cmpl_awvalid;
  logic [AXI_ADDR_W-1:0] cmpl_awaddr;
  logic [AXI_LEN_W-1:0] cmpl_awlen;
  logic cmpl_wvalid;
  logic [AXI_DATA_W-1:0] cmpl_wdata;
  logic [AXI_STRB_W-1:0] cmpl_wstrb;
  logic cmpl_wlast;
  logic cmpl_bready;
  logic tb_in_valid;
  ym_tb_ctx_t tb_in;
  logic tb_out_valid;
  ym_tb_ctx_t tb_out;
  logic cb_valid;
  ym_enc_cb_t cb;
  logic in_done_ready;
  logic out_done_ready;
  logic srst_quiesce;
  logic srst_clear;

  ym_enc_front #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(1'b1)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_enable(i_enable),
    .i_desc_base(i_desc_base),
    .i_desc_size(i_desc_size),
    .i_desc_prod(i_desc_prod),
    .i_cmpl_base(i_cmpl_base),
    .i_cmpl_size(i_cmpl_size),
    .i_cmpl_cons(i_cmpl_cons),
    .i_srst_request(i_srst_request),
    .o_srst_active(srst_active),
    .o_busy(busy),
    .o_halted(halted),
    .o_desc_cons(desc_cons),
    .o_cmpl_prod(cmpl_prod),
    .o_cmpl_event(cmpl_event),
    .o_cmpl_write_err(cmpl_write_err),
    .o_halt_event(halt_event),
    .o_desc_err_event(desc_err_event),
    .o_read_err_event(read_err_event),
    .o_out_err_event(out_err_event),
    .o_arvalid(arvalid),
    .i_arready(i_arready),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .i_rvalid(i_rvalid),
    .o_rready(rready),
    .i_rid(i_rid),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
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
    .o_tb_in_valid(tb_in_valid),
    .i_tb_in_ready(i_tb_in_ready),
    .o_tb_in(tb_in),
    .o_tb_out_valid(tb_out_valid),
    .i_tb_out_ready(i_tb_out_ready),
    .o_tb_out(tb_out),
    .o_cb_valid(cb_valid),
    .i_cb_ready(i_cb_ready),
    .o_cb(cb),
    .i_in_done_valid(i_in_done_valid),
    .o_in_done_ready(in_done_ready),
    .i_in_done(i_in_done),
    .i_out_done_valid(i_out_done_valid),
    .o_out_done_ready(out_done_ready),
    .i_out_done(i_out_done),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .i_axi_idle(i_axi_idle)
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

  // Memory: descriptor data only for an outstanding read, responses only for a taken address
  logic [ENV_W-1:0] ar_open_r;
  logic [ENV_W-1:0] aw_open_r;
  logic ar_take;
  logic r_take;
  logic aw_take;
  logic b_take;

  assign ar_take = arvalid && i_arready;
  assign r_take = i_rvalid && rready;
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

  assume property (@(posedge i_clk) !i_rvalid || (ar_open_r != '0 && i_rid == HOST_ID_ENC_DESC && i_rlast));
  assume property (@(posedge i_clk) !i_cmpl_bvalid || aw_open_r != '0);
  // The host write arbiter grants no address in the quiesce phase of a soft reset
  assume property (@(posedge i_clk) !(srst_quiesce && i_cmpl_awready));

  // Accepted and completed descriptors
  logic accept;
  logic [TAG_W-1:0] accept_tag;
  logic complete;
  logic [TAG_W-1:0] complete_tag;
  logic watch_accept;

  assign accept = u_dut.u_fetch.fifo_push;
  assign accept_tag = i_rdata[TAG_W-1:0];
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
                      [INFO_TAG_LSB+:TAG_W];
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
  assert property (@(posedge i_clk) !armed_r || 32'(u_dut.u_fetch.pending_r) == 32'(ar_open_r) + 32'(arvalid));
  a_cmpl_open :
  assert property (@(posedge i_clk) !armed_r
    || 32'(u_dut.u_cmpl.writes_r) == 32'(aw_open_r) + 32'(cmpl_awvalid));
  a_derive_state :
  assert property (@(posedge i_clk) !armed_r || 5'(u_dut.u_derive.state_r) <= DERIVE_LAST);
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
