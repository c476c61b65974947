rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/dec/ym_shift.sv
rtl/dec/ym_crc_wide.sv
rtl/dec/ym_sched_rom.sv
rtl/dec/ym_sched_layer_rom.sv
rtl/dec/ym_sched_slot.sv
rtl/dec/ym_sched_look.sv
rtl/dec/ym_sched_budget.sv
rtl/dec/ym_sched_blk.sv
rtl/dec/ym_sched_end.sv
rtl/dec/ym_sched.sv
rtl/dec/ym_cnu_sign_ram.sv
rtl/dec/ym_cnu.sv
rtl/dec/ym_app_lanes.sv
rtl/dec/ym_app.sv
rtl/dec/ym_term.sv
rtl/dec/ym_drain.sv
rtl/dec/ym_dec.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/ym_dec/ym_dec_tb.sv
dv/unit/ym_dec_dual/ym_dec_dual_tb.sv
