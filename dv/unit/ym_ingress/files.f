rtl/ym_pkg.sv
rtl/lib/ym_rm_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/front/ym_ingress_align.sv
rtl/front/ym_ingress_deint.sv
rtl/front/ym_ingress.sv
rtl/front/ym_rrec_colmap.sv
rtl/front/ym_rrec_drain.sv
rtl/lib/ym_rm_geom.sv
rtl/lib/ym_rm_walk.sv
rtl/front/ym_rrec_walk.sv
rtl/front/ym_rrec_rmw.sv
rtl/front/ym_rrec.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/ym_ingress/ym_ingress_tb.sv
