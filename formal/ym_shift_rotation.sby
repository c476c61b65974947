# The shift network equals rotation modulo Zc for every legal Zc at Z_MAX 16.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top ym_shift_prove ym_pkg.sv ym_bg_pkg.sv ym_shift.sv ym_shift_prove.sv
prep -top ym_shift_prove

[files]
rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/dec/ym_shift.sv
formal/ym_shift_prove.sv
