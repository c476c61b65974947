rtl/ym_pkg.sv
rtl/lib/ym_ram_1rw.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/front/ym_chbuf.sv
dv/unit/ym_chbuf/ym_chbuf_tb.sv
dv/unit/ym_chbuf_one/ym_chbuf_one_tb.sv
