// Decoder core unit testbench, dual-issue build

module ym_dec_dual_tb;

  ym_dec_tb #(
    .DUAL_ISSUE(1'b1),
    .NAME("ym_dec_dual")
  ) u_tb ();

endmodule
