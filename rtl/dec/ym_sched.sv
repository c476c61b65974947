// Decoder layer scheduler

module ym_sched
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned SIGN_DEPTH = 274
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

  // Next block
  logic nxt_valid_r;
  ym_dec_blk_t nxt_r;
  logic [1:0] nxt_pre;

  // Generator state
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
  logic [DEG_W-1:0] gen_k_r;
  logic gen_iter_first_r;
  logic gen_blk_first_r;
  logic [1:0] flush_r;

  // Next layer lookahead
  logic [POS_W-1:0] look_pos_r;
  logic look_none_r;

  // Pipeline stages
  logic adv;
  logic rom_valid_r;
  logic mod_valid_r;
  logic iss_valid_r;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [DEG_W-1:0] k;
    logic bg2;
    logic [ILS_W-1:0] ils;
    logic [2:0] exp;
    logic [3:0] base;
    logic first;
    logic last;
    logic tag;
    logic blk_first;
    logic blk_last;
    logic iter_first;
    logic iter_last;
    logic [ITER_CNT_W-1:0] iter;
    logic iter_max;
    logic early_term;
    logic pre;
  } circ_t;

  circ_t gen_circ;
  circ_t rom_circ_r;
  circ_t mod_circ_r;
  /* verilator lint_off UNUSEDSIGNAL */  // The table fields of a circulant are used in the earlier stages
  circ_t iss_circ_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [SLOT_W-1:0] rom_slot_r;
  logic [COL_W-1:0] rom_col_r;
  logic [ZC_W-1:0] rom_value_r;
  logic [DEG_W-1:0] rom_kdeg_r;
  logic [SIGN_AW-1:0] rom_sign_r;

  logic [SLOT_W-1:0] mod_slot_r;
  logic [COL_W-1:0] mod_col_r;
  logic [ZC_W-1:0] mod_low_r;
  logic [ZC_W-1:0] mod_rem_r;
  logic [DEG_W-1:0] mod_kdeg_r;
  logic [SIGN_AW-1:0] mod_sign_r;

  logic [SLOT_W-1:0] iss_slot_r;
  logic [COL_W-1:0] iss_col_r;
  logic [ZC_W-1:0] iss_shift_r;
  logic [DEG_W-1:0] iss_kdeg_r;
  logic [SIGN_AW-1:0] iss_sign_r;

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
  assign gen_layer_end = gen_active_r && adv && (gen_k_r == gen_deg_r - 1'b1);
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
        gen_iter_first_r <= 1'b1;
      end else begin
        gen_pos_r <= look_pos_r;
        gen_row_r <= LAYER_ROW[gen_bg2_r][look_pos_r];
        gen_deg_r <= ROW_DEG[gen_bg2_r][LAYER_ROW[gen_bg2_r][look_pos_r]];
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

  // Find the next active layer position, among the core rows in a pre-iteration
  always_comb begin
    logic [POS_W:0] next;
    next = next_position(gen_in_pre_r ? gen_core_r : gen_act_r, gen_pos_r);
    look_pos_r = next[POS_W-1:0];
    look_none_r = next[POS_W];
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
    gen_circ.row = gen_row_r;
    gen_circ.k = gen_k_r;
    gen_circ.bg2 = gen_bg2_r;
    gen_circ.ils = gen_ils_r;
    gen_circ.exp = gen_exp_r;
    gen_circ.base = gen_base_r;
    gen_circ.first = (gen_k_r == '0);
    gen_circ.last = (gen_k_r == gen_deg_r - 1'b1);
    gen_circ.tag = gen_tag_r;
    gen_circ.blk_first = gen_blk_first_r;
    gen_circ.blk_last = gen_blk_end;
    gen_circ.iter_first = gen_iter_first_r;
    gen_circ.iter_last = look_none_r;
    gen_circ.iter = gen_iter_r;
    gen_circ.iter_max = (gen_iter_r == gen_limit_r);
    gen_circ.early_term = gen_et_r;
    gen_circ.pre = gen_in_pre_r;
  end

  // Stage 1: read the base-graph tables
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rom_valid_r <= 1'b0;
    end else if (adv) begin
      rom_valid_r <= gen_emit;
    end
    if (adv) begin
      rom_circ_r <= gen_circ;
      rom_slot_r <= READ_SLOT[gen_bg2_r][gen_row_r][gen_k_r];
      rom_col_r <= read_col[gen_bg2_r][gen_row_r][gen_k_r];
      rom_value_r <= read_value[gen_bg2_r][gen_ils_r][gen_row_r][gen_k_r];
      rom_kdeg_r <= ROW_KERNEL_DEG[gen_bg2_r][gen_row_r];
      rom_sign_r <= read_sign[gen_bg2_r][gen_row_r][gen_k_r];
    end
  end

  // Stage 2: upper half of the shift reduction, V >> j mod a
  always_ff @(posedge i_clk) begin
    if (rst) begin
      mod_valid_r <= 1'b0;
    end else if (adv) begin
      mod_valid_r <= rom_valid_r;
    end
    if (adv) begin
      logic [ZC_W-1:0] rem;
      rem = rom_value_r >> rom_circ_r.exp;
      for (int k = 7; k >= 4; k--) begin
        if ({2'b00, rem} >= (11'(rom_circ_r.base) << k)) rem = rem - ZC_W'(11'(rom_circ_r.base) << k);
      end
      mod_circ_r <= rom_circ_r;
      mod_slot_r <= rom_slot_r;
      mod_col_r <= rom_col_r;
      mod_rem_r <= rem;
      mod_low_r <= rom_value_r & ZC_W'((1 << rom_circ_r.exp) - 1);
      mod_kdeg_r <= rom_kdeg_r;
      mod_sign_r <= rom_sign_r;
    end
  end

  // Stage 3: lower half and recombination into the issue register
  always_ff @(posedge i_clk) begin
    if (rst) begin
      iss_valid_r <= 1'b0;
    end else if (adv) begin
      iss_valid_r <= mod_valid_r;
    end
    if (adv) begin
      logic [ZC_W-1:0] rem;
      rem = mod_rem_r;
      for (int k = 3; k >= 0; k--) begin
        if ({2'b00, rem} >= (11'(mod_circ_r.base) << k)) rem = rem - ZC_W'(11'(mod_circ_r.base) << k);
      end
      iss_circ_r <= mod_circ_r;
      iss_slot_r <= mod_slot_r;
      iss_col_r <= mod_col_r;
      iss_shift_r <= (rem << mod_circ_r.exp) | mod_low_r;
      iss_kdeg_r <= mod_kdeg_r;
      iss_sign_r <= mod_sign_r;
    end
  end

  // Hold the first iteration's last layer until the previous result is handed off
  assign guard = iss_circ_r.first && iss_circ_r.iter_last && (iss_circ_r.iter == ITER_CNT_W'(1)) &&
                 !i_handed_off[!iss_circ_r.tag];

  assign o_iss_valid = iss_valid_r && !guard;
  assign fire = o_iss_valid && !i_iss_stall;
  assign adv = !iss_valid_r || fire;

  assign o_iss_fire = fire;
  assign o_iss_col = iss_col_r;
  assign o_iss_ext = (iss_col_r >= NUM_KERNEL_COLS[iss_circ_r.bg2]);
  assign o_iss_shift = iss_shift_r;
  assign o_iss_slot = iss_slot_r;
  assign o_iss_row = iss_circ_r.row;
  assign o_iss_kdeg = iss_kdeg_r;
  assign o_iss_sign_addr = iss_sign_r;
  assign o_iss_first = iss_circ_r.first;
  assign o_iss_last = iss_circ_r.last;
  assign o_iss_tag = iss_circ_r.tag;
  assign o_iss_blk_first = iss_circ_r.blk_first;
  assign o_iss_iter_first = iss_circ_r.iter_first;
  assign o_iss_iter_last = iss_circ_r.iter_last;
  assign o_iss_iter = iss_circ_r.iter;
  assign o_iss_iter_max = iss_circ_r.iter_max;
  assign o_iss_early_term = iss_circ_r.early_term;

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
    fire && iss_circ_r.pre |-> (o_iss_row < ROW_W'(CORE_ROWS)));
  // The issue register holds while stalled
  a_iss_hold: assert property (@(posedge i_clk) disable iff (rst)
    o_iss_valid && i_iss_stall |=> iss_valid_r && $stable(iss_col_r) && $stable(iss_shift_r));
  a_shift_range: assert property (@(posedge i_clk) disable iff (rst)
    iss_valid_r |-> (iss_shift_r < ctx_r[iss_circ_r.tag].zc));
`endif

endmodule
