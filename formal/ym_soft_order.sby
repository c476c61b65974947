# Soft blocks leave the soft-order queue of ym_soft in dispatch order, each exactly once,
# with two decoder cores at Z_MAX 16. Run from the repository root. The prove task is an
# unbounded proof by k-induction, and the cover task shows a drain while a later block of
# the other core waits with its request up.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ym_soft_order_prove -G Z_MAX=16 ym_pkg.sv ym_soft_order.sv ym_soft_order_prove.sv
prep -top ym_soft_order_prove

[files]
rtl/ym_pkg.sv
rtl/soft/ym_soft_order.sv
formal/ym_soft_order_prove.sv
