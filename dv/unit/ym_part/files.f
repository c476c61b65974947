rtl/ym_pkg.sv
rtl/front/ym_part.sv
dv/unit/ym_part/ym_part_tb.sv
