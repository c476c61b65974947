// APP read-after-write hazard proof

module ym_app_hazard_prove
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 16
) (
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic                      i_srst_clear,
  input ym_cb_ctx_t                i_blk_ctx_0,
  input ym_cb_ctx_t                i_blk_ctx_1,
  input logic [1:0]                i_blk_side,
  input logic                      i_iss_valid,
  input logic [COL_W-1:0]          i_iss_col,
  input logic                      i_iss_ext,
  input logic [ZC_W-1:0]           i_iss_shift,
  input logic [SLOT_W-1:0]         i_iss_slot,
  input logic [ROW_W-1:0]          i_iss_row,
  input logic [DEG_W-1:0]          i_iss_kdeg,
  input logic                      i_iss_first,
  input logic                      i_iss_last,
  input logic                      i_iss_tag,
  input logic                      i_iss_blk_first,
  input logic                      i_iss_iter_first,
  input logic [ITER_CNT_W-1:0]     i_iss_iter,
  input logic [Z_MAX*CH_W-1:0]     i_ch_rd0_data,
  input logic [Z_MAX*CH_W-1:0]     i_ch_rd1_data,
  input logic [1:0]                i_ln_valid,
  input logic [2*Z_MAX*APP_W-1:0]  i_ln_app,
  input logic [2*Z_MAX-1:0]        i_ln_hd,
  input logic [1:0]                i_ln_change,
  input logic [1:0]                i_ln_parity_fail,
  input logic                      i_q_full,
  input logic [2:0]                i_q_wptr
);

  logic iss_stall;
  logic iss_fire;

  /* verilator lint_off PINCONNECTEMPTY */  // Only the issue handshake is observed
  ym_app #(
    .Z_MAX(Z_MAX)
  ) u_app (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx('{i_blk_ctx_0, i_blk_ctx_1}),
    .i_blk_side('{i_blk_side[0], i_blk_side[1]}),
    .i_iss_valid(i_iss_valid),
    .i_iss_fire(iss_fire),
    .o_iss_stall(iss_stall),
    .i_iss_col(i_iss_col),
    .i_iss_ext(i_iss_ext),
    .i_iss_shift(i_iss_shift),
    .i_iss_slot(i_iss_slot),
    .i_iss_row(i_iss_row),
    .i_iss_kdeg(i_iss_kdeg),
    .i_iss_first(i_iss_first),
    .i_iss_last(i_iss_last),
    .i_iss_tag(i_iss_tag),
    .i_iss_blk_first(i_iss_blk_first),
    .i_iss_iter_first(i_iss_iter_first),
    .i_iss_iter(i_iss_iter),
    .i_drain_valid(1'b0),
    .i_drain_ext(1'b0),
    .i_drain_col('0),
    .i_drain_tag(1'b0),
    .i_drain_shift('0),
    .i_drain_up_shift('0),
    .i_drain_c2v('0),
    .o_rd_slot(),
    .o_rd_data(),
    .o_ch_rd0_en(),
    .o_ch_rd0_side(),
    .o_ch_rd0_col(),
    .i_ch_rd0_data(i_ch_rd0_data),
    .o_ch_rd1_en(),
    .o_ch_rd1_side(),
    .o_ch_rd1_col(),
    .i_ch_rd1_data(i_ch_rd1_data),
    .o_ln_valid(),
    .o_ln_first(),
    .o_ln_last(),
    .o_ln_pos(),
    .o_ln_slot(),
    .o_ln_data(),
    .i_ln_valid(i_ln_valid),
    .i_ln_app('{i_ln_app[0+:Z_MAX*APP_W], i_ln_app[Z_MAX*APP_W+:Z_MAX*APP_W]}),
    .i_ln_hd('{i_ln_hd[0+:Z_MAX], i_ln_hd[Z_MAX+:Z_MAX]}),
    .i_ln_change(i_ln_change),
    .i_ln_parity_fail(i_ln_parity_fail),
    .i_q_full(i_q_full),
    .i_q_wptr(i_q_wptr),
    .o_hd_valid(),
    .o_hd_col(),
    .o_hd_data(),
    .o_hd_tag(),
    .o_hd_iter(),
    .o_layer_done(),
    .o_layer_qidx(),
    .o_layer_fail(),
    .o_busy(),
    .o_stall()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue only what the pipeline accepts
  assign iss_fire = i_iss_valid && !iss_stall;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_iss_valid && !i_iss_ext) assume (i_iss_col < COL_W'(KERNEL_COLS));
  end

  // Pending columns as seen from the issue and write events
  logic [KERNEL_COLS-1:0] pending_r;
  logic [KERNEL_COLS-1:0] written;

  always_comb begin
    written = '0;
    for (int n = 0; n < 2; n++) begin
      if (u_app.wr_valid[n]) written[u_app.wr_col[n]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~written) | ((iss_fire && !i_iss_ext) ? (KERNEL_COLS'(1) << i_iss_col) : '0);
    end
  end

  // A read issues only when its column is not pending or is written in the same cycle
  always_comb begin
    if (started_r && i_rst_n && !i_srst_clear) begin
      assert (pending_r == u_app.pending_r);
      if (iss_fire && !i_iss_ext) assert (!pending_r[i_iss_col] || written[i_iss_col]);
    end
  end

endmodule
