# Every accepted descriptor completes exactly once and in order, on ym_front at Z_MAX 16.
# Run from the repository root. The prove task is an unbounded proof by k-induction, and
# the cover task shows that the watched completion is reachable behind another one.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ym_front_order -G Z_MAX=16 ym_pkg.sv ym_fifo.sv ym_ring_wr.sv ym_ram_1r1w.sv ym_divider.sv ym_derive.sv ym_part.sv ym_desc_fetch.sv ym_cb_gen.sv ym_cmpl.sv ym_srst.sv ym_regs.sv ym_front.sv ym_front_order.sv
prep -top ym_front_order
flatten
# Abstract the derivation arithmetic: quotients and products become free values
cutpoint t:$mul
cutpoint w:u_dut.u_derive.div_quotient w:u_dut.u_derive.div_remainder
# Abstract the partition unit's arithmetic for the cover search: its sums, window compares
# and merged pages
cover: cutpoint w:u_dut.u_part.slack_lo w:u_dut.u_part.slack_hi w:u_dut.u_part.addr_lo w:u_dut.u_part.addr_hi
cover: cutpoint w:u_dut.u_part.scan_hit w:u_dut.u_part.merged_page
opt_clean

[files]
rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ring_wr.sv
rtl/lib/ym_ram_1r1w.sv
rtl/front/ym_divider.sv
rtl/front/ym_derive.sv
rtl/front/ym_part.sv
rtl/front/ym_desc_fetch.sv
rtl/front/ym_cb_gen.sv
rtl/front/ym_cmpl.sv
rtl/front/ym_srst.sv
rtl/front/ym_regs.sv
rtl/front/ym_front.sv
formal/ym_front_order.sv
