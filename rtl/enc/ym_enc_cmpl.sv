// Encode completion write

module ym_enc_cmpl
  import ym_pkg::*;
#(
  parameter int unsigned TB_DEPTH = 8,
  parameter int unsigned MAX_WRITES = 4,
  localparam int unsigned TB_CNT_W = $clog2(TB_DEPTH + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  input  logic i_info_valid,
  output logic o_info_ready,
  input  logic [TAG_W-1:0] i_info_tag,
  input  logic [63:0] i_info_cookie,
  input  logic [CB_IDX_W-1:0] i_info_num_cb,
  input  logic i_info_desc_err,

  input  logic i_in_done_valid,
  output logic o_in_done_ready,
  input  ym_tb_done_t i_in_done,
  input  logic i_out_done_valid,
  output logic o_out_done_ready,
  input  ym_tb_done_t i_out_done,

  input  logic [AXI_ADDR_W-1:0] i_cmpl_base,
  input  logic [16:0] i_cmpl_size,
  input  logic [15:0] i_cmpl_cons,
  output logic [15:0] o_cmpl_prod,

  output logic o_cmpl_awvalid,
  input  logic i_cmpl_awready,
  output logic [AXI_ADDR_W-1:0] o_cmpl_awaddr,
  output logic [AXI_LEN_W-1:0] o_cmpl_awlen,
  output logic o_cmpl_wvalid,
  input  logic i_cmpl_wready,
  output logic [AXI_DATA_W-1:0] o_cmpl_wdata,
  output logic [AXI_STRB_W-1:0] o_cmpl_wstrb,
  output logic o_cmpl_wlast,
  input  logic i_cmpl_bvalid,
  output logic o_cmpl_bready,
  input  logic [1:0] i_cmpl_bresp,

  output logic o_done_event,
  output logic o_write_err_event,
  output logic o_desc_err_event,
  output logic o_read_err_event,
  output logic o_out_err_event,
  output logic o_idle,
  output logic [TB_CNT_W-1:0] o_tb_count
);

  localparam int unsigned FLAG_W = 3;
  localparam int unsigned WRITE_CNT_W = $clog2(MAX_WRITES + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [63:0] cookie;
    logic [CB_IDX_W-1:0] num_cb;
    logic desc_err;
  } info_t;

  logic up_r;

  info_t info_in;
  info_t info;
  logic info_valid;
  logic info_pop;
  logic [TB_CNT_W-1:0] info_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // The encode reports carry no CRC verdict
  ym_tb_done_t in_done;
  ym_tb_done_t out_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_valid;
  logic out_valid;
  logic in_fifo_ready;
  logic out_fifo_ready;
  logic done_pop;

  logic head_ready;
  logic issue;
  logic response;
  /* verilator lint_off UNUSEDSIGNAL */
  // Write count that the proof probes by name
  logic [WRITE_CNT_W-1:0] writes_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [7:0] status;
  logic [AXI_DATA_W-1:0] entry;

  logic [FLAG_W-1:0] issued_flags;
  logic [FLAG_W-1:0] posted_flags;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Queue the transport blocks in flight
  assign info_in.tag = i_info_tag;
  assign info_in.cookie = i_info_cookie;
  assign info_in.num_cb = i_info_desc_err ? '0 : i_info_num_cb;
  assign info_in.desc_err = i_info_desc_err;

  ym_fifo #(
    .WIDTH($bits(info_t)),
    .DEPTH(TB_DEPTH)
  ) u_info_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_info_valid),
    .o_ready(o_info_ready),
    .i_data(info_in),
    .o_valid(info_valid),
    .i_ready(info_pop),
    .o_data(info),
    .o_count(info_count)
  );

  // Queue the reports of legal jobs. The info queue bounds both, because a job enters the
  // pipeline only together with its info entry.
  /* verilator lint_off PINCONNECTEMPTY */
  ym_fifo #(
    .WIDTH($bits(ym_tb_done_t)),
    .DEPTH(TB_DEPTH)
  ) u_in_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_in_done_valid && up_r),
    .o_ready(in_fifo_ready),
    .i_data(i_in_done),
    .o_valid(in_valid),
    .i_ready(done_pop),
    .o_data(in_done),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_done_t)),
    .DEPTH(TB_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_out_done_valid && up_r),
    .o_ready(out_fifo_ready),
    .i_data(i_out_done),
    .o_valid(out_valid),
    .i_ready(done_pop),
    .o_data(out_done),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_in_done_ready = up_r && !i_srst_clear && in_fifo_ready;
  assign o_out_done_ready = up_r && !i_srst_clear && out_fifo_ready;

  // Decide whether the head transport block can be written
  assign head_ready = info_valid && (info.desc_err || (in_valid && out_valid));
  assign info_pop = issue;
  assign done_pop = issue && !info.desc_err;

  // Form the entry
  always_comb begin
    status = '0;
    status[ECST_DESC_ERR] = info.desc_err;
    status[ECST_READ_ERR] = !info.desc_err && in_done.err;
    status[ECST_OUT_ERR] = !info.desc_err && out_done.err;
    entry = '0;
    entry[15:0] = info.tag;
    entry[8*ENC_CMPL_STATUS_BYTE+:8] = status;
    entry[8*ENC_CMPL_NUM_CB_BYTE+:16] = 16'(info.num_cb);
    entry[8*ENC_CMPL_COOKIE_BYTE+:64] = info.cookie;
  end

  // Hold the error flags of each issued entry until ENC_CMPL_PROD passes it
  assign issued_flags = {status[ECST_OUT_ERR], status[ECST_READ_ERR], status[ECST_DESC_ERR]};

  // Hand each entry to the ring as one beat in its issue cycle. The next entry waits until
  // the beat is taken, because the beat queue holds one.
  /* verilator lint_off PINCONNECTEMPTY */
  ym_ring_wr #(
    .ENTRY_BYTES(ENC_CMPL_BYTES),
    .MAX_WRITES(MAX_WRITES),
    .FLAG_W(FLAG_W)
  ) u_ring_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_srst_clear(i_srst_clear),
    .i_base(i_cmpl_base),
    .i_size(i_cmpl_size),
    .i_cons(i_cmpl_cons),
    .o_prod(o_cmpl_prod),
    .i_entry_valid(head_ready),
    .i_fill_busy(o_cmpl_wvalid),
    .o_issue(issue),
    .i_flags(issued_flags),
    .o_next_index(),
    .o_writes(writes_r),
    .i_beat_valid(issue),
    .i_beat_data(entry),
    .i_beat_last(1'b1),
    .o_beat_count(),
    .o_awvalid(o_cmpl_awvalid),
    .i_awready(i_cmpl_awready),
    .o_awaddr(o_cmpl_awaddr),
    .o_awlen(o_cmpl_awlen),
    .o_wvalid(o_cmpl_wvalid),
    .i_wready(i_cmpl_wready),
    .o_wdata(o_cmpl_wdata),
    .o_wstrb(o_cmpl_wstrb),
    .o_wlast(o_cmpl_wlast),
    .i_bvalid(i_cmpl_bvalid),
    .o_bready(o_cmpl_bready),
    .i_bresp(i_cmpl_bresp),
    .o_done(response),
    .o_write_err(o_write_err_event),
    .o_flags(posted_flags),
    .o_idle(o_idle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Report events in the cycle ENC_CMPL_PROD advances
  assign o_done_event = response;
  assign o_desc_err_event = response && posted_flags[0];
  assign o_read_err_event = response && posted_flags[1];
  assign o_out_err_event = response && posted_flags[2];
  assign o_tb_count = info_count;

`ifndef SYNTHESIS
  a_reports_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_in_done_valid |-> in_fifo_ready) and (i_out_done_valid |-> out_fifo_ready));
  a_tags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pop |-> in_done.tag == info.tag && out_done.tag == info.tag);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_cmpl_awvalid && !o_cmpl_wvalid && !o_cmpl_bready
      && !o_in_done_ready && !o_out_done_ready);
`endif

endmodule
