rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/dec/ym_shift.sv
dv/unit/ym_shift/ym_shift_tb.sv
