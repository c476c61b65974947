// HARQ stored-word unpacking

module ym_harq_unpack
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Column in progress at the combine
  input  logic i_compand,
  input  logic [2:0] i_col_beats,
  input  logic i_active,
  input  logic i_take,
  input  logic i_take_last,

  // Stored beats from the read data buffer
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat,

  // Stored word of 64 positions, 8 bits each
  output logic o_word_valid,
  output logic [WORD_W-1:0] o_word
);

  localparam int unsigned UNIT = 64;
  localparam int unsigned ACC_UNITS = 13;
  localparam int unsigned ACC_W = ACC_UNITS * UNIT;
  localparam int unsigned CODE_W = WORD_POS * CMP_W;
  localparam int unsigned CODE_UNITS = CODE_W / UNIT;
  localparam int unsigned BEAT_UNITS = AXI_DATA_W / UNIT;

  logic [ACC_W-1:0] acc_r;
  logic [3:0] fill_r;
  logic [2:0] used_r;

  logic cmp_word_valid;
  logic [WORD_W-1:0] cmp_word;
  logic [ACC_W-1:0] acc_taken;
  logic [3:0] fill_taken;
  logic load;

  // Expand 64 codes to 8-bit values
  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      cmp_word[l*LLR_W+:LLR_W] = cmp_decode(acc_r[l*CMP_W+:CMP_W]);
    end
  end

  // A word is ready once 320 bits are in, or the column's beats are used up
  assign cmp_word_valid = (fill_r >= 4'(CODE_UNITS)) || (used_r == i_col_beats);

  assign o_word_valid = i_compand ? cmp_word_valid : i_beat_valid;
  assign o_word = i_compand ? cmp_word : i_beat;

  // Drop the taken word, then load the next beat of the column behind it
  always_comb begin
    acc_taken = acc_r;
    fill_taken = fill_r;
    if (i_take) begin
      acc_taken = acc_r >> CODE_W;
      fill_taken = (fill_r >= 4'(CODE_UNITS)) ? fill_r - 4'(CODE_UNITS) : '0;
    end
  end

  assign load = i_compand && i_active && i_beat_valid && (used_r != i_col_beats)
                && (fill_taken <= 4'(ACC_UNITS - BEAT_UNITS))
                && !(i_take && i_take_last);

  assign o_beat_ready = i_compand ? load : i_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      acc_r <= '0;
      fill_r <= '0;
      used_r <= '0;
    end else if (i_compand && i_take && i_take_last) begin
      acc_r <= '0;
      fill_r <= '0;
      used_r <= '0;
    end else if (i_compand) begin
      acc_r <= load ? (acc_taken | (ACC_W'(i_beat) << (UNIT * fill_taken))) : acc_taken;
      fill_r <= fill_taken + (load ? 4'(BEAT_UNITS) : '0);
      used_r <= used_r + 3'(load);
    end
  end

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_take && !i_clr |-> o_word_valid);
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) !i_clr |-> fill_r <= 4'(ACC_UNITS));
`endif

endmodule
