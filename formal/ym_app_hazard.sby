# No APP column is read while the previous layer's write to it is pending, at Z_MAX 16.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ym_app_hazard_prove ym_pkg.sv ym_bg_pkg.sv ym_shift.sv ym_app_lanes.sv ym_app.sv ym_app_hazard_prove.sv
prep -top ym_app_hazard_prove

[files]
rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/dec/ym_shift.sv
rtl/dec/ym_app_lanes.sv
rtl/dec/ym_app.sv
formal/ym_app_hazard_prove.sv
