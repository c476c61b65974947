rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/dec/ym_sched_rom.sv
rtl/dec/ym_sched_layer_rom.sv
rtl/dec/ym_sched_slot.sv
rtl/dec/ym_sched_look.sv
rtl/dec/ym_sched_budget.sv
rtl/dec/ym_sched_blk.sv
rtl/dec/ym_sched_end.sv
rtl/dec/ym_sched.sv
dv/unit/ym_sched/ym_sched_tb.sv
