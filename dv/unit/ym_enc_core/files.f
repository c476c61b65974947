rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/enc/ym_enc_core_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/dec/ym_shift.sv
rtl/dec/ym_sched_rom.sv
rtl/enc/ym_enc_ibuf.sv
rtl/enc/ym_enc_cwbuf.sv
rtl/enc/ym_enc_core_setup.sv
rtl/enc/ym_enc_core_gen.sv
rtl/enc/ym_enc_core_dp.sv
rtl/enc/ym_enc_core_wr.sv
rtl/enc/ym_enc_core.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/ym_enc_core/ym_enc_core_tb.sv
