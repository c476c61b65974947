# Code blocks leave ym_out_sel in dispatch order, each exactly once, with two decoder cores at Z_MAX 16.
# Run from the repository root. The prove task is an unbounded proof by k-induction, and the
# cover task shows a full order queue while a later block waits behind an older one.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ym_out_order -G Z_MAX=16 ym_pkg.sv ym_out_sel.sv ym_out_order.sv
prep -top ym_out_order

[files]
rtl/ym_pkg.sv
rtl/out/ym_out_sel.sv
formal/ym_out_order.sv
