rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/dec/ym_sched.sv
dv/unit/ym_sched/ym_sched_tb.sv
