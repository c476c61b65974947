// Layer table netlist against its RTL at every address

module ym_sched_layer_rom_tb
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter bit DUAL_ISSUE = 1'b0
);

  localparam int unsigned ADDR_W = 1 + 2 * ROW_W;
  localparam int unsigned TABLE_OUT_W = 2 * (ROW_W + DEG_W) + 1;

  logic bg2;
  logic [ROW_W-1:0] first_pos;
  logic [ROW_W-1:0] second_pos;

  logic [ROW_W-1:0] rtl_first_row;
  logic [DEG_W-1:0] rtl_first_deg;
  logic [ROW_W-1:0] rtl_second_row;
  logic [DEG_W-1:0] rtl_second_deg;
  logic rtl_disjoint;

  logic [ROW_W-1:0] net_first_row;
  logic [DEG_W-1:0] net_first_deg;
  logic [ROW_W-1:0] net_second_row;
  logic [DEG_W-1:0] net_second_deg;
  logic net_disjoint;

  ym_sched_layer_rom #(
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_rtl (
    .i_bg2(bg2),
    .i_first_pos(first_pos),
    .i_second_pos(second_pos),
    .o_first_row(rtl_first_row),
    .o_first_deg(rtl_first_deg),
    .o_second_row(rtl_second_row),
    .o_second_deg(rtl_second_deg),
    .o_disjoint(rtl_disjoint)
  );

  ym_sched_layer_rom_gates u_net (
    .i_bg2(bg2),
    .i_first_pos(first_pos),
    .i_second_pos(second_pos),
    .o_first_row(net_first_row),
    .o_first_deg(net_first_deg),
    .o_second_row(net_second_row),
    .o_second_deg(net_second_deg),
    .o_disjoint(net_disjoint)
  );

  // Every output of each side in one word
  logic [TABLE_OUT_W-1:0] rtl_word;
  logic [TABLE_OUT_W-1:0] net_word;

  assign rtl_word = {rtl_first_row, rtl_first_deg, rtl_second_row, rtl_second_deg, rtl_disjoint};
  assign net_word = {net_first_row, net_first_deg, net_second_row, net_second_deg, net_disjoint};

  initial begin
    int unsigned checked;
    int unsigned mismatches;
    int unsigned pairs;
    checked = 0;
    mismatches = 0;
    pairs = 0;

    // Walk the whole address space; an unknown bit on either side fails
    for (int unsigned address = 0; address < (1 << ADDR_W); address++) begin
      {bg2, first_pos, second_pos} = ADDR_W'(address);
      #1;
      if ($isunknown(rtl_word) || $isunknown(net_word) || (rtl_word !== net_word)) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("bg2 %0d positions %0d %0d: RTL %h, netlist %h (rows, degrees, disjoint)", bg2, first_pos,
                 second_pos, rtl_word, net_word);
        end
      end
      if (rtl_disjoint === 1'b1) pairs++;
      checked++;
      if (checked % 2048 == 0) $display("ym_sched_layer_rom: %0d of %0d addresses", checked, 1 << ADDR_W);
    end

    // Report the sweep
    if (mismatches != 0 || checked != (1 << ADDR_W)) begin
      $error("FAIL ym_sched_layer_rom: %0d of %0d addresses differ", mismatches, checked);
    end else begin
      $display("PASS ym_sched_layer_rom: %0d addresses, %0d disjoint pairs, every output equal and known",
               checked, pairs);
    end
    $finish;
  end

endmodule
