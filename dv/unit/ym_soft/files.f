rtl/ym_pkg.sv
rtl/lib/ym_rm_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ram_1rw.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/front/ym_divider.sv
rtl/lib/ym_rm_geom.sv
rtl/lib/ym_rm_walk.sv
rtl/lib/ym_rm_select.sv
rtl/lib/ym_rm_ilv.sv
rtl/soft/ym_soft_order.sv
rtl/soft/ym_soft_pack.sv
rtl/soft/ym_soft_match.sv
rtl/lib/ym_wr_run.sv
rtl/soft/ym_soft_wr.sv
rtl/soft/ym_soft.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/common/ym_unit_mem_pkg.sv
dv/unit/ym_soft/ym_soft_tb.sv
