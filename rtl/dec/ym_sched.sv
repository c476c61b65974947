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
  localparam int unsigned POS_W = ROW_W;
  localparam int unsigned POS_SPAN = 1 << POS_W;
  localparam int unsigned MIN_GROUP_LEN = 3;
  localparam int unsigned SUM_GROUPS = 6;
  localparam int unsigned SUM_SPAN = (MAX_ROWS + SUM_GROUPS - 1) / SUM_GROUPS;
  localparam int unsigned SPAN_W = 16;

  // Sum the kernel degrees of the rows above a row
  function automatic logic [SIGN_AW-1:0] sign_base(input logic graph, input int unsigned row);
    int unsigned sum;
    sum = 0;
    for (int unsigned r = 0; r < row; r++) sum += 32'(ROW_KERNEL_DEG[graph][r]);
    return SIGN_AW'(sum);
  endfunction

  // Sign-store address of the first circulant of each row
  logic [SIGN_AW-1:0] row_base[NUM_GRAPHS][MAX_ROWS];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_base_graph
    for (genvar r = 0; r < int'(MAX_ROWS); r++) begin : g_base_row
      localparam logic [SIGN_AW-1:0] BASE = sign_base(1'(g), r);
      assign row_base[g][r] = BASE;
    end
  end

  // Row and degree at each layer position. The tables span every value of a position index,
  // and the unused positions read as zero.
  logic [ROW_W-1:0] pos_row [NUM_GRAPHS][POS_SPAN];
  logic [DEG_W-1:0] pos_deg [NUM_GRAPHS][POS_SPAN];

  // Cost of each layer position in T_iter, after an active and after an inactive position,
  // from the stall tables of the build's schedule. Position 0 is charged the wrap count of
  // the row at the last active position instead.
  localparam int unsigned SCHEDULE = DUAL_ISSUE ? 1 : 0;

  logic [T_ITER_W-1:0] pos_cost_near [NUM_GRAPHS][POS_SPAN];
  logic [T_ITER_W-1:0] pos_cost_far [NUM_GRAPHS][POS_SPAN];
  logic [STALL_W-1:0] pos_wrap [NUM_GRAPHS][POS_SPAN];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_pos_graph
    for (genvar p = 0; p < int'(POS_SPAN); p++) begin : g_pos
      if (p < int'(NUM_ROWS[g])) begin : g_used
        assign pos_row[g][p] = LAYER_ROW[g][p];
        assign pos_deg[g][p] = ROW_DEG[g][LAYER_ROW[g][p]];
        assign pos_wrap[g][p] = ITER_STALL_WRAP[SCHEDULE][g][LAYER_ROW[g][p]];
        if (p == 0) begin : g_first
          assign pos_cost_near[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]);
          assign pos_cost_far[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]);
        end else begin : g_later
          assign pos_cost_near[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]) +
                                       T_ITER_W'(ITER_STALL_NEAR[SCHEDULE][g][LAYER_ROW[g][p]]);
          assign pos_cost_far[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]) +
                                      T_ITER_W'(ITER_STALL_FAR[SCHEDULE][g][LAYER_ROW[g][p]]);
        end
      end else begin : g_unused
        assign pos_row[g][p] = '0;
        assign pos_deg[g][p] = '0;
        assign pos_wrap[g][p] = '0;
        assign pos_cost_near[g][p] = '0;
        assign pos_cost_far[g][p] = '0;
      end
    end
  end

  localparam int unsigned COLS = BG1_COLS;

  // Columns of a row as a bit map
  function automatic logic [COLS-1:0] row_columns(input logic graph, input logic [ROW_W-1:0] row);
    logic [COLS-1:0] map;
    map = '0;
    for (int i = 0; i < int'(MAX_DEG); i++) begin
      if (i < int'(ROW_DEG[graph][row])) map[ROW_COL[graph][row][i]] = 1'b1;
    end
    return map;
  endfunction

  // Extension layers that share no column, by graph and layer position. This is the test of
  // the package's disjoint_rows, formed from one column map per row because evaluating
  // disjoint_rows for every row takes the linter and the simulator minutes. The maps are
  // constant, so the table reduces to constants.
  logic [POS_SPAN-1:0] pos_disjoint[NUM_GRAPHS][POS_SPAN];

  // An extension row at a layer position
  function automatic bit ext_position(input logic graph, input logic [POS_W-1:0] pos);
    return LAYER_ROW[graph][pos] >= ROW_W'(CORE_ROWS);
  endfunction

  if (DUAL_ISSUE) begin : g_disjoint
    logic [COLS-1:0] pos_map[NUM_GRAPHS][MAX_ROWS];

    for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
      for (genvar p = 0; p < int'(POS_SPAN); p++) begin : g_pos
        if (p < int'(NUM_ROWS[g])) begin : g_used
          assign pos_map[g][p] = row_columns(1'(g), LAYER_ROW[g][p]);
          for (genvar o = 0; o < int'(NUM_ROWS[g]); o++) begin : g_other
            localparam bit EXT = ext_position(1'(g), POS_W'(p)) && ext_position(1'(g), POS_W'(o)) && (p != o);
            assign pos_disjoint[g][p][o] = EXT && ((pos_map[g][p] & pos_map[g][o]) == '0);
          end
          assign pos_disjoint[g][p][POS_SPAN-1:NUM_ROWS[g]] = '0;
        end else begin : g_unused
          if (p < int'(MAX_ROWS)) begin : g_no_row
            assign pos_map[g][p] = '0;
          end
          assign pos_disjoint[g][p] = '0;
        end
      end
    end
  end else begin : g_no_pairs
    assign pos_disjoint = '{default: '0};
  end

  // Next block
  logic nxt_valid_r;
  ym_dec_blk_t nxt_r;
  logic [1:0] nxt_pre;

  // Generator state. A group is one layer, or under dual issue a pair of layers whose second
  // layer (slot 1) issues one cycle behind the first, so that the two extension-column reads,
  // first reads and last reads of a pair never meet in one cycle.
  logic gen_active_r;
  logic gen_tag_r;
  logic gen_bg2_r;
  logic [ILS_W-1:0] gen_ils_r;
  logic [2:0] gen_exp_r;
  logic [3:0] gen_base_r;
  logic [ITER_CNT_W-1:0] gen_limit_r;
  logic [1:0] gen_pre_r;
  logic gen_in_pre_r;
  logic gen_et_r;
  logic [MAX_ROWS-1:0] gen_act_r;
  logic [MAX_ROWS-1:0] gen_core_r;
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
  logic gen_drop;
  logic [1:0] flush_r;

  // Budget state of the block being generated
  logic gen_budget_en_r;
  logic [ITER_CNT_W-1:0] gen_stop_from_r;
  logic budget_stop;
  logic [1:0] stop_r;
  logic [ITER_CNT_W-1:0] stop_iter_r [2];
  logic [SLOT_IDX_W-1:0] budget_slot_r;
  logic budget_start_r;
  logic [BLK_AFTER_W-1:0] budget_after_r;

  // Active positions after the current group, and the next group one group ahead
  logic [MAX_ROWS-1:0] rem_r;
  logic [MAX_ROWS-1:0] first_map;
  logic [POS_W-1:0] next_pos_r;
  logic [POS_W-1:0] next2_pos_r;
  logic next2_valid_r;
  logic next3_valid_r;
  logic [1:0] look_stage_r;
  logic [ROW_W-1:0] look_row_r [2];
  logic [DEG_W-1:0] look_deg_r [2];
  logic look_pair_r;
  logic [DEG_W-1:0] look_len_r;
  logic look_ext_r;
  logic look_last_r;
  logic [MAX_ROWS-1:0] look_rest_r;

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

  logic [SLOT_W-1:0] rom_slot_r [2];
  logic [COL_W-1:0] rom_col_r [2];
  logic [ZC_W-1:0] rom_value_r [2];
  logic [DEG_W-1:0] rom_kdeg_r [2];
  logic [SIGN_AW-1:0] rom_sign_r [2];

  logic [SLOT_W-1:0] mod_slot_r [2];
  logic [COL_W-1:0] mod_col_r [2];
  logic [ZC_W-1:0] mod_low_r [2];
  logic [ZC_W-1:0] mod_rem_r [2];
  logic [DEG_W-1:0] mod_kdeg_r [2];
  logic [SIGN_AW-1:0] mod_sign_r [2];

  logic [SLOT_W-1:0] iss_slot_r [2];
  logic [COL_W-1:0] iss_col_r [2];
  logic [ZC_W-1:0] iss_shift_r [2];
  logic [DEG_W-1:0] iss_kdeg_r [2];
  logic [SIGN_AW-1:0] iss_sign_r [2];

  logic guard;
  logic fire;
  logic rst;
  logic gen_emit;
  logic gen_layer_end;
  logic gen_blk_end;
  logic gen_start;

  logic [1:0] release_pipe_r;
  logic [1:0] release_side_r;
  logic drop_wait_r;
  logic drop_tag_r;
  logic drop_side_r;
  logic drop_done;

  // Block parameter bank
  ym_cb_ctx_t ctx_r [2];
  logic side_r [2];

  assign rst = !i_rst_n || i_srst_clear;

  // Accept the next block into a holding register
  assign o_dec_blk_ready = !nxt_valid_r && i_rst_n && !i_srst_clear;

  // Hold an extension group at its first circulant while the side still loads. A block that
  // passed meanwhile ends there without another circulant.
  assign gen_hold = gen_active_r && gen_ext_r && (gen_k_r == '0) &&
                    !i_side_complete[side_r[gen_tag_r]];
  assign gen_drop = gen_hold && flush_r[gen_tag_r];

  // Start a block when the generator is free or ends its block now
  assign gen_len = DUAL_ISSUE ? gen_len_r : gen_deg_r;
  assign gen_emit = gen_active_r && adv && !gen_hold;
  assign gen_layer_end = gen_emit && (gen_k_r == gen_len - 1'b1);
  assign gen_blk_end = gen_layer_end &&
                       (flush_r[gen_tag_r] || (gen_last_r && (gen_iter_r == gen_limit_r)) || budget_stop);
  assign gen_start = nxt_valid_r && (!gen_active_r || gen_blk_end || gen_drop) && adv;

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

  // Encode a one-hot position
  function automatic logic [POS_W-1:0] hot_index(input logic [MAX_ROWS-1:0] hot);
    logic [POS_W-1:0] index;
    index = '0;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      if (hot[p]) index = index | POS_W'(p);
    end
    return index;
  endfunction

  always_ff @(posedge i_clk) begin
    if (rst) begin
      nxt_valid_r <= 1'b0;
    end else if (i_dec_blk_valid && o_dec_blk_ready) begin
      nxt_valid_r <= 1'b1;
    end else if (gen_start) begin
      nxt_valid_r <= 1'b0;
    end
    if (i_dec_blk_valid && o_dec_blk_ready) nxt_r <= i_dec_blk;
  end

  // Pre-iterations run only with early termination on a final kernel
  assign nxt_pre = (nxt_r.ctx.early_term && nxt_r.kernel_final) ? nxt_r.ctx.pre_iter : 2'd0;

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
    end else if (gen_start) begin
      gen_active_r <= 1'b1;
      gen_tag_r <= !gen_tag_r;
      gen_budget_en_r <= nxt_r.ctx.budget_en;
      gen_in_pre_r <= (nxt_pre != 2'd0);
      gen_iter_r <= ITER_CNT_W'(1);
      gen_row_r <= pos_row[nxt_r.ctx.bg2][0];
      gen_deg_r <= pos_deg[nxt_r.ctx.bg2][0];
      gen_pair_r <= 1'b0;
      gen_len_r <= pos_deg[nxt_r.ctx.bg2][0];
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
        if (gen_iter_r == ITER_CNT_W'(gen_pre_r)) gen_in_pre_r <= 1'b0;
        gen_iter_r <= gen_iter_r + 1'b1;
        gen_row_r <= pos_row[gen_bg2_r][0];
        gen_deg_r <= pos_deg[gen_bg2_r][0];
        gen_pair_r <= 1'b0;
        gen_len_r <= pos_deg[gen_bg2_r][0];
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

  // Latch the block parameters at its start
  always_ff @(posedge i_clk) begin
    if (gen_start) begin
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
      ctx_r[!gen_tag_r] <= nxt_r.ctx;
      side_r[!gen_tag_r] <= nxt_r.side;
    end
  end

  // Active positions of a block's first iteration, without position 0 that it starts with
  assign first_map = (nxt_pre != 2'd0) ? core_positions(
      nxt_r.ctx.bg2
  ) & ~MAX_ROWS'(1) : active_positions(
      nxt_r.ctx.bg2, nxt_r.active_ext
  ) & ~MAX_ROWS'(1);

  // Keep the active positions that the iteration has still to visit, among the core rows in a
  // pre-iteration
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rem_r <= '0;
    end else if (gen_start) begin
      rem_r <= first_map;
    end else if (gen_layer_end && !gen_blk_end) begin
      if (!gen_last_r) begin
        rem_r <= look_rest_r;
      end else if (gen_in_pre_r && (gen_iter_r != ITER_CNT_W'(gen_pre_r))) begin
        rem_r <= gen_core_r & ~MAX_ROWS'(1);
      end else begin
        rem_r <= gen_act_r & ~MAX_ROWS'(1);
      end
    end
  end

  // The next group is worked out in two register stages while the current group issues. A
  // group issues at least MIN_GROUP_LEN circulants, so both stages are ready at its last one.
  always_ff @(posedge i_clk) begin
    if (rst || gen_start || gen_layer_end) begin
      look_stage_r <= '0;
    end else begin
      look_stage_r <= {look_stage_r[0], 1'b1};
    end
  end

  // Stage 1: find the first two remaining positions and whether a third remains
  always_ff @(posedge i_clk) begin
    logic [MAX_ROWS-1:0] below_one;
    logic [MAX_ROWS-1:0] below_two;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      below_one[p] = |(rem_r & ({MAX_ROWS{1'b1}} >> (int'(MAX_ROWS) - p)));
    end
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      below_two[p] = |(rem_r & below_one & ({MAX_ROWS{1'b1}} >> (int'(MAX_ROWS) - p)));
    end
    next_pos_r <= hot_index(rem_r & ~below_one);
    next2_pos_r <= hot_index(rem_r & below_one & ~below_two);
    next2_valid_r <= |(rem_r & below_one);
    next3_valid_r <= |(rem_r & below_two);
  end

  // Stage 2: form the group. Under dual issue the second position joins the first when both
  // are extension rows that share no column. Pairs are formed greedily along the active
  // positions, because a group always starts at the first position that the previous group
  // left.
  always_ff @(posedge i_clk) begin
    logic [ROW_W-1:0] row [2];
    logic [DEG_W-1:0] deg [2];
    logic pair;
    logic swap;
    logic [MAX_ROWS-1:0] taken;
    row[0] = pos_row[gen_bg2_r][next_pos_r];
    row[1] = pos_row[gen_bg2_r][next2_pos_r];
    deg[0] = pos_deg[gen_bg2_r][next_pos_r];
    deg[1] = pos_deg[gen_bg2_r][next2_pos_r];
    pair = DUAL_ISSUE && next2_valid_r && pos_disjoint[gen_bg2_r][next_pos_r][next2_pos_r];
    // Put the shorter row first when the pair would otherwise end both rows in one cycle
    swap = pair && (deg[0] == deg[1] + 1'b1);
    taken = (MAX_ROWS'(1) << next_pos_r) | (pair ? (MAX_ROWS'(1) << next2_pos_r) : '0);
    look_row_r[0] <= swap ? row[1] : row[0];
    look_deg_r[0] <= swap ? deg[1] : deg[0];
    look_row_r[1] <= swap ? row[0] : row[1];
    look_deg_r[1] <= swap ? deg[0] : deg[1];
    look_pair_r <= pair;
    if (!pair) look_len_r <= deg[0];
    else if (swap) look_len_r <= deg[0] + 1'b1;
    else if (deg[0] > deg[1]) look_len_r <= deg[0];
    else look_len_r <= deg[1] + 1'b1;
    look_ext_r <= (row[0] >= ROW_W'(CORE_ROWS));
    look_last_r <= pair ? !next3_valid_r : !next2_valid_r;
    look_rest_r <= rem_r & ~taken;
  end

  // Iteration bound of the block being generated. The active positions are latched at the
  // block start, so the bound is ready three cycles later, long before the first decision.
  logic [T_ITER_W-1:0] cost_part_r [SUM_GROUPS];
  logic [T_ITER_W-1:0] cost_sum_r;
  logic [MAX_ROWS-1:0] last_hot_r;
  logic [STALL_W-1:0] wrap_r;
  logic [2:0] cost_step_r;
  logic [T_ITER_W-1:0] t_iter_r [2];
  logic [SUM_GROUPS*SUM_SPAN-1:0] cost_act;
  logic [SUM_GROUPS*SUM_SPAN-1:0] cost_prev;

  assign cost_act = (SUM_GROUPS * SUM_SPAN)'(gen_act_r);
  assign cost_prev = (SUM_GROUPS * SUM_SPAN)'({gen_act_r[MAX_ROWS-2:0], 1'b0});

  // Add the costs of the active positions in groups
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < int'(SUM_GROUPS); j++) begin
      logic [T_ITER_W-1:0] part;
      part = '0;
      for (int i = 0; i < int'(SUM_SPAN); i++) begin
        if (cost_act[j*SUM_SPAN+i]) begin
          part = part + (cost_prev[j*SUM_SPAN+i] ? pos_cost_near[gen_bg2_r][j*SUM_SPAN+i] :
                                                   pos_cost_far[gen_bg2_r][j*SUM_SPAN+i]);
        end
      end
      cost_part_r[j] <= part;
    end
  end

  // Mark the last active position
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      last_hot_r[p] <= (gen_act_r >> p) == MAX_ROWS'(1);
    end
  end

  // Add the group sums and select the wrap count
  always_ff @(posedge i_clk) begin
    logic [T_ITER_W-1:0] sum;
    logic [STALL_W-1:0] wrap;
    sum = '0;
    for (int j = 0; j < int'(SUM_GROUPS); j++) sum = sum + cost_part_r[j];
    cost_sum_r <= sum;
    wrap = '0;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      if (last_hot_r[p]) wrap = wrap | pos_wrap[gen_bg2_r][p];
    end
    wrap_r <= wrap;
  end

  // Store the bound under the block's tag
  always_ff @(posedge i_clk) begin
    if (rst) begin
      cost_step_r <= '0;
    end else begin
      cost_step_r <= {cost_step_r[1:0], gen_start};
    end
    if (cost_step_r[2]) t_iter_r[gen_tag_r] <= cost_sum_r + T_ITER_W'(wrap_r);
  end

  // Deadline comparison, evaluated every cycle for the block being generated, with registered
  // operands, a carry-save tree and one carry-propagate add. TIME, T_iter and the reserve enter
  // inverted, so their three carry-ins of one are folded into the T_TAIL constant.
  localparam logic [TIME_W-1:0] TAIL_TERM = TIME_W'(3) - TIME_W'(T_TAIL);

  logic [TIME_W-1:0] cmp_deadline_r;
  logic [TIME_W-1:0] cmp_time_r;
  logic [T_ITER_W-1:0] cmp_iter_r;
  logic [RESV_W-1:0] cmp_reserve_r;
  logic [TIME_W-1:0] slack;
  logic fits_r;

  always_ff @(posedge i_clk) begin
    cmp_deadline_r <= ctx_r[gen_tag_r].deadline;
    cmp_time_r <= i_time;
    cmp_iter_r <= t_iter_r[gen_tag_r];
    cmp_reserve_r <= i_reserve;
  end

  // Compress five terms to two
  always_comb begin
    logic [TIME_W-1:0] term [5];
    logic [TIME_W-1:0] sum_a;
    logic [TIME_W-1:0] carry_a;
    logic [TIME_W-1:0] sum_b;
    logic [TIME_W-1:0] carry_b;
    logic [TIME_W-1:0] sum_c;
    logic [TIME_W-1:0] carry_c;
    term[0] = cmp_deadline_r;
    term[1] = ~cmp_time_r;
    term[2] = ~TIME_W'(cmp_iter_r);
    term[3] = ~TIME_W'(cmp_reserve_r);
    term[4] = TAIL_TERM;
    sum_a = term[0] ^ term[1] ^ term[2];
    carry_a = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum_b = term[3] ^ term[4] ^ sum_a;
    carry_b = ((term[3] & term[4]) | (term[3] & sum_a) | (term[4] & sum_a)) << 1;
    sum_c = carry_a ^ carry_b ^ sum_b;
    carry_c = ((carry_a & carry_b) | (carry_a & sum_b) | (carry_b & sum_b)) << 1;
    slack = sum_c + carry_c;
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      fits_r <= 1'b1;
    end else begin
      fits_r <= !slack[TIME_W-1];
    end
  end

  // Stop where the next full iteration would start, after at least min_iter full iterations
  // and never in a pre-iteration
  assign budget_stop = gen_layer_end && gen_last_r && gen_budget_en_r && !gen_in_pre_r &&
                       (gen_iter_r >= gen_stop_from_r) && (gen_iter_r < gen_limit_r) && !fits_r;

  // Report the stopped iteration to the termination unit, which may already hold the
  // queue entry of the last layer
  always_ff @(posedge i_clk) begin
    if (rst) begin
      stop_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (gen_start && (1'(t) == !gen_tag_r)) stop_r[t] <= 1'b0;
        else if (budget_stop && (1'(t) == gen_tag_r)) stop_r[t] <= 1'b1;
      end
    end
    if (budget_stop) stop_iter_r[gen_tag_r] <= gen_iter_r;
  end

  // Report each block start to the waiting counts. A block in the holding register has not
  // started, so it still counts as waiting for the block being decoded.
  always_ff @(posedge i_clk) begin
    if (rst) begin
      budget_start_r <= 1'b0;
      budget_slot_r <= '0;
      budget_after_r <= '0;
    end else begin
      budget_start_r <= gen_start;
      if (gen_start) begin
        budget_slot_r <= nxt_r.ctx.slot;
        budget_after_r <= nxt_r.ctx.blocks_after;
      end
    end
  end

  assign o_stop = stop_r;
  assign o_stop_iter = stop_iter_r;
  assign o_budget_slot = budget_slot_r;
  assign o_budget_start = budget_start_r;
  assign o_budget_after = budget_after_r;

  // Length of the last full iteration followed by another iteration of its block
  logic iter_mark;
  logic mark_valid_r;
  logic mark_full_r;
  logic mark_tag_r;
  logic [ITER_CNT_W-1:0] mark_iter_r;
  logic [SPAN_W-1:0] span_r;
  logic [SPAN_W-1:0] iter_cycles_r;

  assign iter_mark = fire && iss_circ_r.iter_first && iss_part_r[0].act && iss_part_r[0].first;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      mark_valid_r <= 1'b0;
      span_r <= '0;
    end else if (iter_mark) begin
      mark_valid_r <= 1'b1;
      span_r <= SPAN_W'(1);
    end else if (span_r != '1) begin
      span_r <= span_r + 1'b1;
    end
    if (iter_mark) begin
      mark_full_r <= !iss_circ_r.pre;
      mark_tag_r <= iss_circ_r.tag;
      mark_iter_r <= iss_circ_r.iter;
    end
  end

  // Keep the status across a soft reset, which drops only the blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_cycles_r <= '0;
    end else if (iter_mark && mark_valid_r && mark_full_r && !i_srst_clear &&
                 (mark_tag_r == iss_circ_r.tag) && (iss_circ_r.iter == mark_iter_r + 1'b1)) begin
      iter_cycles_r <= span_r;
    end
  end

  assign o_iter_cycles = iter_cycles_r;

  // Hold early-termination requests until the layer boundary
  always_ff @(posedge i_clk) begin
    if (rst) begin
      flush_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (gen_start && (1'(t) == !gen_tag_r)) flush_r[t] <= 1'b0;
        else if (i_flush_valid && (i_flush_tag == 1'(t))) flush_r[t] <= 1'b1;
      end
    end
  end

  always_comb begin
    gen_circ.bg2 = gen_bg2_r;
    gen_circ.ils = gen_ils_r;
    gen_circ.exp = gen_exp_r;
    gen_circ.base = gen_base_r;
    gen_circ.tag = gen_tag_r;
    gen_circ.blk_first = gen_blk_first_r;
    gen_circ.blk_last = gen_blk_end;
    gen_circ.iter_first = gen_iter_first_r;
    gen_circ.iter = gen_iter_r;
    gen_circ.iter_max = (gen_iter_r == gen_limit_r);
    gen_circ.early_term = gen_et_r;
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
      logic [SLOT_W-1:0] tab_slot;
      logic [COL_W-1:0] tab_col;
      logic [ZC_W-1:0] tab_value;
      logic [DEG_W-1:0] tab_kdeg;
      logic [SIGN_AW-1:0] tab_sign;

      // Stage 1: read the base-graph tables through the read order, zero past their ends
      always_comb begin
        tab_slot = '0;
        tab_col = '0;
        tab_value = '0;
        tab_kdeg = '0;
        tab_sign = '0;
        if (gen_part[s].row < ROW_W'(MAX_ROWS)) begin
          tab_kdeg = ROW_KERNEL_DEG[gen_bg2_r][gen_part[s].row];
          if (gen_part[s].k < DEG_W'(MAX_DEG)) begin
            tab_slot = READ_SLOT[gen_bg2_r][gen_part[s].row][gen_part[s].k];
            tab_sign = row_base[gen_bg2_r][gen_part[s].row] + SIGN_AW'(tab_slot);
            if (tab_slot < SLOT_W'(MAX_DEG)) begin
              tab_col = ROW_COL[gen_bg2_r][gen_part[s].row][tab_slot];
              tab_value = ROW_SHIFT[gen_bg2_r][gen_ils_r][gen_part[s].row][tab_slot];
            end
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (adv) begin
          rom_part_r[s] <= gen_part[s];
          rom_slot_r[s] <= tab_slot;
          rom_col_r[s] <= tab_col;
          rom_value_r[s] <= tab_value;
          rom_kdeg_r[s] <= tab_kdeg;
          rom_sign_r[s] <= tab_sign;
        end
      end

      // Stage 2: upper half of the shift reduction, V >> j mod a
      always_ff @(posedge i_clk) begin
        if (adv) begin
          logic [ZC_W-1:0] rem;
          rem = rom_value_r[s] >> rom_circ_r.exp;
          for (int k = 7; k >= 4; k--) begin
            if ({2'b00, rem} >= (11'(rom_circ_r.base) << k)) rem = rem - ZC_W'(11'(rom_circ_r.base) << k);
          end
          mod_part_r[s] <= rom_part_r[s];
          mod_slot_r[s] <= rom_slot_r[s];
          mod_col_r[s] <= rom_col_r[s];
          mod_rem_r[s] <= rem;
          mod_low_r[s] <= rom_value_r[s] & ZC_W'((1 << rom_circ_r.exp) - 1);
          mod_kdeg_r[s] <= rom_kdeg_r[s];
          mod_sign_r[s] <= rom_sign_r[s];
        end
      end

      // Stage 3: lower half and recombination into the issue register
      always_ff @(posedge i_clk) begin
        if (adv) begin
          logic [ZC_W-1:0] rem;
          rem = mod_rem_r[s];
          for (int k = 3; k >= 0; k--) begin
            if ({2'b00, rem} >= (11'(mod_circ_r.base) << k)) rem = rem - ZC_W'(11'(mod_circ_r.base) << k);
          end
          iss_part_r[s] <= mod_part_r[s];
          iss_slot_r[s] <= mod_slot_r[s];
          iss_col_r[s] <= mod_col_r[s];
          iss_shift_r[s] <= (rem << mod_circ_r.exp) | mod_low_r[s];
          iss_kdeg_r[s] <= mod_kdeg_r[s];
          iss_sign_r[s] <= mod_sign_r[s];
        end
      end
    end else begin : g_off
      assign rom_part_r[s] = '0;
      assign rom_slot_r[s] = '0;
      assign rom_col_r[s] = '0;
      assign rom_value_r[s] = '0;
      assign rom_kdeg_r[s] = '0;
      assign rom_sign_r[s] = '0;
      assign mod_part_r[s] = '0;
      assign mod_slot_r[s] = '0;
      assign mod_col_r[s] = '0;
      assign mod_rem_r[s] = '0;
      assign mod_low_r[s] = '0;
      assign mod_kdeg_r[s] = '0;
      assign mod_sign_r[s] = '0;
      assign iss_part_r[s] = '0;
      assign iss_slot_r[s] = '0;
      assign iss_col_r[s] = '0;
      assign iss_shift_r[s] = '0;
      assign iss_kdeg_r[s] = '0;
      assign iss_sign_r[s] = '0;
    end
  end

  // Hold the first iteration's last layer until the previous result is handed off
  assign guard = ((iss_part_r[0].act && iss_part_r[0].first && iss_part_r[0].iter_last) ||
                  (iss_part_r[1].act && iss_part_r[1].first && iss_part_r[1].iter_last)) &&
                 (iss_circ_r.iter == ITER_CNT_W'(1)) && !i_handed_off[!iss_circ_r.tag];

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

  for (genvar t = 0; t < 2; t++) begin : g_bank
    assign o_blk_ctx[t] = ctx_r[t];
    assign o_blk_side[t] = side_r[t];
  end

  // Wait for the circulants of a block that ended in a hold to leave the table stages
  always_ff @(posedge i_clk) begin
    if (rst) begin
      drop_wait_r <= 1'b0;
    end else if (gen_drop) begin
      drop_wait_r <= 1'b1;
    end else if (drop_done) begin
      drop_wait_r <= 1'b0;
    end
    if (gen_drop) begin
      drop_tag_r <= gen_tag_r;
      drop_side_r <= side_r[gen_tag_r];
    end
  end

  assign drop_done = drop_wait_r && !(rom_valid_r && (rom_circ_r.tag == drop_tag_r)) &&
                     !(mod_valid_r && (mod_circ_r.tag == drop_tag_r)) &&
                     !(iss_valid_r && (iss_circ_r.tag == drop_tag_r));

  // Release the side two cycles after the block's last read
  always_ff @(posedge i_clk) begin
    if (rst) begin
      release_pipe_r <= '0;
    end else begin
      release_pipe_r <= {release_pipe_r[0], (fire && iss_circ_r.blk_last) || drop_done};
    end
    release_side_r <= {release_side_r[0], drop_done ? drop_side_r : side_r[iss_circ_r.tag]};
  end

  assign o_dec_release = release_pipe_r[1] && !rst;
  assign o_dec_release_side = release_side_r[1];

  assign o_busy = nxt_valid_r || gen_active_r || rom_valid_r || mod_valid_r || iss_valid_r ||
                  drop_wait_r;

`ifndef SYNTHESIS
  // Stable payload while the next block waits. A soft-reset clear abandons the waiting block
  // and the stalled circulant, so neither this check nor a_iss_hold starts in a reset cycle.
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (rst)
    !rst && i_dec_blk_valid && !o_dec_blk_ready |=> i_dec_blk_valid);
  // A block never runs past its iteration limit
  a_iter_bound :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r |-> (gen_iter_r >= ITER_CNT_W'(1)) && (gen_iter_r <= gen_limit_r));
  a_iss_iter_bound :
  assert property (@(posedge i_clk) disable iff (rst)
    fire |-> (o_iss_iter <= ITER_CNT_W'(ctx_r[o_iss_tag].max_iter) +
                            ITER_CNT_W'(ctx_r[o_iss_tag].pre_iter)));
  // Pre-iterations come first and issue only core rows
  a_pre_first :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && gen_in_pre_r |-> (gen_iter_r <= ITER_CNT_W'(gen_pre_r)));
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
    iss_valid_r && iss_part_r[0].act |-> (iss_shift_r[0] < ctx_r[iss_circ_r.tag].zc));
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
    iss_valid_r && iss_part_r[1].act |-> (iss_shift_r[1] < ctx_r[iss_circ_r.tag].zc));
  // No extension row issues before the load of its side is complete
  a_ext_complete :
  assert property (@(posedge i_clk) disable iff (rst)
    fire && ((o_iss_act[0] && (o_iss_row >= ROW_W'(CORE_ROWS))) || o_iss_act[1]) |->
    i_side_complete[side_r[o_iss_tag]]);
  a_hold_ext :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_hold |-> !gen_in_pre_r && (gen_row_r >= ROW_W'(CORE_ROWS)));
  // The lookahead is ready when a group ends, and it covers exactly the rest of the iteration
  a_group_len :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && (gen_k_r == '0) |-> (gen_len >= DEG_W'(MIN_GROUP_LEN)));
  a_look_ready :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_layer_end && !gen_last_r && !gen_blk_end |-> look_stage_r[1]);
  a_last_group :
  assert property (@(posedge i_clk) disable iff (rst) gen_active_r |-> (gen_last_r == (rem_r == '0)));
  // Table indexes stay inside the tables
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (rst)
    rom_valid_r |-> (rom_slot_r[0] < SLOT_W'(MAX_DEG)) && (rom_slot_r[1] < SLOT_W'(MAX_DEG)));
  a_row_range :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_emit |-> (gen_part[0].row < NUM_ROWS[gen_bg2_r]) && (gen_part[0].k < DEG_W'(MAX_DEG)) &&
                 (!gen_part[1].act || ((gen_part[1].row < NUM_ROWS[gen_bg2_r]) &&
                                       (gen_part[1].k < DEG_W'(MAX_DEG)))));
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && look_stage_r[1] && !gen_last_r |-> (next_pos_r < NUM_ROWS[gen_bg2_r]) &&
                                       (!next2_valid_r || (next2_pos_r < NUM_ROWS[gen_bg2_r])));
  // A budget stop comes only after min_iter full iterations, below the iteration limit and
  // for a block with budget_en, so a block without it never stops early
  a_stop_min_iter :
  assert property (@(posedge i_clk) disable iff (rst)
    budget_stop |-> !gen_in_pre_r &&
                    (gen_iter_r >= ITER_CNT_W'(ctx_r[gen_tag_r].min_iter) + ITER_CNT_W'(gen_pre_r)));
  a_stop_below_max :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> (gen_iter_r < gen_limit_r));
  a_stop_budget_en :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> ctx_r[gen_tag_r].budget_en);
  a_stop_never_off :
  assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && !ctx_r[gen_tag_r].budget_en |-> !budget_stop && !stop_r[gen_tag_r]);
  a_stop_at_boundary :
  assert property (@(posedge i_clk) disable iff (rst) budget_stop |-> gen_blk_end && gen_last_r);
  // The bound and the comparison follow a new block before its first decision
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (rst || gen_start) settle_r <= '0;
    else if (settle_r != '1) settle_r <= settle_r + 1'b1;
  end

  a_compare_settled :
  assert property (@(posedge i_clk) disable iff (rst) gen_layer_end && gen_last_r |-> (settle_r == '1));
  // Exactly one position supplies the wrap count of the bound
  a_wrap_one_position :
  assert property (@(posedge i_clk) disable iff (rst) gen_active_r && |settle_r |-> $onehot(last_hot_r));
  // A side is released once per block
  a_release_once :
  assert property (@(posedge i_clk) disable iff (rst) !(drop_done && fire && iss_circ_r.blk_last));
`endif

endmodule
