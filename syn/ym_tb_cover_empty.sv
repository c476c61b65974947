// Empty top-level cover points

// The netlist test compiles this in place of the testbench's cover points,
// because those probe signals inside the units that synthesis flattens away.
module ym_tb_cover #(
  parameter int unsigned DEC_CORES = 2
);
endmodule
