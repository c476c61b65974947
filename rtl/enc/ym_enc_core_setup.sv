// Encoder core block setup

module ym_enc_core_setup
  import ym_pkg::*;
  import ym_bg_pkg::*;
  import ym_enc_core_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block accepted into a side; its record is held from the next cycle to its handover
  input  logic i_start,
  input  logic i_start_tag,
  input  ym_enc_cb_t i_block [2],
  input  logic [2:0] i_exponent [2],
  input  logic [3:0] i_base [2],

  output logic o_done,
  output logic o_done_tag,
  output ym_enc_setup_t o_setup [2]
);

  localparam int unsigned INFO_BG1 = info_columns(1'b0);
  localparam int unsigned INFO_BG2 = info_columns(1'b1);
  localparam int unsigned SUM_W = E_W + 1;
  localparam int unsigned STAGES = 8;

  logic rst;

  assign rst = !i_rst_n || i_clr;

  // Solve shifts and rows of every graph and set, from the base-graph tables
  logic [ZC_W-1:0] odd_value[NUM_GRAPHS][NUM_SETS];
  logic [ZC_W-1:0] pair_value[NUM_GRAPHS][NUM_SETS];
  logic [1:0] odd_index[NUM_GRAPHS][NUM_SETS];
  logic [CORE_ROWS-1:0] pair_mask[NUM_GRAPHS][NUM_SETS];
  logic [NUM_GRAPHS*NUM_SETS-1:0] structure_good;

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
    localparam logic [CORE_ROWS-1:0][PARITY_COLS-1:0] MAP = parity_map(1'(g));
    localparam bit ROWS_GOOD = row_structure_ok(1'(g));
    for (genvar s = 0; s < int'(NUM_SETS); s++) begin : g_set
      localparam logic [CORE_ROWS-1:0][PARITY_COLS-1:0][ZC_W-1:0] VALUES = parity_values(1'(g), s);
      localparam logic [1:0] ODD = odd_row(MAP, VALUES);
      localparam logic [CORE_ROWS-1:0] PAIRS = p0_rows(MAP) & ~(CORE_ROWS'(1) << ODD);
      localparam int unsigned PAIR_ROW = PAIRS[0] ? 0 : (PAIRS[1] ? 1 : (PAIRS[2] ? 2 : 3));
      assign odd_value[g][s] = VALUES[ODD][0];
      assign pair_value[g][s] = VALUES[PAIR_ROW][0];
      assign odd_index[g][s] = ODD;
      assign pair_mask[g][s] = PAIRS;
      assign structure_good[g*NUM_SETS+s] = ROWS_GOOD && core_structure_ok(MAP, VALUES);
    end
  end

  // Stage valid bits and side tags. A result that is needed past the next stage is kept per
  // side, which holds one block from its acceptance to its handover.
  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_start};
    end
    tag_r <= {tag_r[STAGES-2:0], i_start_tag};
  end

  // Block record of each stage
  ym_enc_cb_t block [STAGES];
  logic bg2 [STAGES];
  logic [ZC_W-1:0] zc [STAGES];
  logic [2:0] exponent;
  logic [3:0] base;

  assign exponent = i_exponent[tag_r[0]];
  assign base = i_base[tag_r[0]];

  for (genvar n = 0; n < int'(STAGES); n++) begin : g_stage
    assign block[n] = i_block[tag_r[n]];
    assign bg2[n] = block[n].bg2;
    assign zc[n] = block[n].zc;
  end

  // Stage 1: raw filler bounds, first extension column, upper halves of the solve shifts
  logic [POS_W:0] filler_start_raw_r;
  logic [POS_W:0] filler_end_raw_r;
  logic [POS_W-1:0] ext_start_r [2];
  logic [ZC_W-1:0] odd_raw_r;
  logic [ZC_W-1:0] pair_raw_r;
  logic [ZC_W-1:0] odd_high_r;
  logic [ZC_W-1:0] pair_high_r;
  logic [1:0] odd_index_r [2];
  logic [CORE_ROWS-1:0] pair_rows_r [2];
  logic [2:0] reduce_exponent_r;
  logic [3:0] reduce_base_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      logic [ZC_W-1:0] odd_raw;
      logic [ZC_W-1:0] pair_raw;
      odd_raw = odd_value[bg2[0]][block[0].ils];
      pair_raw = pair_value[bg2[0]][block[0].ils];
      filler_start_raw_r <= (POS_W + 1)'(block[0].kprime) - (POS_W + 1)'({zc[0], 1'b0});
      filler_end_raw_r <= bg2[0] ? (POS_W + 1)'(zc[0]) * (POS_W + 1)'(INFO_BG2 - 2) :
          (POS_W + 1)'(zc[0]) * (POS_W + 1)'(INFO_BG1 - 2);
      ext_start_r[tag_r[0]] <= bg2[0] ? POS_W'(zc[0]) * POS_W'(INFO_BG2 + 2) :
          POS_W'(zc[0]) * POS_W'(INFO_BG1 + 2);
      odd_raw_r <= odd_raw;
      pair_raw_r <= pair_raw;
      odd_high_r <= reduce_high(odd_raw, exponent, base);
      pair_high_r <= reduce_high(pair_raw, exponent, base);
      odd_index_r[tag_r[0]] <= odd_index[bg2[0]][block[0].ils];
      pair_rows_r[tag_r[0]] <= pair_mask[bg2[0]][block[0].ils];
    end
    reduce_exponent_r <= exponent;
    reduce_base_r <= base;
  end

  // Stage 2: filler range cut at Ncb, solve shifts modulo Zc
  logic [POS_W-1:0] filler_start_r [2];
  logic [POS_W-1:0] filler_end_r [2];
  logic [ZC_W-1:0] odd_shift_r;
  logic [ZC_W-1:0] pair_raw_shift_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      logic tag;
      logic [POS_W:0] ncb;
      tag = tag_r[1];
      ncb = (POS_W + 1)'(block[1].ncb);
      filler_start_r[tag] <= (filler_start_raw_r < ncb) ? POS_W'(filler_start_raw_r) : block[1].ncb;
      filler_end_r[tag] <= (filler_end_raw_r < ncb) ? POS_W'(filler_end_raw_r) : block[1].ncb;
      odd_shift_r <= reduce_low(odd_high_r, odd_raw_r, reduce_exponent_r, reduce_base_r);
      pair_raw_shift_r <= reduce_low(pair_high_r, pair_raw_r, reduce_exponent_r, reduce_base_r);
    end
  end

  // Stage 3: filler count, non-filler length, rotations of the solve
  logic [POS_W-1:0] fillers_r [2];
  logic [POS_W-1:0] length_r [2];
  logic [ZC_W-1:0] p0_shift_r [2];
  logic [ZC_W-1:0] pair_shift_r [2];

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      logic tag;
      logic [POS_W-1:0] fillers;
      tag = tag_r[2];
      fillers = filler_end_r[tag] - filler_start_r[tag];
      fillers_r[tag] <= fillers;
      length_r[tag] <= block[2].ncb - fillers;
      p0_shift_r[tag] <= (odd_shift_r == '0) ? '0 : zc[2] - odd_shift_r;
      pair_shift_r[tag] <= (pair_raw_shift_r >= odd_shift_r) ? pair_raw_shift_r - odd_shift_r :
          pair_raw_shift_r + zc[2] - odd_shift_r;
    end
  end

  // Stage 4: non-filler index of k0
  logic [POS_W-1:0] start_index_r [2];
  logic [ZC_W-1:0] p0_up_r [2];
  logic [ZC_W-1:0] pair_up_r [2];

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      logic tag;
      logic [POS_W-1:0] k0;
      logic [POS_W-1:0] index;
      tag = tag_r[3];
      k0 = block[3].k0;
      if (k0 < filler_start_r[tag]) index = k0;
      else if (k0 < filler_end_r[tag]) index = filler_start_r[tag];
      else index = k0 - fillers_r[tag];
      start_index_r[tag] <= index;
      p0_up_r[tag] <= zc[3] - p0_shift_r[tag];
      pair_up_r[tag] <= zc[3] - pair_shift_r[tag];
    end
  end

  // Stage 5: end of the selection in non-filler positions
  logic [SUM_W-1:0] end_index_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) end_index_r <= SUM_W'(start_index_r[tag_r[4]]) + SUM_W'(block[4].e);
  end

  // Stage 6: wrap at Ncb and the last non-filler index read
  logic wrap_r;
  logic [POS_W-1:0] last_index_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      wrap_r <= end_index_r > SUM_W'(length_r[tag_r[5]]);
      last_index_r <= POS_W'(end_index_r - 1'b1);
    end
  end

  // Stage 7: highest position read
  logic [POS_W-1:0] last_position_r[2];

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      logic tag;
      tag = tag_r[6];
      if (wrap_r) last_position_r[tag] <= block[6].ncb - 1'b1;
      else if (last_index_r < filler_start_r[tag]) last_position_r[tag] <= last_index_r;
      else last_position_r[tag] <= last_index_r + fillers_r[tag];
    end
  end

  // Result of each side
  for (genvar side = 0; side < 2; side++) begin : g_result
    assign o_setup[side].last_position = last_position_r[side];
    assign o_setup[side].ext_start = ext_start_r[side];
    assign o_setup[side].no_ext = ext_start_r[side] > last_position_r[side];
    assign o_setup[side].p0_shift = p0_shift_r[side];
    assign o_setup[side].p0_up = p0_up_r[side];
    assign o_setup[side].pair_shift = pair_shift_r[side];
    assign o_setup[side].pair_up = pair_up_r[side];
    assign o_setup[side].odd_row = odd_index_r[side];
    assign o_setup[side].pair_rows = pair_rows_r[side];
  end

  assign o_done = valid_r[STAGES-1];
  assign o_done_tag = tag_r[STAGES-1];

`ifndef SYNTHESIS
  // The core parity block of every graph and set has the structure that the solve takes
  a_structure :
  assert property (@(posedge i_clk) disable iff (rst) valid_r[0] |-> (&structure_good));

`endif

endmodule
