# A window of ym_part never changes while its cell's count is nonzero, and no two windows
# that are enabled or have a nonzero count overlap, with three cells and free records,
# window writes, releases and soft resets. Run from the repository root. The prove task is
# an unbounded proof by k-induction.

[tasks]
prove

[options]
prove: mode prove
prove: depth 10

[engines]
prove: smtbmc bitwuzla

[script]
read_slang --top ym_part_prove -G HARQ_CELLS=3 ym_pkg.sv ym_part.sv ym_part_prove.sv
prep -top ym_part_prove

[files]
rtl/ym_pkg.sv
rtl/front/ym_part.sv
formal/ym_part_prove.sv
