// Empty cover points of the decoder cores

// The netlist test compiles this in place of the testbench's core cover points,
// which probe the ports of units that synthesis flattens away. The soft-reset
// trigger that waits for a kernel-only side is never met on the netlist.
module ym_tb_cover_cores #(
  parameter int unsigned DEC_CORES = 2
) (
  input logic i_clk,
  input logic i_rst_n
);

  bit kernel_only_held;

  assign kernel_only_held = 1'b0;

endmodule
