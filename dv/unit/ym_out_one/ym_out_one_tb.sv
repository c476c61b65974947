// Output unit testbench of the one-core build

module ym_out_one_tb;

  ym_out_tb #(
    .DEC_CORES(1),
    .NAME("ym_out_one")
  ) u_one ();

endmodule
