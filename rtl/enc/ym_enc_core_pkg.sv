// Encoder core definitions

package ym_enc_core_pkg;

  import ym_pkg::*;
  import ym_bg_pkg::*;

  localparam int unsigned PARITY_COLS = 4;
  localparam int unsigned POS_W = NCB_W;
  localparam int unsigned PARITY_IDX_W = 2;

  // Circulant of the generator stream
  typedef struct packed {
    logic tag;
    logic [COL_W-1:0] column;
    logic parity;
    logic [PARITY_IDX_W-1:0] parity_idx;
    logic [ZC_W-1:0] shift;
    logic core;
    logic [1:0] row;
    logic first;
    logic last;
    logic core_last;
    logic block_last;
  } ym_enc_circulant_t;

  // Block figures derived after acceptance
  typedef struct packed {
    logic [POS_W-1:0] last_position;
    logic [POS_W-1:0] ext_start;
    logic no_ext;
    logic [ZC_W-1:0] p0_shift;
    logic [ZC_W-1:0] p0_up;
    logic [ZC_W-1:0] pair_shift;
    logic [ZC_W-1:0] pair_up;
    logic [1:0] odd_row;
    logic [CORE_ROWS-1:0] pair_rows;
  } ym_enc_setup_t;

  // Information columns of a graph
  function automatic int unsigned info_columns(input logic graph);
    return int'(NUM_KERNEL_COLS[graph]) - PARITY_COLS;
  endfunction

  // The table functions below copy a whole table row once, because the linter and the
  // simulator evaluate every indexed read of a package table slowly.
  /* verilator lint_off UNUSEDSIGNAL */  // They take wide indexes and run on constants

  // Information circulants of a core row, which lead the row's slots
  function automatic logic [DEG_W-1:0] info_degree(input logic graph, input int unsigned row);
    logic [COL_W-1:0] columns [MAX_DEG];
    int unsigned count;
    columns = ROW_COL[graph][row];
    count = 0;
    for (int unsigned k = 0; k < MAX_DEG; k++) begin
      if (k < ROW_KERNEL_DEG[graph][row] && columns[k] < COL_W'(info_columns(graph))) count++;
    end
    return DEG_W'(count);
  endfunction

  // Parity columns of each core row as a bit map, p0 at bit 0
  function automatic logic [CORE_ROWS-1:0][PARITY_COLS-1:0] parity_map(input logic graph);
    logic [CORE_ROWS-1:0][PARITY_COLS-1:0] map;
    map = '0;
    for (int unsigned row = 0; row < CORE_ROWS; row++) begin
      logic [COL_W-1:0] columns[MAX_DEG];
      columns = ROW_COL[graph][row];
      for (int unsigned k = 0; k < MAX_DEG; k++) begin
        if (k < ROW_DEG[graph][row] && columns[k] >= COL_W'(info_columns(graph))) begin
          map[row][PARITY_IDX_W'(columns[k]-COL_W'(info_columns(graph)))] = 1'b1;
        end
      end
    end
    return map;
  endfunction

  // Shift values of each core row's parity entries, zero where absent
  function automatic logic [CORE_ROWS-1:0][PARITY_COLS-1:0][ZC_W-1:0] parity_values(input logic graph,
                                                                                    input int unsigned set);
    logic [CORE_ROWS-1:0][PARITY_COLS-1:0][ZC_W-1:0] values;
    values = '0;
    for (int unsigned row = 0; row < CORE_ROWS; row++) begin
      logic [COL_W-1:0] columns [MAX_DEG];
      logic [ZC_W-1:0] shifts [MAX_DEG];
      columns = ROW_COL[graph][row];
      shifts = ROW_SHIFT[graph][set][row];
      for (int unsigned k = 0; k < MAX_DEG; k++) begin
        if (k < ROW_DEG[graph][row] && columns[k] >= COL_W'(info_columns(graph))) begin
          values[row][PARITY_IDX_W'(columns[k]-COL_W'(info_columns(graph)))] = shifts[k];
        end
      end
    end
    return values;
  endfunction

  // Core rows holding the first parity column
  function automatic logic [CORE_ROWS-1:0] p0_rows(input logic [CORE_ROWS-1:0][PARITY_COLS-1:0] map);
    logic [CORE_ROWS-1:0] rows;
    for (int unsigned row = 0; row < CORE_ROWS; row++) rows[row] = map[row][0];
    return rows;
  endfunction

  // Row of the first parity column whose shift the other two rows share
  function automatic logic [1:0] odd_row(input logic [CORE_ROWS-1:0][PARITY_COLS-1:0] map,
                                         input logic [CORE_ROWS-1:0][PARITY_COLS-1:0][ZC_W-1:0] values);
    logic [CORE_ROWS-1:0] rows;
    rows = p0_rows(map);
    for (int unsigned candidate = 0; candidate < CORE_ROWS; candidate++) begin
      int unsigned others;
      logic [ZC_W-1:0] value;
      bit equal;
      others = 0;
      value = '0;
      equal = 1'b1;
      if (rows[candidate]) begin
        for (int unsigned row = 0; row < CORE_ROWS; row++) begin
          if (rows[row] && row != candidate) begin
            if (others > 0 && values[row][0] != value) equal = 1'b0;
            value = values[row][0];
            others++;
          end
        end
        if (equal && others == 2) return 2'(candidate);
      end
    end
    return '0;
  endfunction

  // The solve takes the first parity column from three core rows, two of them with one shift,
  // and the other three parity columns as a chain of shift-0 entries: row i holds parity
  // columns i and i + 1 of 1..3 where they exist.
  function automatic bit core_structure_ok(input logic [CORE_ROWS-1:0][PARITY_COLS-1:0] map,
                                           input logic [CORE_ROWS-1:0][PARITY_COLS-1:0][ZC_W-1:0] values);
    logic [CORE_ROWS-1:0] rows;
    logic [1:0] odd;
    rows = p0_rows(map);
    odd = odd_row(map, values);
    if (!rows[odd] || $countones(rows) != 3) return 1'b0;
    for (int unsigned row = 0; row < CORE_ROWS; row++) begin
      for (int unsigned m = 1; m < PARITY_COLS; m++) begin
        if (map[row][m] != (row == m - 1 || row == m)) return 1'b0;
        if (values[row][m] != '0) return 1'b0;
      end
      for (int unsigned other = 0; other < CORE_ROWS; other++) begin
        if (rows[row] && rows[other] && row != int'(odd) && other != int'(odd) &&
            values[row][0] != values[other][0]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Every row lists its columns in ascending order, so information circulants lead, and an
  // extension row ends in its own column
  function automatic bit row_structure_ok(input logic graph);
    for (int unsigned row = 0; row < NUM_ROWS[graph]; row++) begin
      logic [COL_W-1:0] columns[MAX_DEG];
      columns = ROW_COL[graph][row];
      for (int unsigned k = 1; k < ROW_DEG[graph][row]; k++) begin
        if (columns[k] <= columns[k-1]) return 1'b0;
      end
      if (row < CORE_ROWS && ROW_KERNEL_DEG[graph][row] != ROW_DEG[graph][row]) return 1'b0;
      if (row >= CORE_ROWS) begin
        if (columns[ROW_DEG[graph][row]-1] != COL_W'(info_columns(graph) + row)) return 1'b0;
        if (ROW_KERNEL_DEG[graph][row] != ROW_DEG[graph][row] - 1'b1) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Shift value V mod Zc for Zc = base 2^exponent in two halves: (V >> exponent) reduced by
  // base 2^7 down to base 2^4, then by base 2^3 down to base, shifted back with the low bits
  function automatic logic [ZC_W-1:0] reduce_high(input logic [ZC_W-1:0] value, input logic [2:0] exponent,
                                                  input logic [3:0] base);
    logic [ZC_W-1:0] rest;
    rest = value >> exponent;
    for (int k = 7; k >= 4; k--) begin
      if ({2'b00, rest} >= (11'(base) << k)) rest = rest - ZC_W'(11'(base) << k);
    end
    return rest;
  endfunction

  function automatic logic [ZC_W-1:0] reduce_low(input logic [ZC_W-1:0] rest, input logic [ZC_W-1:0] value,
                                                 input logic [2:0] exponent, input logic [3:0] base);
    logic [ZC_W-1:0] low;
    low = rest;
    for (int k = 3; k >= 0; k--) begin
      if ({2'b00, low} >= (11'(base) << k)) low = low - ZC_W'(11'(base) << k);
    end
    return (low << exponent) | (value & ZC_W'((1 << exponent) - 1));
  endfunction

  // Exponent of Zc = base 2^exponent
  function automatic logic [2:0] zc_exponent(input logic [ZC_W-1:0] zc, input logic [ILS_W-1:0] ils);
    logic [2:0] exponent;
    exponent = '0;
    for (int j = 0; j < 8; j++) begin
      if ((set_base(ils) << j) == zc) exponent = 3'(j);
    end
    return exponent;
  endfunction

endpackage
