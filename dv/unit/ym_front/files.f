rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ring_wr.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/front/ym_divider.sv
rtl/front/ym_derive.sv
rtl/front/ym_part.sv
rtl/front/ym_desc_fetch.sv
rtl/front/ym_cb_gen.sv
rtl/front/ym_cmpl.sv
rtl/front/ym_srst.sv
rtl/front/ym_regs.sv
rtl/front/ym_front.sv
dv/unit/ym_front/ym_front_tb.sv
