// Iteration-budget unit testbench, one-core build

module ym_budget_one_tb;

  ym_budget_tb #(
    .DEC_CORES(1),
    .NAME("ym_budget_one")
  ) u_tb ();

endmodule
