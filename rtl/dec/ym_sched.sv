// Decoder layer scheduler

module ym_sched
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned SIGN_DEPTH = 274,
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block intake
  input  logic i_dec_blk_valid,
  output logic o_dec_blk_ready,
  input  ym_dec_blk_t i_dec_blk,

  // Block parameters by tag
  output ym_cb_ctx_t o_blk_ctx [2],
  output logic o_blk_side [2],
  output logic o_blk_start,
  output logic o_blk_start_tag,

  // Issue stage
  output logic o_iss_valid,
  input  logic i_iss_stall,
  output logic o_iss_fire,
  output logic [COL_W-1:0] o_iss_col,
  output logic o_iss_ext,
  output logic [ZC_W-1:0] o_iss_shift,
  output logic [SLOT_W-1:0] o_iss_slot,
  output logic [ROW_W-1:0] o_iss_row,
  output logic [DEG_W-1:0] o_iss_kdeg,
  output logic [$clog2(SIGN_DEPTH)-1:0] o_iss_sign_addr,
  output logic o_iss_first,
  output logic o_iss_last,
  output logic o_iss_tag,
  output logic o_iss_blk_first,
  output logic o_iss_iter_first,
  output logic o_iss_iter_last,
  output logic [ITER_CNT_W-1:0] o_iss_iter,
  output logic o_iss_iter_max,
  output logic o_iss_early_term,

  // Issue slots in use, and the second slot of a dual-issue pair
  output logic [1:0] o_iss_act,
  output logic [COL_W-1:0] o_iss2_col,
  output logic o_iss2_ext,
  output logic [ZC_W-1:0] o_iss2_shift,
  output logic [SLOT_W-1:0] o_iss2_slot,
  output logic [ROW_W-1:0] o_iss2_row,
  output logic [DEG_W-1:0] o_iss2_kdeg,
  output logic [$clog2(SIGN_DEPTH)-1:0] o_iss2_sign_addr,
  output logic o_iss2_first,
  output logic o_iss2_last,
  output logic o_iss2_iter_last,

  // Termination
  input  logic i_flush_valid,
  input  logic i_flush_tag,
  input  logic [1:0] i_handed_off,
  input  logic i_verdict_valid,
  input  logic i_verdict_tag,

  // Soft-output drain of an ended soft_en block
  output logic o_soft_end,
  output logic o_soft_end_tag,
  input  logic i_drain_done,

  // Channel-buffer side state and release
  input  logic [1:0] i_side_complete,
  output logic o_dec_release,
  output logic o_dec_release_side,

  // Iteration budget
  input  logic [TIME_W-1:0] i_time,
  input  logic [RESV_W-1:0] i_reserve,
  output logic [SLOT_IDX_W-1:0] o_budget_slot,
  output logic o_budget_start,
  output logic [BLK_AFTER_W-1:0] o_budget_after,
  output logic [1:0] o_stop,
  output logic [ITER_CNT_W-1:0] o_stop_iter [2],
  output logic [15:0] o_iter_cycles,

  output logic o_busy
);

  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned MIN_GROUP_LEN = 3;

  // Row and degree at the first layer position of each graph
  logic [ROW_W-1:0] first_row[NUM_GRAPHS];
  logic [DEG_W-1:0] first_deg[NUM_GRAPHS];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_first_graph
    assign first_row[g] = LAYER_ROW[g][0];
    assign first_deg[g] = ROW_DEG[g][LAYER_ROW[g][0]];
  end

  // Next block
  logic blk_next_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // The whole block is latched in the intake
  ym_dec_blk_t blk_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] nxt_pre;

  // Generator state. A group is one layer, or under dual issue a pair of layers whose second
  // layer (slot 1) issues one cycle behind the first, so that the two extension-column reads,
  // first reads and last reads of a pair never meet in one cycle.
  logic gen_active_r;
  logic gen_tag_r;
  logic blk_bg2;
  logic [ILS_W-1:0] blk_ils;
  logic [2:0] blk_exp;
  logic [3:0] blk_base;
  logic [ITER_CNT_W-1:0] blk_limit;
  logic [1:0] blk_pre;
  logic gen_in_pre_r;
  logic blk_early_term;
  logic [MAX_ROWS-1:0] blk_act;
  logic [MAX_ROWS-1:0] blk_core;
  logic [ITER_CNT_W-1:0] gen_iter_r;
  logic [ROW_W-1:0] gen_row_r;
  logic [DEG_W-1:0] gen_deg_r;
  logic [ROW_W-1:0] gen_row2_r;
  logic [DEG_W-1:0] gen_deg2_r;
  logic gen_pair_r;
  logic [DEG_W-1:0] gen_len_r;
  logic [DEG_W-1:0] gen_len;
  logic [DEG_W-1:0] gen_k_r;
  logic gen_iter_first_r;
  logic gen_blk_first_r;
  logic gen_ext_r;
  logic gen_last_r;
  logic gen_hold;
  logic gen_wait;
  logic gen_drop;
  logic [1:0] flush;

  // No speculation for soft_en blocks, and no block start until an ended one is drained
  logic gen_soft_r;
  logic [1:0] verdict;
  logic soft_hold;

  // Budget state of the block being generated
  logic gen_budget_en_r;
  logic [ITER_CNT_W-1:0] blk_stop_from;
  logic budget_stop;

  // Active positions of a block's first iteration, and the next group one group ahead
  logic [MAX_ROWS-1:0] first_map;
  logic [ROW_W-1:0] look_row_r [2];
  logic [DEG_W-1:0] look_deg_r [2];
  logic look_pair_r;
  logic [DEG_W-1:0] look_len_r;
  logic look_ext_r;
  logic look_last_r;

  // Pipeline stages
  logic adv;
  logic rom_valid_r;
  logic mod_valid_r;
  logic iss_valid_r;

  typedef struct packed {
    logic bg2;
    logic [ILS_W-1:0] ils;
    logic [2:0] exp;
    logic [3:0] base;
    logic tag;
    logic blk_first;
    logic blk_last;
    logic iter_first;
    logic [ITER_CNT_W-1:0] iter;
    logic iter_max;
    logic early_term;
    logic pre;
    logic guarded;
  } circ_t;

  // Fields of the circulant in each issue slot
  typedef struct packed {
    logic act;
    logic [ROW_W-1:0] row;
    logic [DEG_W-1:0] k;
    logic first;
    logic last;
    logic iter_last;
  } part_t;

  circ_t gen_circ;
  circ_t rom_circ_r;
  circ_t mod_circ_r;
  /* verilator lint_off UNUSEDSIGNAL */  // The table fields of a circulant are used in the earlier stages
  circ_t iss_circ_r;
  part_t iss_part_r [2];
  /* verilator lint_on UNUSEDSIGNAL */
  part_t gen_part [2];
  part_t rom_part_r [2];
  part_t mod_part_r [2];

  logic [SLOT_W-1:0] iss_slot_r [2];
  logic [COL_W-1:0] iss_col_r [2];
  logic [ZC_W-1:0] iss_shift_r [2];
  logic [DEG_W-1:0] iss_kdeg_r [2];
  logic [SIGN_AW-1:0] iss_sign_r [2];

  logic guard;
  logic guard_ahead;
  logic fire;
  logic rst;
  logic gen_emit;
  logic gen_layer_end;
  logic gen_blk_end;
  logic gen_start;

  logic drop_wait;

  // Block parameter bank
  ym_cb_ctx_t blk_ctx [2];
  logic blk_side [2];

  assign rst = !i_rst_n || i_srst_clear;

  // Hold an extension group at its first circulant while the side still loads. A block that
  // passed meanwhile ends there without another circulant.
  assign gen_hold = gen_active_r && gen_ext_r && (gen_k_r == '0) &&
                    !i_side_complete[blk_side[gen_tag_r]];

  // Hold the first circulant of each later iteration of a soft_en block with early termination
  // until the previous verdict is known, because a speculative iteration would overwrite the
  // state that the drain exports. A passing verdict ends the block there.
  assign gen_wait = gen_active_r && gen_soft_r && blk_early_term && gen_iter_first_r && (gen_k_r == '0) &&
                    !gen_blk_first_r && (!verdict[gen_tag_r] || flush[gen_tag_r]);
  assign gen_drop = (gen_hold || gen_wait) && flush[gen_tag_r];

  // Start a block when the generator is free or ends its block now. A soft_en block keeps
  // the next one out until its drain is done.
  assign gen_len = DUAL_ISSUE ? gen_len_r : gen_deg_r;
  assign gen_emit = gen_active_r && adv && !gen_hold && !gen_wait;
  assign gen_layer_end = gen_emit && (gen_k_r == gen_len - 1'b1);
  assign gen_blk_end = gen_layer_end &&
                       (flush[gen_tag_r] || (gen_last_r && (gen_iter_r == blk_limit)) || budget_stop);

  // A start takes the tag of the block before the previous one, whose hand-off only the
  // previous block's guard checks. Keep the start back while the guarded circulant is still in
  // the table stages, as it is when a block ends on a layer of three circulants.
  assign guard_ahead = (rom_valid_r && rom_circ_r.guarded) || (mod_valid_r && mod_circ_r.guarded);
  assign gen_start = blk_next_valid && !soft_hold && adv && !guard_ahead &&
                     (!gen_active_r || ((gen_blk_end || gen_drop) && !gen_soft_r));


  // Step the circulant generator
  always_ff @(posedge i_clk) begin
    if (rst) begin
      gen_active_r <= 1'b0;
      gen_tag_r <= 1'b1;
      gen_iter_r <= '0;
      gen_row_r <= '0;
      gen_deg_r <= '0;
      gen_row2_r <= '0;
      gen_deg2_r <= '0;
      gen_pair_r <= 1'b0;
      gen_len_r <= '0;
      gen_k_r <= '0;
      gen_iter_first_r <= 1'b0;
      gen_blk_first_r <= 1'b0;
      gen_in_pre_r <= 1'b0;
      gen_ext_r <= 1'b0;
      gen_last_r <= 1'b0;
      gen_budget_en_r <= 1'b0;
      gen_soft_r <= 1'b0;
    end else if (gen_start) begin
      gen_active_r <= 1'b1;
      gen_tag_r <= !gen_tag_r;
      gen_budget_en_r <= blk_next.ctx.budget_en;
      gen_soft_r <= blk_next.ctx.soft_en;
      gen_in_pre_r <= (nxt_pre != 2'd0);
      gen_iter_r <= ITER_CNT_W'(1);
      gen_row_r <= first_row[blk_next.ctx.bg2];
      gen_deg_r <= first_deg[blk_next.ctx.bg2];
      gen_pair_r <= 1'b0;
      gen_len_r <= first_deg[blk_next.ctx.bg2];
      gen_k_r <= '0;
      gen_iter_first_r <= 1'b1;
      gen_blk_first_r <= 1'b1;
      gen_ext_r <= 1'b0;
      gen_last_r <= 1'b0;
    end else if (gen_blk_end || gen_drop) begin
      gen_active_r <= 1'b0;
    end else if (gen_layer_end) begin
      gen_k_r <= '0;
      gen_blk_first_r <= 1'b0;
      if (gen_last_r) begin
        if (gen_iter_r == ITER_CNT_W'(blk_pre)) gen_in_pre_r <= 1'b0;
        gen_iter_r <= gen_iter_r + 1'b1;
        gen_row_r <= first_row[blk_bg2];
        gen_deg_r <= first_deg[blk_bg2];
        gen_pair_r <= 1'b0;
        gen_len_r <= first_deg[blk_bg2];
        gen_iter_first_r <= 1'b1;
        gen_ext_r <= 1'b0;
        gen_last_r <= 1'b0;
      end else begin
        gen_row_r <= look_row_r[0];
        gen_deg_r <= look_deg_r[0];
        gen_row2_r <= look_row_r[1];
        gen_deg2_r <= look_deg_r[1];
        gen_pair_r <= look_pair_r;
        gen_len_r <= look_len_r;
        gen_iter_first_r <= 1'b0;
        gen_ext_r <= look_ext_r;
        gen_last_r <= look_last_r;
      end
    end else if (gen_emit) begin
      gen_k_r <= gen_k_r + 1'b1;
      gen_blk_first_r <= 1'b0;
    end
  end

  // Block intake and the parameters of the block being generated
  ym_sched_blk u_blk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_dec_blk_valid(i_dec_blk_valid),
    .o_dec_blk_ready(o_dec_blk_ready),
    .i_dec_blk(i_dec_blk),
    .i_start(gen_start),
    .i_tag(gen_tag_r),
    .o_next_valid(blk_next_valid),
    .o_next(blk_next),
    .o_next_pre(nxt_pre),
    .o_first_map(first_map),
    .o_bg2(blk_bg2),
    .o_ils(blk_ils),
    .o_exp(blk_exp),
    .o_base(blk_base),
    .o_limit(blk_limit),
    .o_pre(blk_pre),
    .o_early_term(blk_early_term),
    .o_act(blk_act),
    .o_core(blk_core),
    .o_stop_from(blk_stop_from),
    .o_blk_ctx(blk_ctx),
    .o_blk_side(blk_side)
  );

  // Rows of the next group, worked out while the current group issues
  logic look_ready;
  logic look_empty;

  ym_sched_look #(
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_look (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_start(gen_start),
    .i_first_map(first_map),
    .i_active(gen_active_r),
    .i_bg2(blk_bg2),
    .i_layer_end(gen_layer_end),
    .i_blk_end(gen_blk_end),
    .i_last(gen_last_r),
    .i_next_pre(gen_in_pre_r && (gen_iter_r != ITER_CNT_W'(blk_pre))),
    .i_core_map(blk_core),
    .i_act_map(blk_act),
    .o_row(look_row_r),
    .o_deg(look_deg_r),
    .o_pair(look_pair_r),
    .o_len(look_len_r),
    .o_ext(look_ext_r),
    .o_last(look_last_r),
    .o_ready(look_ready),
    .o_empty(look_empty)
  );

  // Iteration bound, deadline comparison and the measured iteration length
  logic fits;
  logic iter_mark;

  assign iter_mark = fire && iss_circ_r.iter_first && iss_part_r[0].act && iss_part_r[0].first;

  ym_sched_budget #(
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_budget (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_start(gen_start),
    .i_active(gen_active_r),
    .i_tag(gen_tag_r),
    .i_bg2(blk_bg2),
    .i_act(blk_act),
    .i_deadline(blk_ctx[gen_tag_r].deadline),
    .i_soft_en(blk_ctx[gen_tag_r].soft_en),
    .i_early_term(blk_ctx[gen_tag_r].early_term),
    .i_time(i_time),
    .i_reserve(i_reserve),
    .o_fits(fits),
    .i_iter_mark(iter_mark),
    .i_mark_pre(iss_circ_r.pre),
    .i_mark_tag(iss_circ_r.tag),
    .i_mark_iter(iss_circ_r.iter),
    .o_iter_cycles(o_iter_cycles)
  );

  // Stop where the next full iteration would start, after at least min_iter full iterations
  // and never in a pre-iteration
  assign budget_stop = gen_layer_end && gen_last_r && gen_budget_en_r && !gen_in_pre_r &&
                       (gen_iter_r >= blk_stop_from) && (gen_iter_r < blk_limit) && !fits;

  // Block end, verdicts and side release
  ym_sched_end u_end (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_start(gen_start),
    .i_start_slot(blk_next.ctx.slot),
    .i_start_after(blk_next.ctx.blocks_after),
    .i_tag(gen_tag_r),
    .i_layer_end(gen_layer_end),
    .i_last(gen_last_r),
    .i_blk_end(gen_blk_end),
    .i_drop(gen_drop),
    .i_soft(gen_soft_r),
    .i_iter(gen_iter_r),
    .i_budget_stop(budget_stop),
    .i_blk_ctx(blk_ctx),
    .i_blk_side(blk_side),
    .i_rom_valid(rom_valid_r),
    .i_rom_tag(rom_circ_r.tag),
    .i_mod_valid(mod_valid_r),
    .i_mod_tag(mod_circ_r.tag),
    .i_iss_valid(iss_valid_r),
    .i_iss_tag(iss_circ_r.tag),
    .i_fire(fire),
    .i_iss_blk_last(iss_circ_r.blk_last),
    .i_flush_valid(i_flush_valid),
    .i_flush_tag(i_flush_tag),
    .i_verdict_valid(i_verdict_valid),
    .i_verdict_tag(i_verdict_tag),
    .i_drain_done(i_drain_done),
    .o_flush(flush),
    .o_verdict(verdict),
    .o_soft_hold(soft_hold),
    .o_drop_wait(drop_wait),
    .o_stop(o_stop),
    .o_stop_iter(o_stop_iter),
    .o_budget_slot(o_budget_slot),
    .o_budget_start(o_budget_start),
    .o_budget_after(o_budget_after),
    .o_dec_release(o_dec_release),
    .o_dec_release_side(o_dec_release_side),
    .o_soft_end(o_soft_end),
    .o_soft_end_tag(o_soft_end_tag)
  );

  always_comb begin
    gen_circ.bg2 = blk_bg2;
    gen_circ.ils = blk_ils;
    gen_circ.exp = blk_exp;
    gen_circ.base = blk_base;
    gen_circ.tag = gen_tag_r;
    gen_circ.blk_first = gen_blk_first_r;
    gen_circ.blk_last = gen_blk_end;
    gen_circ.iter_first = gen_iter_first_r;
    gen_circ.iter = gen_iter_r;
    gen_circ.iter_max = (gen_iter_r == blk_limit);
    gen_circ.early_term = blk_early_term;
    gen_circ.pre = gen_in_pre_r;

    // The first slot runs the layer alone or the first layer of a pair
    gen_part[0].act = !DUAL_ISSUE || (gen_k_r < gen_deg_r);
    gen_part[0].row = gen_row_r;
    gen_part[0].k = gen_part[0].act ? gen_k_r : '0;
    gen_part[0].first = (gen_k_r == '0);
    gen_part[0].last = (gen_k_r == gen_deg_r - 1'b1);
    gen_part[0].iter_last = gen_last_r && !gen_pair_r;

    // The second slot trails the first by one cycle
    gen_part[1].act = DUAL_ISSUE && gen_pair_r && (gen_k_r != '0) && (gen_k_r <= gen_deg2_r);
    gen_part[1].row = gen_row2_r;
    gen_part[1].k = gen_part[1].act ? gen_k_r - 1'b1 : '0;
    gen_part[1].first = (gen_k_r == DEG_W'(1));
    gen_part[1].last = (gen_k_r == gen_deg2_r);
    gen_part[1].iter_last = gen_last_r;

    // Mark the first circulant of the first iteration's last layer for the guard
    gen_circ.guarded = (gen_iter_r == ITER_CNT_W'(1)) &&
                       ((gen_part[0].act && gen_part[0].first && gen_part[0].iter_last) ||
                        (gen_part[1].act && gen_part[1].first && gen_part[1].iter_last));
  end

  // Pipeline valid bits and shared fields
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rom_valid_r <= 1'b0;
      mod_valid_r <= 1'b0;
      iss_valid_r <= 1'b0;
    end else if (adv) begin
      rom_valid_r <= gen_emit;
      mod_valid_r <= rom_valid_r;
      iss_valid_r <= mod_valid_r;
    end
    if (adv) begin
      rom_circ_r <= gen_circ;
      mod_circ_r <= rom_circ_r;
      iss_circ_r <= mod_circ_r;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    if ((s == 0) || DUAL_ISSUE) begin : g_on
      always_ff @(posedge i_clk) begin
        if (adv) begin
          rom_part_r[s] <= gen_part[s];
          mod_part_r[s] <= rom_part_r[s];
          iss_part_r[s] <= mod_part_r[s];
        end
      end

      ym_sched_slot #(
        .SIGN_DEPTH(SIGN_DEPTH)
      ) u_slot (
        .i_clk(i_clk),
        .i_adv(adv),
        .i_bg2(blk_bg2),
        .i_ils(blk_ils),
        .i_row(gen_part[s].row),
        .i_k(gen_part[s].k),
        .i_rom_valid(rom_valid_r && !rst),
        .i_rom_exp(rom_circ_r.exp),
        .i_rom_base(rom_circ_r.base),
        .i_mod_exp(mod_circ_r.exp),
        .i_mod_base(mod_circ_r.base),
        .o_slot(iss_slot_r[s]),
        .o_col(iss_col_r[s]),
        .o_shift(iss_shift_r[s]),
        .o_kdeg(iss_kdeg_r[s]),
        .o_sign_addr(iss_sign_r[s])
      );
    end else begin : g_off
      assign rom_part_r[s] = '0;
      assign mod_part_r[s] = '0;
      assign iss_part_r[s] = '0;
      assign iss_slot_r[s] = '0;
      assign iss_col_r[s] = '0;
      assign iss_shift_r[s] = '0;
      assign iss_kdeg_r[s] = '0;
      assign iss_sign_r[s] = '0;
    end
  end

  // Hold the first iteration's last layer until the previous result is handed off
  assign guard = iss_circ_r.guarded && !i_handed_off[!iss_circ_r.tag];

  assign o_iss_valid = iss_valid_r && !guard;
  assign fire = o_iss_valid && !i_iss_stall;
  assign adv = !iss_valid_r || fire;

  assign o_iss_fire = fire;
  assign o_iss_act = {iss_part_r[1].act, iss_part_r[0].act};
  assign o_iss_col = iss_col_r[0];
  assign o_iss_ext = (iss_col_r[0] >= NUM_KERNEL_COLS[iss_circ_r.bg2]);
  assign o_iss_shift = iss_shift_r[0];
  assign o_iss_slot = iss_slot_r[0];
  assign o_iss_row = iss_part_r[0].row;
  assign o_iss_kdeg = iss_kdeg_r[0];
  assign o_iss_sign_addr = iss_sign_r[0];
  assign o_iss_first = iss_part_r[0].first;
  assign o_iss_last = iss_part_r[0].last;
  assign o_iss_tag = iss_circ_r.tag;
  assign o_iss_blk_first = iss_circ_r.blk_first;
  assign o_iss_iter_first = iss_circ_r.iter_first;
  assign o_iss_iter_last = iss_part_r[0].iter_last;
  assign o_iss_iter = iss_circ_r.iter;
  assign o_iss_iter_max = iss_circ_r.iter_max;
  assign o_iss_early_term = iss_circ_r.early_term;

  assign o_iss2_col = iss_col_r[1];
  assign o_iss2_ext = (iss_col_r[1] >= NUM_KERNEL_COLS[iss_circ_r.bg2]);
  assign o_iss2_shift = iss_shift_r[1];
  assign o_iss2_slot = iss_slot_r[1];
  assign o_iss2_row = iss_part_r[1].row;
  assign o_iss2_kdeg = iss_kdeg_r[1];
  assign o_iss2_sign_addr = iss_sign_r[1];
  assign o_iss2_first = iss_part_r[1].first;
  assign o_iss2_last = iss_part_r[1].last;
  assign o_iss2_iter_last = iss_part_r[1].iter_last;

  assign o_blk_start = gen_start;
  assign o_blk_start_tag = !gen_tag_r;

  assign o_blk_ctx = blk_ctx;
  assign o_blk_side = blk_side;

  assign o_busy = blk_next_valid || gen_active_r || rom_valid_r || mod_valid_r || iss_valid_r ||
                  drop_wait || soft_hold;

`ifndef SYNTHESIS
  // A soft-reset clear abandons the stalled circulant, so a_iss_hold never starts in a reset
  // cycle
  // A block never runs past its iteration limit
  a_iter_bound :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r |-> (gen_iter_r >= ITER_CNT_W'(1)) && (gen_iter_r <= blk_limit));
  a_iss_iter_bound :
  assert property (@(posedge i_clk) disable iff (rst)
    fire |-> (o_iss_iter <= ITER_CNT_W'(blk_ctx[o_iss_tag].max_iter) +
                            ITER_CNT_W'(blk_ctx[o_iss_tag].pre_iter)));
  // Pre-iterations come first and issue only core rows
  a_pre_first :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && gen_in_pre_r |-> (gen_iter_r <= ITER_CNT_W'(blk_pre)));
  a_pre_core :
  assert property (@(posedge i_clk) disable iff (rst)
    fire && iss_circ_r.pre |-> (o_iss_row < ROW_W'(CORE_ROWS)) && !o_iss_act[1]);
  // The issue register holds while stalled
  a_iss_hold :
  assert property (@(posedge i_clk) disable iff (rst)
    !rst && o_iss_valid && i_iss_stall |=> iss_valid_r && $stable(
      o_iss_col
  ) && $stable(
      o_iss_shift
  ));
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && iss_part_r[0].act |-> (iss_shift_r[0] < blk_ctx[iss_circ_r.tag].zc));
  // A group issues at least one circulant, and the slots of a pair never start, end or read
  // an extension column in the same cycle
  a_group_act :
  assert property (@(posedge i_clk) disable iff (rst) iss_valid_r |-> (|o_iss_act));
  a_pair_apart :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && (&o_iss_act) |-> !(o_iss_first && o_iss2_first) && !(o_iss_last && o_iss2_last) &&
                                    !(o_iss_ext && o_iss2_ext));
  a_pair_rows :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && o_iss_act[1] |-> (o_iss_row >= ROW_W'(CORE_ROWS)) &&
                                    (o_iss2_row >= ROW_W'(CORE_ROWS)) &&
                                    rows_disjoint(
      iss_circ_r.bg2, o_iss_row, o_iss2_row
  ));
  a_shift_range2 :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && iss_part_r[1].act |-> (iss_shift_r[1] < blk_ctx[iss_circ_r.tag].zc));
  // No extension row issues before the load of its side is complete
  a_ext_complete :
  assert property (@(posedge i_clk) disable iff (rst)
    fire && ((o_iss_act[0] && (o_iss_row >= ROW_W'(CORE_ROWS))) || o_iss_act[1]) |->
    i_side_complete[blk_side[o_iss_tag]]);
  a_hold_ext :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_hold |-> !gen_in_pre_r && (gen_row_r >= ROW_W'(CORE_ROWS)));
  // The lookahead is ready when a group ends, and it covers exactly the rest of the iteration
  a_group_len :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && (gen_k_r == '0) |-> (gen_len >= DEG_W'(MIN_GROUP_LEN)));
  a_look_ready :
  assert property (@(posedge i_clk) disable iff (rst) gen_layer_end && !gen_last_r && !gen_blk_end |-> look_ready);
  a_last_group :
  assert property (@(posedge i_clk) disable iff (rst) gen_active_r |-> (gen_last_r == look_empty));
  // Table indexes stay inside the tables
  a_row_range :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_emit |-> (gen_part[0].row < NUM_ROWS[blk_bg2]) && (gen_part[0].k < DEG_W'(MAX_DEG)) &&
                 (!gen_part[1].act || ((gen_part[1].row < NUM_ROWS[blk_bg2]) &&
                                       (gen_part[1].k < DEG_W'(MAX_DEG)))));
  // A budget stop comes only after min_iter full iterations, below the iteration limit and
  // for a block with budget_en, so a block without it never stops early
  a_stop_min_iter :
  assert property (@(posedge i_clk) disable iff (rst)
    budget_stop |-> !gen_in_pre_r &&
                    (gen_iter_r >= ITER_CNT_W'(blk_ctx[gen_tag_r].min_iter) + ITER_CNT_W'(blk_pre)));
  a_stop_below_max :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> (gen_iter_r < blk_limit));
  a_stop_budget_en :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> blk_ctx[gen_tag_r].budget_en);
  a_stop_never_off :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && !blk_ctx[gen_tag_r].budget_en |-> !budget_stop && !o_stop[gen_tag_r]);
  a_stop_at_boundary :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> gen_blk_end && gen_last_r);
  // A block start never takes a tag whose older block is not yet handed off, and no block
  // starts while a guarded circulant of the block before still reads the flag of that tag
  a_start_handed_off :
  assert property (@(posedge i_clk) disable iff (rst) gen_start |-> i_handed_off[!gen_tag_r]);
  a_guard_tag :
  assert property (@(posedge i_clk) disable iff (rst)
    (!(rom_valid_r && rom_circ_r.guarded) || (rom_circ_r.tag == gen_tag_r)) &&
    (!(mod_valid_r && mod_circ_r.guarded) || (mod_circ_r.tag == gen_tag_r)) &&
    (!(iss_valid_r && iss_circ_r.guarded) || (iss_circ_r.tag == gen_tag_r)));
  // The bound and the comparison follow a new block before its first decision
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (rst || gen_start) settle_r <= '0;
    else if (settle_r != '1) settle_r <= settle_r + 1'b1;
  end

  a_compare_settled :
  assert property (@(posedge i_clk) disable iff (rst) gen_layer_end && gen_last_r |-> (settle_r == '1));
  // A soft_en block with early termination never starts an iteration before the previous
  // verdict
  a_no_speculation :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_emit && gen_soft_r && blk_early_term && gen_iter_first_r && (gen_k_r == '0) && !gen_blk_first_r |->
    verdict[gen_tag_r] && !flush[gen_tag_r]);
`endif

endmodule
