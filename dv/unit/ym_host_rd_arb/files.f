rtl/ym_pkg.sv
rtl/lib/ym_host_rd_arb.sv
dv/unit/ym_host_rd_arb/ym_host_rd_arb_tb_env.sv
dv/unit/ym_host_rd_arb/ym_host_rd_arb_tb.sv
