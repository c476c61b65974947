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
  input logic [1:0]   i_handed_off,
  input logic         i_verdict_valid,
  input logic         i_verdict_tag,
  input logic         i_drain_done,
  input logic [1:0]   i_side_complete,
  input logic [TIME_W-1:0] i_time,
  input logic [RESV_W-1:0] i_reserve
);

  ym_cb_ctx_t              blk_ctx [2];
  logic                    dec_blk_ready;
  logic                    iss_fire;
  logic                    iss_tag;
  logic [ITER_CNT_W-1:0]   iss_iter;
  logic [1:0]              stop;
  logic [ITER_CNT_W-1:0]   stop_iter [2];

  /* verilator lint_off PINCONNECTEMPTY */  // Only the issued iteration is observed
  ym_sched u_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_dec_blk_valid(i_dec_blk_valid),
    .o_dec_blk_ready(dec_blk_ready),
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
    .i_verdict_valid(i_verdict_valid),
    .i_verdict_tag(i_verdict_tag),
    .o_soft_end(),
    .o_soft_end_tag(),
    .i_drain_done(i_drain_done),
    .i_side_complete(i_side_complete),
    .o_dec_release(),
    .o_dec_release_side(),
    .i_time(i_time),
    .i_reserve(i_reserve),
    .o_budget_slot(),
    .o_stop(stop),
    .o_stop_iter(stop_iter),
    .o_iter_cycles(),
    .o_busy()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic started_r = 1'b0;
  logic live;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign live = started_r && i_rst_n && !i_srst_clear;

  // Bound of a block: its pre-iterations plus its maximum
  function automatic logic [ITER_CNT_W-1:0] bound(input ym_cb_ctx_t ctx);
    return ITER_CNT_W'(ctx.max_iter) + ITER_CNT_W'(ctx.pre_iter);
  endfunction

  function automatic logic in_bound(input logic [ITER_CNT_W-1:0] iter, input logic [ITER_CNT_W-1:0] limit);
    return (iter >= ITER_CNT_W'(1)) && (iter <= limit);
  endfunction

  // Legal blocks only
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_dec_blk_valid) assume (i_dec_blk.ctx.max_iter != '0);
  end

  // Every issued circulant belongs to an iteration within its block's bound
  always_comb begin
    if (live && iss_fire) begin
      assert (in_bound(iss_iter, bound(blk_ctx[iss_tag])));
    end
  end

  // A budget stop ends a full iteration at or after the block's min_iter. TIME and the reserve
  // are free, so the comparison can decide either way at every boundary.
  always_comb begin
    if (live && u_sched.budget_stop) begin
      assert (!u_sched.gen_in_pre_r);
      assert (u_sched.gen_iter_r - ITER_CNT_W'(u_sched.blk_pre) >=
              ITER_CNT_W'(blk_ctx[u_sched.gen_tag_r].min_iter));
      assert (blk_ctx[u_sched.gen_tag_r].budget_en);
    end
  end

  // Invariants that make the step inductive. The generator counts within its own limit, which
  // is the maximum plus the pre-iterations it runs, never more than the block's pre_iter.
  always_comb begin
    if (live) begin
      if (u_sched.blk_next_valid) assert (u_sched.blk_next.ctx.max_iter != '0);
      if (u_sched.gen_active_r) begin
        assert (in_bound(u_sched.gen_iter_r, u_sched.blk_limit));
        assert (u_sched.blk_limit == ITER_CNT_W'(blk_ctx[u_sched.gen_tag_r].max_iter) +
                                       ITER_CNT_W'(u_sched.blk_pre));
        assert (u_sched.blk_pre <= blk_ctx[u_sched.gen_tag_r].pre_iter);
        assert (u_sched.blk_stop_from == ITER_CNT_W'(blk_ctx[u_sched.gen_tag_r].min_iter) +
                                           ITER_CNT_W'(u_sched.blk_pre));
        assert (u_sched.gen_budget_en_r == blk_ctx[u_sched.gen_tag_r].budget_en);
        if (u_sched.gen_in_pre_r) begin
          assert (u_sched.gen_iter_r <= ITER_CNT_W'(u_sched.blk_pre));
        end else begin
          assert (u_sched.gen_iter_r > ITER_CNT_W'(u_sched.blk_pre));
        end
        if (u_sched.gen_iter_first_r) begin
          assert (u_sched.gen_row_r == LAYER_ROW[u_sched.blk_bg2][0]);
          assert (u_sched.gen_deg_r == ROW_DEG[u_sched.blk_bg2][LAYER_ROW[u_sched.blk_bg2][0]]);
          assert (u_sched.gen_k_r < u_sched.gen_deg_r);
          assert (!u_sched.gen_ext_r && !u_sched.gen_last_r);
        end
      end
      if (u_sched.gen_blk_first_r) begin
        assert (u_sched.gen_active_r && (u_sched.gen_k_r == '0) && u_sched.gen_iter_first_r);
        assert (u_sched.gen_iter_r == ITER_CNT_W'(1));
      end
      // The first circulant of a block's first iteration is still marked, so a soft_en block
      // waits for a verdict only at a later iteration
      if (u_sched.gen_active_r && u_sched.gen_iter_first_r && (u_sched.gen_k_r == '0) &&
          (u_sched.gen_iter_r == ITER_CNT_W'(1))) begin
        assert (u_sched.gen_blk_first_r);
      end
    end
  end

  // Circulants in the three table stages are within their own block's bound. A stage may
  // hold the previous block only while the generator is in the first circulants of a new one,
  // so a bank of block parameters is never rewritten under a circulant that still reads it.
  always_comb begin
    if (live) begin
      if (u_sched.rom_valid_r) begin
        assert (in_bound(u_sched.rom_circ_r.iter, bound(blk_ctx[u_sched.rom_circ_r.tag])));
        if (u_sched.rom_circ_r.tag != u_sched.gen_tag_r) begin
          assert (u_sched.gen_blk_first_r);
        end
      end
      if (u_sched.mod_valid_r) begin
        assert (in_bound(u_sched.mod_circ_r.iter, bound(blk_ctx[u_sched.mod_circ_r.tag])));
        if (u_sched.mod_circ_r.tag != u_sched.gen_tag_r) begin
          assert (u_sched.gen_active_r && u_sched.gen_iter_first_r && (u_sched.gen_k_r <= DEG_W'(1)) &&
                  (u_sched.gen_iter_r == ITER_CNT_W'(1)));
        end
      end
      if (u_sched.iss_valid_r) begin
        assert (in_bound(u_sched.iss_circ_r.iter, bound(blk_ctx[u_sched.iss_circ_r.tag])));
        if (u_sched.iss_circ_r.tag != u_sched.gen_tag_r) begin
          assert (u_sched.gen_active_r && u_sched.gen_iter_first_r && (u_sched.gen_k_r <= DEG_W'(2)) &&
                  (u_sched.gen_iter_r == ITER_CNT_W'(1)));
        end
      end
    end
  end

endmodule
