// Table stages of one issue slot of the scheduler

module ym_sched_slot
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned SIGN_DEPTH = 274
) (
  input  logic i_clk,
  input  logic i_adv,

  // Circulant from the generator
  input  logic i_bg2,
  input  logic [ILS_W-1:0] i_ils,
  input  logic [ROW_W-1:0] i_row,
  input  logic [DEG_W-1:0] i_k,

  // Zc = a 2^j of the circulants in the second and third stages
  input  logic i_rom_valid,
  input  logic [2:0] i_rom_exp,
  input  logic [3:0] i_rom_base,
  input  logic [2:0] i_mod_exp,
  input  logic [3:0] i_mod_base,

  // Issue register
  output logic [SLOT_W-1:0] o_slot,
  output logic [COL_W-1:0] o_col,
  output logic [ZC_W-1:0] o_shift,
  output logic [DEG_W-1:0] o_kdeg,
  output logic [$clog2(SIGN_DEPTH)-1:0] o_sign_addr
);

  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);

  logic [SLOT_W-1:0] tab_slot;
  logic [COL_W-1:0] tab_col;
  logic [ZC_W-1:0] tab_value;
  logic [DEG_W-1:0] tab_kdeg;
  logic [SIGN_AW-1:0] tab_sign;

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

  // Stage 1: read the base-graph tables
  ym_sched_rom #(
    .SIGN_DEPTH(SIGN_DEPTH)
  ) u_rom (
    .i_bg2(i_bg2),
    .i_ils(i_ils),
    .i_row(i_row),
    .i_k(i_k),
    .o_slot(tab_slot),
    .o_col(tab_col),
    .o_shift(tab_value),
    .o_kdeg(tab_kdeg),
    .o_sign_addr(tab_sign)
  );

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      rom_slot_r <= tab_slot;
      rom_col_r <= tab_col;
      rom_value_r <= tab_value;
      rom_kdeg_r <= tab_kdeg;
      rom_sign_r <= tab_sign;
    end
  end

  // Stage 2: upper half of the shift reduction, V >> j mod a
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      logic [ZC_W-1:0] rem;
      rem = rom_value_r >> i_rom_exp;
      for (int k = 7; k >= 4; k--) begin
        if ({2'b00, rem} >= (11'(i_rom_base) << k)) rem = rem - ZC_W'(11'(i_rom_base) << k);
      end
      mod_slot_r <= rom_slot_r;
      mod_col_r <= rom_col_r;
      mod_rem_r <= rem;
      mod_low_r <= rom_value_r & ZC_W'((1 << i_rom_exp) - 1);
      mod_kdeg_r <= rom_kdeg_r;
      mod_sign_r <= rom_sign_r;
    end
  end

  // Stage 3: lower half and recombination into the issue register
  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      logic [ZC_W-1:0] rem;
      rem = mod_rem_r;
      for (int k = 3; k >= 0; k--) begin
        if ({2'b00, rem} >= (11'(i_mod_base) << k)) rem = rem - ZC_W'(11'(i_mod_base) << k);
      end
      o_slot <= mod_slot_r;
      o_col <= mod_col_r;
      o_shift <= (rem << i_mod_exp) | mod_low_r;
      o_kdeg <= mod_kdeg_r;
      o_sign_addr <= mod_sign_r;
    end
  end

`ifndef SYNTHESIS
  // Table indexes stay inside the tables
  a_slot_range :
  assert property (@(posedge i_clk) i_rom_valid |-> (rom_slot_r < SLOT_W'(MAX_DEG)));
`endif

endmodule
