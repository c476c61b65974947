rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_ram_1rw.sv
rtl/lib/ym_host_wr_arb.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_256x256.sv
dv/unit/ym_lib/ym_lib_tb.sv
