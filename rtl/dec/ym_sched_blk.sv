// Scheduler block intake and parameters

module ym_sched_blk
  import ym_pkg::*;
  import ym_bg_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block intake
  input  logic i_dec_blk_valid,
  output logic o_dec_blk_ready,
  input  ym_dec_blk_t i_dec_blk,

  // Block start from the generator
  input  logic i_start,
  input  logic i_tag,

  // Waiting block
  output logic o_next_valid,
  output ym_dec_blk_t o_next,
  output logic [1:0] o_next_pre,
  output logic [MAX_ROWS-1:0] o_first_map,

  // Parameters of the block being generated
  output logic o_bg2,
  output logic [ILS_W-1:0] o_ils,
  output logic [2:0] o_exp,
  output logic [3:0] o_base,
  output logic [ITER_CNT_W-1:0] o_limit,
  output logic [1:0] o_pre,
  output logic o_early_term,
  output logic [MAX_ROWS-1:0] o_act,
  output logic [MAX_ROWS-1:0] o_core,
  output logic [ITER_CNT_W-1:0] o_stop_from,

  // Block parameter bank by tag
  output ym_cb_ctx_t o_blk_ctx [2],
  output logic o_blk_side [2]
);

  logic rst;

  logic nxt_valid_r;
  ym_dec_blk_t nxt_r;
  logic [1:0] nxt_pre;
  logic [MAX_ROWS-1:0] first_map;

  logic gen_bg2_r;
  logic [ILS_W-1:0] gen_ils_r;
  logic [2:0] gen_exp_r;
  logic [3:0] gen_base_r;
  logic [ITER_CNT_W-1:0] gen_limit_r;
  logic [1:0] gen_pre_r;
  logic gen_et_r;
  logic [MAX_ROWS-1:0] gen_act_r;
  logic [MAX_ROWS-1:0] gen_core_r;
  logic [ITER_CNT_W-1:0] gen_stop_from_r;
  ym_cb_ctx_t ctx_r [2];
  logic side_r [2];

  assign rst = !i_rst_n || i_srst_clear;

  // Accept the next block into a holding register
  assign o_dec_blk_ready = !nxt_valid_r && i_rst_n && !i_srst_clear;

  // Find the active layer positions of a block
  function automatic logic [MAX_ROWS-1:0] active_positions(input logic bg2,
                                                           input logic [EXT_ROWS-1:0] active_ext);
    logic [MAX_ROWS-1:0] map[NUM_GRAPHS];
    for (int g = 0; g < int'(NUM_GRAPHS); g++) begin
      for (int p = 0; p < int'(MAX_ROWS); p++) begin
        map[g][p] = 1'b0;
        if (p < int'(NUM_ROWS[g])) begin
          if (LAYER_ROW[g][p] < ROW_W'(CORE_ROWS)) map[g][p] = 1'b1;
          else map[g][p] = active_ext[int'(LAYER_ROW[g][p])-int'(CORE_ROWS)];
        end
      end
    end
    return bg2 ? map[1] : map[0];
  endfunction

  // Find the core-row layer positions of a graph
  function automatic logic [MAX_ROWS-1:0] core_positions(input logic bg2);
    logic [MAX_ROWS-1:0] map;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      map[p] = (p < int'(NUM_ROWS[bg2])) && (LAYER_ROW[bg2][p] < ROW_W'(CORE_ROWS));
    end
    return map;
  endfunction

  // Decompose Zc into a 2^j
  function automatic logic [2:0] zc_exp(input logic [ZC_W-1:0] zc, input logic [ILS_W-1:0] ils);
    logic [2:0] exp;
    exp = '0;
    for (int j = 0; j < 8; j++) begin
      if ((set_base(ils) << j) == zc) exp = 3'(j);
    end
    return exp;
  endfunction

  always_ff @(posedge i_clk) begin
    if (rst) begin
      nxt_valid_r <= 1'b0;
    end else if (i_dec_blk_valid && o_dec_blk_ready) begin
      nxt_valid_r <= 1'b1;
    end else if (i_start) begin
      nxt_valid_r <= 1'b0;
    end
    if (i_dec_blk_valid && o_dec_blk_ready) nxt_r <= i_dec_blk;
  end

  // Pre-iterations run only with early termination on a final kernel
  assign nxt_pre = (nxt_r.ctx.early_term && nxt_r.kernel_final) ? nxt_r.ctx.pre_iter : 2'd0;

  // Latch the block parameters at its start
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      gen_bg2_r <= nxt_r.ctx.bg2;
      gen_ils_r <= nxt_r.ctx.ils;
      gen_exp_r <= zc_exp(nxt_r.ctx.zc, nxt_r.ctx.ils);
      gen_base_r <= 4'(set_base(nxt_r.ctx.ils));
      gen_limit_r <= ITER_CNT_W'(nxt_r.ctx.max_iter) + ITER_CNT_W'(nxt_pre);
      gen_pre_r <= nxt_pre;
      gen_et_r <= nxt_r.ctx.early_term;
      gen_act_r <= active_positions(nxt_r.ctx.bg2, nxt_r.active_ext);
      gen_core_r <= core_positions(nxt_r.ctx.bg2);
      gen_stop_from_r <= ITER_CNT_W'(nxt_r.ctx.min_iter) + ITER_CNT_W'(nxt_pre);
      ctx_r[!i_tag] <= nxt_r.ctx;
      side_r[!i_tag] <= nxt_r.side;
    end
  end

  // Active positions of a block's first iteration, without position 0 that it starts with
  assign first_map = (nxt_pre != 2'd0) ? core_positions(
      nxt_r.ctx.bg2
  ) & ~MAX_ROWS'(1) : active_positions(
      nxt_r.ctx.bg2, nxt_r.active_ext
  ) & ~MAX_ROWS'(1);

  assign o_next_valid = nxt_valid_r;
  assign o_next = nxt_r;
  assign o_next_pre = nxt_pre;
  assign o_first_map = first_map;

  assign o_bg2 = gen_bg2_r;
  assign o_ils = gen_ils_r;
  assign o_exp = gen_exp_r;
  assign o_base = gen_base_r;
  assign o_limit = gen_limit_r;
  assign o_pre = gen_pre_r;
  assign o_early_term = gen_et_r;
  assign o_act = gen_act_r;
  assign o_core = gen_core_r;
  assign o_stop_from = gen_stop_from_r;

  for (genvar t = 0; t < 2; t++) begin : g_bank
    assign o_blk_ctx[t] = ctx_r[t];
    assign o_blk_side[t] = side_r[t];
  end

`ifndef SYNTHESIS
  // Stable payload while the next block waits. A soft-reset clear abandons the waiting
  // block, so the check never starts in a reset cycle.
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (rst)
    !rst && i_dec_blk_valid && !o_dec_blk_ready |=> i_dec_blk_valid);
`endif

endmodule
