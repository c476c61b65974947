rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1rw.sv
rtl/lib/ym_host_wr_arb.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/out/ym_out_pack.sv
rtl/out/ym_crc_tb.sv
rtl/out/ym_out_wr.sv
rtl/out/ym_out_sel.sv
rtl/out/ym_out.sv
dv/unit/ym_out/ym_out_tb_mem.sv
dv/unit/ym_out/ym_out_tb.sv
