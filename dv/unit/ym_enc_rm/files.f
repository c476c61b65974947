rtl/ym_pkg.sv
rtl/lib/ym_rm_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_wr_run.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/front/ym_divider.sv
rtl/lib/ym_rm_geom.sv
rtl/lib/ym_rm_walk.sv
rtl/lib/ym_rm_select.sv
rtl/lib/ym_rm_ilv.sv
rtl/enc/ym_enc_rm.sv
rtl/enc/ym_enc_out.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/common/ym_unit_mem_pkg.sv
dv/unit/ym_enc_rm/ym_enc_rm_tb.sv
