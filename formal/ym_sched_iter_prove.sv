// Iteration bound proof

module ym_sched_iter_prove
  import ym_pkg::*;
  import ym_bg_pkg::*;
(
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_srst_clear,
  input logic         i_dec_blk_valid,
  input ym_dec_blk_t  i_dec_blk,
  input logic         i_iss_stall,
  input logic         i_flush_valid,
  input logic         i_flush_tag,
  input logic [1:0]   i_handed_off
);

  ym_cb_ctx_t              blk_ctx [2];
  logic                    iss_fire;
  logic                    iss_tag;
  logic [ITER_CNT_W-1:0]   iss_iter;

  /* verilator lint_off PINCONNECTEMPTY */  // Only the issued iteration is observed
  ym_sched u_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_dec_blk_valid(i_dec_blk_valid),
    .o_dec_blk_ready(),
    .i_dec_blk(i_dec_blk),
    .o_blk_ctx(blk_ctx),
    .o_blk_side(),
    .o_blk_start(),
    .o_blk_start_tag(),
    .o_iss_valid(),
    .i_iss_stall(i_iss_stall),
    .o_iss_fire(iss_fire),
    .o_iss_col(),
    .o_iss_ext(),
    .o_iss_shift(),
    .o_iss_slot(),
    .o_iss_row(),
    .o_iss_kdeg(),
    .o_iss_sign_addr(),
    .o_iss_first(),
    .o_iss_last(),
    .o_iss_tag(iss_tag),
    .o_iss_blk_first(),
    .o_iss_iter_first(),
    .o_iss_iter_last(),
    .o_iss_iter(iss_iter),
    .o_iss_iter_max(),
    .o_iss_early_term(),
    .i_flush_valid(i_flush_valid),
    .i_flush_tag(i_flush_tag),
    .i_handed_off(i_handed_off),
    .o_dec_release(),
    .o_dec_release_side(),
    .o_busy()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Legal blocks only
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_dec_blk_valid) assume (i_dec_blk.ctx.max_iter != '0);
  end

  // Every issued circulant belongs to an iteration within its block's limit
  always_comb begin
    if (started_r && i_rst_n && !i_srst_clear && iss_fire) begin
      assert (iss_iter >= ITER_CNT_W'(1));
      assert (iss_iter <= ITER_CNT_W'(blk_ctx[iss_tag].max_iter));
    end
  end

endmodule
