rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_host_wr_arb.sv
rtl/lib/ym_wr_run.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/out/ym_out_pack.sv
rtl/out/ym_crc_tb.sv
rtl/out/ym_out_sel.sv
rtl/out/ym_out.sv
dv/unit/common/ym_unit_axi_mem.sv
dv/unit/ym_out/ym_out_tb.sv
