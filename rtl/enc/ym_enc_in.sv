// Encoder payload input

module ym_enc_in
  import ym_pkg::*;
  import ym_enc_in_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,
  output logic o_axi_idle,

  // Transport blocks, legal jobs only
  input  logic i_tb_valid,
  output logic o_tb_ready,
  input  ym_tb_ctx_t i_tb,

  // Payload reads toward the host read arbiter
  output logic o_arvalid,
  input  logic i_arready,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [AXI_LEN_W-1:0] o_arlen,
  input  logic i_rvalid,
  output logic o_rready,
  input  logic [AXI_DATA_W-1:0] i_rdata,
  input  logic [1:0] i_rresp,
  input  logic i_rlast,

  // Block contexts in order
  input  logic i_cb_valid,
  output logic o_cb_ready,
  input  ym_enc_cb_t i_cb,

  // Information buffer write port
  output logic o_info_we,
  output logic o_info_side,
  output logic [4:0] o_info_col,
  output logic [Z_MAX-1:0] o_info_data,

  // Complete sides toward the core, and their release
  output logic o_blk_valid,
  input  logic i_blk_ready,
  output ym_enc_cb_t o_blk,
  output logic o_blk_side,
  input  logic i_info_release,
  input  logic i_info_release_side,

  // Outcome per transport block
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done
);

  logic job_valid;
  logic job_ready;
  ym_enc_in_tb_t job;
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat;
  logic beat_err;
  logic tb_valid;
  logic tb_ready;
  ym_enc_in_tb_t tb;
  logic win_valid;
  logic win_ready;
  logic [AXI_DATA_W-1:0] win_data;
  logic tb_crc_valid;
  logic tb_crc_ready;
  logic [CRC_MAX_W-1:0] tb_crc;
  logic cb_crc_valid;
  logic cb_crc_ready;
  logic [CRC_MAX_W-1:0] cb_crc;

  // Reads and read buffer
  ym_enc_in_rd u_rd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_srst_clear(i_srst_clear),
    .i_tb_valid(i_tb_valid),
    .o_tb_ready(o_tb_ready),
    .i_tb(i_tb),
    .o_arvalid(o_arvalid),
    .i_arready(i_arready),
    .o_araddr(o_araddr),
    .o_arlen(o_arlen),
    .i_rvalid(i_rvalid),
    .o_rready(o_rready),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
    .o_axi_idle(o_axi_idle),
    .o_job_valid(job_valid),
    .i_job_ready(job_ready),
    .o_job(job),
    .o_beat_valid(beat_valid),
    .i_beat_ready(beat_ready),
    .o_beat(beat),
    .o_beat_err(beat_err)
  );

  // TB CRC and CRC24B
  ym_enc_in_seg u_seg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_job_valid(job_valid),
    .o_job_ready(job_ready),
    .i_job(job),
    .i_beat_valid(beat_valid),
    .o_beat_ready(beat_ready),
    .i_beat(beat),
    .i_beat_err(beat_err),
    .o_tb_valid(tb_valid),
    .i_tb_ready(tb_ready),
    .o_tb(tb),
    .o_win_valid(win_valid),
    .i_win_ready(win_ready),
    .o_win_data(win_data),
    .o_tb_crc_valid(tb_crc_valid),
    .i_tb_crc_ready(tb_crc_ready),
    .o_tb_crc(tb_crc),
    .o_cb_crc_valid(cb_crc_valid),
    .i_cb_crc_ready(cb_crc_ready),
    .o_cb_crc(cb_crc),
    .o_done_valid(o_done_valid),
    .i_done_ready(i_done_ready),
    .o_done(o_done)
  );

  // Information columns
  ym_enc_in_col #(
    .Z_MAX(Z_MAX)
  ) u_col (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_tb_valid(tb_valid),
    .o_tb_ready(tb_ready),
    .i_tb(tb),
    .i_win_valid(win_valid),
    .o_win_ready(win_ready),
    .i_win_data(win_data),
    .i_tb_crc_valid(tb_crc_valid),
    .o_tb_crc_ready(tb_crc_ready),
    .i_tb_crc(tb_crc),
    .i_cb_crc_valid(cb_crc_valid),
    .o_cb_crc_ready(cb_crc_ready),
    .i_cb_crc(cb_crc),
    .i_cb_valid(i_cb_valid),
    .o_cb_ready(o_cb_ready),
    .i_cb(i_cb),
    .o_info_we(o_info_we),
    .o_info_side(o_info_side),
    .o_info_col(o_info_col),
    .o_info_data(o_info_data),
    .o_blk_valid(o_blk_valid),
    .i_blk_ready(i_blk_ready),
    .o_blk(o_blk),
    .o_blk_side(o_blk_side),
    .i_info_release(i_info_release),
    .i_info_release_side(i_info_release_side)
  );

`ifndef SYNTHESIS
  a_tb_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    i_tb_valid |-> !i_tb.desc_err && (i_tb.num_cb != '0) && (i_tb.job.tbs != '0));
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    o_done_valid && !i_done_ready && !i_srst_clear |=> o_done_valid && $stable(
      o_done
  ));
  a_no_burst_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    i_srst_quiesce && !o_arvalid |=> !o_arvalid);
  a_rready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear) i_rvalid |-> o_rready);
  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n || i_srst_clear |-> !o_tb_ready && !o_cb_ready && !o_rready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_arvalid && !o_info_we && !o_blk_valid && !o_done_valid);
`endif

endmodule
