// Circulant table netlist against its RTL at every address

module ym_sched_rom_tb
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned SIGN_DEPTH = 274,
  parameter bit READ_ORDER = 1'b1,
  parameter bit CHECK_SLOT_SIGN = 1'b1
);

  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned ADDR_W = 1 + ILS_W + ROW_W + DEG_W;

  logic bg2;
  logic [ILS_W-1:0] ils;
  logic [ROW_W-1:0] row;
  logic [DEG_W-1:0] k;

  logic [SLOT_W-1:0] rtl_slot;
  logic [COL_W-1:0] rtl_col;
  logic [ZC_W-1:0] rtl_shift;
  logic [DEG_W-1:0] rtl_kdeg;
  logic [SIGN_AW-1:0] rtl_sign_addr;

  logic [SLOT_W-1:0] net_slot;
  logic [COL_W-1:0] net_col;
  logic [ZC_W-1:0] net_shift;
  logic [DEG_W-1:0] net_kdeg;
  logic [SIGN_AW-1:0] net_sign_addr;

  ym_sched_rom #(
    .SIGN_DEPTH(SIGN_DEPTH),
    .READ_ORDER(READ_ORDER)
  ) u_rtl (
    .i_bg2(bg2),
    .i_ils(ils),
    .i_row(row),
    .i_k(k),
    .o_slot(rtl_slot),
    .o_col(rtl_col),
    .o_shift(rtl_shift),
    .o_kdeg(rtl_kdeg),
    .o_sign_addr(rtl_sign_addr)
  );

  ym_sched_rom_gates u_net (
    .i_bg2(bg2),
    .i_ils(ils),
    .i_row(row),
    .i_k(k),
    .o_slot(net_slot),
    .o_col(net_col),
    .o_shift(net_shift),
    .o_kdeg(net_kdeg),
    .o_sign_addr(net_sign_addr)
  );

  // Every output of each side in one word
  localparam int unsigned TABLE_OUT_W = SLOT_W + COL_W + ZC_W + DEG_W + SIGN_AW;

  logic [TABLE_OUT_W-1:0] rtl_word;
  logic [TABLE_OUT_W-1:0] net_word;

  // Leave out the slot and sign address where the block leaves them unconnected, because
  // layout then removes the logic behind them
  localparam logic [TABLE_OUT_W-1:0] CHECKED = CHECK_SLOT_SIGN ? '1 :
      {{SLOT_W{1'b0}}, {(COL_W + ZC_W + DEG_W) {1'b1}}, {SIGN_AW{1'b0}}};

  assign rtl_word = {rtl_slot, rtl_col, rtl_shift, rtl_kdeg, rtl_sign_addr} & CHECKED;
  assign net_word = {net_slot, net_col, net_shift, net_kdeg, net_sign_addr} & CHECKED;

  initial begin
    int unsigned checked;
    int unsigned mismatches;
    checked = 0;
    mismatches = 0;

    // Walk the whole address space; an unknown bit on either side fails
    for (int unsigned address = 0; address < (1 << ADDR_W); address++) begin
      {bg2, ils, row, k} = ADDR_W'(address);
      #1;
      if ($isunknown(rtl_word) || $isunknown(net_word) || (rtl_word !== net_word)) begin
        mismatches++;
        if (mismatches <= 10) begin
          $error("bg2 %0d ils %0d row %0d k %0d: RTL %h, netlist %h (slot, col, shift, kdeg, sign)", bg2,
                 ils, row, k, rtl_word, net_word);
        end
      end
      checked++;
      if (checked % 8192 == 0) $display("ym_sched_rom: %0d of %0d addresses", checked, 1 << ADDR_W);
    end

    // Report the sweep
    if (mismatches != 0 || checked != (1 << ADDR_W)) begin
      $error("FAIL ym_sched_rom: %0d of %0d addresses differ", mismatches, checked);
    end else begin
      $display("PASS ym_sched_rom: %0d addresses, every output equal and known", checked);
    end
    $finish;
  end

endmodule
