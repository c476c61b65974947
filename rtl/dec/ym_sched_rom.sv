// Base-graph circulant table of the scheduler

module ym_sched_rom
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned SIGN_DEPTH = 274,
  parameter bit READ_ORDER = 1'b1
) (
  input  logic i_bg2,
  input  logic [ILS_W-1:0] i_ils,
  input  logic [ROW_W-1:0] i_row,
  input  logic [DEG_W-1:0] i_k,

  output logic [SLOT_W-1:0] o_slot,
  output logic [COL_W-1:0] o_col,
  output logic [ZC_W-1:0] o_shift,
  output logic [DEG_W-1:0] o_kdeg,
  output logic [$clog2(SIGN_DEPTH)-1:0] o_sign_addr
);

  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);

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

  // Read the tables through the read order, or in slot order without it, zero past their ends.
  // Column and shift come from tables in read order of their own, because a second lookup
  // behind the slot was the longest path of the scheduler.
  always_comb begin
    o_slot = '0;
    o_col = '0;
    o_shift = '0;
    o_kdeg = '0;
    o_sign_addr = '0;
    if (i_row < ROW_W'(MAX_ROWS)) begin
      o_kdeg = ROW_KERNEL_DEG[i_bg2][i_row];
      if (i_k < DEG_W'(MAX_DEG)) begin
        o_slot = READ_ORDER ? READ_SLOT[i_bg2][i_row][i_k] : SLOT_W'(i_k);
        o_sign_addr = row_base[i_bg2][i_row] + SIGN_AW'(o_slot);
        o_col = READ_ORDER ? READ_COL[i_bg2][i_row][i_k] : ROW_COL[i_bg2][i_row][i_k];
        o_shift = READ_ORDER ? READ_SHIFT[i_bg2][i_ils][i_row][i_k] : ROW_SHIFT[i_bg2][i_ils][i_row][i_k];
      end
    end
  end

endmodule
