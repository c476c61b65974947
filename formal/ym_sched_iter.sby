# A block never issues past its bound of pre-iterations plus maximum iterations.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ym_sched_iter_prove ym_pkg.sv ym_bg_pkg.sv ym_sched_rom.sv ym_sched_layer_rom.sv ym_sched_slot.sv ym_sched_look.sv ym_sched_budget.sv ym_sched_blk.sv ym_sched_end.sv ym_sched.sv ym_sched_iter_prove.sv
prep -top ym_sched_iter_prove

[files]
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
formal/ym_sched_iter_prove.sv
