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

  // Channel-buffer release
  output logic o_dec_release,
  output logic o_dec_release_side,

  output logic o_busy
);

  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned POS_W = ROW_W;

  // Sum the kernel degrees of the rows above a row
  function automatic logic [SIGN_AW-1:0] sign_base(input logic graph, input int unsigned row);
    int unsigned sum;
    sum = 0;
    for (int unsigned r = 0; r < row; r++) sum += 32'(ROW_KERNEL_DEG[graph][r]);
    return SIGN_AW'(sum);
  endfunction

  // Tables in read order, so that one lookup gives each field of a circulant
  logic [COL_W-1:0] read_col [NUM_GRAPHS][MAX_ROWS][MAX_DEG];
  logic [ZC_W-1:0] read_value [NUM_GRAPHS][NUM_SETS][MAX_ROWS][MAX_DEG];
  logic [SIGN_AW-1:0] read_sign [NUM_GRAPHS][MAX_ROWS][MAX_DEG];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
    for (genvar r = 0; r < int'(MAX_ROWS); r++) begin : g_row
      localparam logic [SIGN_AW-1:0] BASE = sign_base(1'(g), r);
      for (genvar k = 0; k < int'(MAX_DEG); k++) begin : g_read
        assign read_col[g][r][k] = ROW_COL[g][r][READ_SLOT[g][r][k]];
        assign read_sign[g][r][k] = BASE + SIGN_AW'(READ_SLOT[g][r][k]);
        for (genvar i = 0; i < int'(NUM_SETS); i++) begin : g_set
          assign read_value[g][i][r][k] = ROW_SHIFT[g][i][r][READ_SLOT[g][r][k]];
        end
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

  // Extension rows that share no column, by graph and row. This is the test of the package's
  // disjoint_rows, formed from one column map per row because evaluating disjoint_rows for
  // every row takes the linter and the simulator minutes. The maps are constant, so the
  // table reduces to constants.
  logic [MAX_ROWS-1:0] disjoint_map [NUM_GRAPHS][MAX_ROWS];

  if (DUAL_ISSUE) begin : g_disjoint
    logic [COLS-1:0] row_map [NUM_GRAPHS][MAX_ROWS];

    for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
      for (genvar r = 0; r < int'(MAX_ROWS); r++) begin : g_row
        assign row_map[g][r] = row_columns(1'(g), ROW_W'(r));
        for (genvar o = 0; o < int'(MAX_ROWS); o++) begin : g_other
          localparam bit EXT = (r >= CORE_ROWS) && (o >= CORE_ROWS) && (r != o) &&
                               (r < int'(NUM_ROWS[g])) && (o < int'(NUM_ROWS[g]));
          assign disjoint_map[g][r][o] = EXT && ((row_map[g][r] & row_map[g][o]) == '0);
        end
      end
    end
  end else begin : g_no_pairs
    assign disjoint_map = '{default: '0};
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
  logic [POS_W-1:0] gen_pos_r;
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
  logic [1:0] flush_r;

  // Next group lookahead
  logic [POS_W-1:0] look_pos_r;
  logic look_none_r;
  logic [POS_W-1:0] look2_pos;
  logic look_pair;
  logic [ROW_W-1:0] look_row [2];
  logic [DEG_W-1:0] look_deg [2];
  logic look_swap;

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

  // Block parameter bank
  ym_cb_ctx_t ctx_r [2];
  logic side_r [2];

  assign rst = !i_rst_n || i_srst_clear;

  // Accept the next block into a holding register
  assign o_dec_blk_ready = !nxt_valid_r && i_rst_n && !i_srst_clear;

  // Start a block when the generator is free or ends its block now
  assign gen_len = DUAL_ISSUE ? gen_len_r : gen_deg_r;
  assign gen_layer_end = gen_active_r && adv && (gen_k_r == gen_len - 1'b1);
  assign gen_blk_end = gen_layer_end &&
                       (flush_r[gen_tag_r] || (look_none_r && (gen_iter_r == gen_limit_r)));
  assign gen_start = nxt_valid_r && (!gen_active_r || gen_blk_end) && adv;
  assign gen_emit = gen_active_r && adv;

  // Find the active layer positions of a block
  function automatic logic [MAX_ROWS-1:0] active_positions(input logic bg2,
                                                          input logic [EXT_ROWS-1:0] active_ext);
    logic [MAX_ROWS-1:0] map;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      logic [ROW_W-1:0] row;
      row = LAYER_ROW[bg2][p];
      if (p >= int'(NUM_ROWS[bg2])) map[p] = 1'b0;
      else if (row < ROW_W'(CORE_ROWS)) map[p] = 1'b1;
      else map[p] = active_ext[row-ROW_W'(CORE_ROWS)];
    end
    return map;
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

  // Look up the first active position above a position
  function automatic logic [POS_W:0] next_position(input logic [MAX_ROWS-1:0] act,
                                                   input logic [POS_W-1:0] pos);
    logic [POS_W:0] found;
    found = {1'b1, POS_W'(0)};
    for (int p = int'(MAX_ROWS) - 1; p >= 0; p--) begin
      if (act[p] && (POS_W'(p) > pos)) found = {1'b0, POS_W'(p)};
    end
    return found;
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
      gen_pos_r <= '0;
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
    end else if (gen_start) begin
      gen_active_r <= 1'b1;
      gen_tag_r <= !gen_tag_r;
      gen_in_pre_r <= (nxt_pre != 2'd0);
      gen_iter_r <= ITER_CNT_W'(1);
      gen_pos_r <= '0;
      gen_row_r <= LAYER_ROW[nxt_r.ctx.bg2][0];
      gen_deg_r <= ROW_DEG[nxt_r.ctx.bg2][LAYER_ROW[nxt_r.ctx.bg2][0]];
      gen_pair_r <= 1'b0;
      gen_len_r <= ROW_DEG[nxt_r.ctx.bg2][LAYER_ROW[nxt_r.ctx.bg2][0]];
      gen_k_r <= '0;
      gen_iter_first_r <= 1'b1;
      gen_blk_first_r <= 1'b1;
    end else if (gen_blk_end) begin
      gen_active_r <= 1'b0;
    end else if (gen_layer_end) begin
      gen_k_r <= '0;
      gen_blk_first_r <= 1'b0;
      if (look_none_r) begin
        if (gen_iter_r == ITER_CNT_W'(gen_pre_r)) gen_in_pre_r <= 1'b0;
        gen_iter_r <= gen_iter_r + 1'b1;
        gen_pos_r <= '0;
        gen_row_r <= LAYER_ROW[gen_bg2_r][0];
        gen_deg_r <= ROW_DEG[gen_bg2_r][LAYER_ROW[gen_bg2_r][0]];
        gen_pair_r <= 1'b0;
        gen_len_r <= ROW_DEG[gen_bg2_r][LAYER_ROW[gen_bg2_r][0]];
        gen_iter_first_r <= 1'b1;
      end else begin
        gen_pos_r <= look_pair ? look2_pos : look_pos_r;
        gen_row_r <= look_swap ? look_row[1] : look_row[0];
        gen_deg_r <= look_swap ? look_deg[1] : look_deg[0];
        gen_row2_r <= look_swap ? look_row[0] : look_row[1];
        gen_deg2_r <= look_swap ? look_deg[0] : look_deg[1];
        gen_pair_r <= look_pair;
        if (!look_pair) gen_len_r <= look_deg[0];
        else if (look_swap) gen_len_r <= look_deg[0] + 1'b1;
        else if (look_deg[0] > look_deg[1]) gen_len_r <= look_deg[0];
        else gen_len_r <= look_deg[1] + 1'b1;
        gen_iter_first_r <= 1'b0;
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
      ctx_r[!gen_tag_r] <= nxt_r.ctx;
      side_r[!gen_tag_r] <= nxt_r.side;
    end
  end

  // Find the next active layer position, among the core rows in a pre-iteration. Under dual
  // issue the active position after it joins it when both are extension rows that share no
  // column. Pairs are formed greedily along the active positions, because a group always
  // starts at the first position that the previous group left.
  always_comb begin
    logic [POS_W:0] next;
    logic [POS_W:0] next2;
    logic [MAX_ROWS-1:0] map;
    map = gen_in_pre_r ? gen_core_r : gen_act_r;
    next = next_position(map, gen_pos_r);
    look_pos_r = next[POS_W-1:0];
    look_none_r = next[POS_W];
    next2 = next_position(map, look_pos_r);
    look2_pos = next2[POS_W-1:0];
    look_row[0] = LAYER_ROW[gen_bg2_r][look_pos_r];
    look_row[1] = LAYER_ROW[gen_bg2_r][look2_pos];
    look_deg[0] = ROW_DEG[gen_bg2_r][look_row[0]];
    look_deg[1] = ROW_DEG[gen_bg2_r][look_row[1]];
    look_pair = DUAL_ISSUE && !next[POS_W] && !next2[POS_W] &&
                disjoint_map[gen_bg2_r][look_row[0]][look_row[1]];
    // Put the shorter row first when the pair would otherwise end both rows in one cycle
    look_swap = look_pair && (look_deg[0] == look_deg[1] + 1'b1);
  end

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
    gen_part[0].iter_last = look_none_r && !gen_pair_r;

    // The second slot trails the first by one cycle
    gen_part[1].act = DUAL_ISSUE && gen_pair_r && (gen_k_r != '0) && (gen_k_r <= gen_deg2_r);
    gen_part[1].row = gen_row2_r;
    gen_part[1].k = gen_part[1].act ? gen_k_r - 1'b1 : '0;
    gen_part[1].first = (gen_k_r == DEG_W'(1));
    gen_part[1].last = (gen_k_r == gen_deg2_r);
    gen_part[1].iter_last = look_none_r;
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
      // Stage 1: read the base-graph tables
      always_ff @(posedge i_clk) begin
        if (adv) begin
          rom_part_r[s] <= gen_part[s];
          rom_slot_r[s] <= READ_SLOT[gen_bg2_r][gen_part[s].row][gen_part[s].k];
          rom_col_r[s] <= read_col[gen_bg2_r][gen_part[s].row][gen_part[s].k];
          rom_value_r[s] <= read_value[gen_bg2_r][gen_ils_r][gen_part[s].row][gen_part[s].k];
          rom_kdeg_r[s] <= ROW_KERNEL_DEG[gen_bg2_r][gen_part[s].row];
          rom_sign_r[s] <= read_sign[gen_bg2_r][gen_part[s].row][gen_part[s].k];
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

  // Release the side two cycles after the block's last read
  always_ff @(posedge i_clk) begin
    if (rst) begin
      release_pipe_r <= '0;
    end else begin
      release_pipe_r <= {release_pipe_r[0], fire && iss_circ_r.blk_last};
    end
    release_side_r <= {release_side_r[0], side_r[iss_circ_r.tag]};
  end

  assign o_dec_release = release_pipe_r[1] && !rst;
  assign o_dec_release_side = release_side_r[1];

  assign o_busy = nxt_valid_r || gen_active_r || rom_valid_r || mod_valid_r || iss_valid_r;

`ifndef SYNTHESIS
  // Stable payload while the next block waits
  a_blk_stable: assert property (@(posedge i_clk) disable iff (rst)
    i_dec_blk_valid && !o_dec_blk_ready |=> i_dec_blk_valid);
  // A block never runs past its iteration limit
  a_iter_bound: assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r |-> (gen_iter_r >= ITER_CNT_W'(1)) && (gen_iter_r <= gen_limit_r));
  a_iss_iter_bound: assert property (@(posedge i_clk) disable iff (rst)
    fire |-> (o_iss_iter <= ITER_CNT_W'(ctx_r[o_iss_tag].max_iter) +
                            ITER_CNT_W'(ctx_r[o_iss_tag].pre_iter)));
  // Pre-iterations come first and issue only core rows
  a_pre_first: assert property (@(posedge i_clk) disable iff (rst)
    gen_active_r && gen_in_pre_r |-> (gen_iter_r <= ITER_CNT_W'(gen_pre_r)));
  a_pre_core: assert property (@(posedge i_clk) disable iff (rst)
    fire && iss_circ_r.pre |-> (o_iss_row < ROW_W'(CORE_ROWS)) && !o_iss_act[1]);
  // The issue register holds while stalled
  a_iss_hold: assert property (@(posedge i_clk) disable iff (rst)
    o_iss_valid && i_iss_stall |=> iss_valid_r && $stable(o_iss_col) && $stable(o_iss_shift));
  a_shift_range: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && iss_part_r[0].act |-> (iss_shift_r[0] < ctx_r[iss_circ_r.tag].zc));
  // A group issues at least one circulant, and the slots of a pair never start, end or read
  // an extension column in the same cycle
  a_group_act: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r |-> (|o_iss_act));
  a_pair_apart: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && (&o_iss_act) |-> !(o_iss_first && o_iss2_first) && !(o_iss_last && o_iss2_last) &&
                                    !(o_iss_ext && o_iss2_ext));
  a_pair_rows: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && o_iss_act[1] |-> (o_iss_row >= ROW_W'(CORE_ROWS)) &&
                                    (o_iss2_row >= ROW_W'(CORE_ROWS)) &&
                                    rows_disjoint(iss_circ_r.bg2, o_iss_row, o_iss2_row));
  a_shift_range2: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r && iss_part_r[1].act |-> (iss_shift_r[1] < ctx_r[iss_circ_r.tag].zc));
`endif

endmodule
