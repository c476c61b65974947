// Layer order and pair table of the scheduler

module ym_sched_layer_rom
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_bg2,
  input  logic [ROW_W-1:0] i_first_pos,
  input  logic [ROW_W-1:0] i_second_pos,

  output logic [ROW_W-1:0] o_first_row,
  output logic [DEG_W-1:0] o_first_deg,
  output logic [ROW_W-1:0] o_second_row,
  output logic [DEG_W-1:0] o_second_deg,
  output logic o_disjoint
);

  localparam int unsigned POS_W = ROW_W;
  localparam int unsigned POS_SPAN = 1 << POS_W;
  localparam int unsigned COLS = BG1_COLS;

  // Row and degree at each layer position. The tables span every value of a position index,
  // and the unused positions read as zero.
  logic [ROW_W-1:0] pos_row [NUM_GRAPHS][POS_SPAN];
  logic [DEG_W-1:0] pos_deg [NUM_GRAPHS][POS_SPAN];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_pos_graph
    for (genvar p = 0; p < int'(POS_SPAN); p++) begin : g_pos
      if (p < int'(NUM_ROWS[g])) begin : g_used
        assign pos_row[g][p] = LAYER_ROW[g][p];
        assign pos_deg[g][p] = ROW_DEG[g][LAYER_ROW[g][p]];
      end else begin : g_unused
        assign pos_row[g][p] = '0;
        assign pos_deg[g][p] = '0;
      end
    end
  end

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

  // Read both positions
  assign o_first_row = pos_row[i_bg2][i_first_pos];
  assign o_first_deg = pos_deg[i_bg2][i_first_pos];
  assign o_second_row = pos_row[i_bg2][i_second_pos];
  assign o_second_deg = pos_deg[i_bg2][i_second_pos];
  assign o_disjoint = pos_disjoint[i_bg2][i_first_pos][i_second_pos];

endmodule
