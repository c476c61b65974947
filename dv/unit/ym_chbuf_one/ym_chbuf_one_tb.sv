// Channel-buffer unit testbench, one-core build

module ym_chbuf_one_tb;

  ym_chbuf_tb #(
    .DEC_CORES(1),
    .NAME("ym_chbuf_one")
  ) u_tb ();

endmodule
