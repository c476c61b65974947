// Next-group lookahead of the scheduler

module ym_sched_look
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Generator state
  input  logic i_start,
  input  logic [MAX_ROWS-1:0] i_first_map,
  input  logic i_active,
  input  logic i_bg2,
  input  logic i_layer_end,
  input  logic i_blk_end,
  input  logic i_last,
  input  logic i_next_pre,
  input  logic [MAX_ROWS-1:0] i_core_map,
  input  logic [MAX_ROWS-1:0] i_act_map,

  // Next group
  output logic [ROW_W-1:0] o_row [2],
  output logic [DEG_W-1:0] o_deg [2],
  output logic o_pair,
  output logic [DEG_W-1:0] o_len,
  output logic o_ext,
  output logic o_last,
  output logic o_ready,
  output logic o_empty
);

  localparam int unsigned POS_W = ROW_W;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // Encode a one-hot position
  function automatic logic [POS_W-1:0] hot_index(input logic [MAX_ROWS-1:0] hot);
    logic [POS_W-1:0] index;
    index = '0;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      if (hot[p]) index = index | POS_W'(p);
    end
    return index;
  endfunction

  // Active positions after the current group
  logic [MAX_ROWS-1:0] rem_r;
  logic [POS_W-1:0] next_pos_r;
  logic [POS_W-1:0] next2_pos_r;
  logic next2_valid_r;
  logic next3_valid_r;
  logic [1:0] look_stage_r;
  logic [MAX_ROWS-1:0] look_rest_r;

  // Keep the active positions that the iteration has still to visit, among the core rows in a
  // pre-iteration
  always_ff @(posedge i_clk) begin
    if (rst) begin
      rem_r <= '0;
    end else if (i_start) begin
      rem_r <= i_first_map;
    end else if (i_layer_end && !i_blk_end) begin
      if (!i_last) begin
        rem_r <= look_rest_r;
      end else if (i_next_pre) begin
        rem_r <= i_core_map & ~MAX_ROWS'(1);
      end else begin
        rem_r <= i_act_map & ~MAX_ROWS'(1);
      end
    end
  end

  // The next group is worked out in two register stages while the current group issues. A
  // group issues at least MIN_GROUP_LEN circulants, so both stages are ready at its last one.
  always_ff @(posedge i_clk) begin
    if (rst || i_start || i_layer_end) begin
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

  // Read the rows of the next two positions and whether they share no column
  logic [ROW_W-1:0] look_first_row;
  logic [DEG_W-1:0] look_first_deg;
  logic [ROW_W-1:0] look_second_row;
  logic [DEG_W-1:0] look_second_deg;
  logic look_disjoint;

  ym_sched_layer_rom #(
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_layer_rom (
    .i_bg2(i_bg2),
    .i_first_pos(next_pos_r),
    .i_second_pos(next2_pos_r),
    .o_first_row(look_first_row),
    .o_first_deg(look_first_deg),
    .o_second_row(look_second_row),
    .o_second_deg(look_second_deg),
    .o_disjoint(look_disjoint)
  );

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
    row[0] = look_first_row;
    row[1] = look_second_row;
    deg[0] = look_first_deg;
    deg[1] = look_second_deg;
    pair = DUAL_ISSUE && next2_valid_r && look_disjoint;
    // Put the shorter row first when the pair would otherwise end both rows in one cycle
    swap = pair && (deg[0] == deg[1] + 1'b1);
    taken = (MAX_ROWS'(1) << next_pos_r) | (pair ? (MAX_ROWS'(1) << next2_pos_r) : '0);
    o_row[0] <= swap ? row[1] : row[0];
    o_deg[0] <= swap ? deg[1] : deg[0];
    o_row[1] <= swap ? row[0] : row[1];
    o_deg[1] <= swap ? deg[0] : deg[1];
    o_pair <= pair;
    if (!pair) o_len <= deg[0];
    else if (swap) o_len <= deg[0] + 1'b1;
    else if (deg[0] > deg[1]) o_len <= deg[0];
    else o_len <= deg[1] + 1'b1;
    o_ext <= (row[0] >= ROW_W'(CORE_ROWS));
    o_last <= pair ? !next3_valid_r : !next2_valid_r;
    look_rest_r <= rem_r & ~taken;
  end

  assign o_ready = look_stage_r[1];
  assign o_empty = (rem_r == '0);

`ifndef SYNTHESIS
  // Table indexes stay inside the tables
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (rst)
    i_active && look_stage_r[1] && !i_last |-> (next_pos_r < NUM_ROWS[i_bg2]) &&
                                   (!next2_valid_r || (next2_pos_r < NUM_ROWS[i_bg2])));
`endif

endmodule
