# Every accepted descriptor completes exactly once and in order, on ym_front at Z_MAX 16.

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top ym_front_order -G Z_MAX=16 ym_pkg.sv ym_fifo.sv ym_ram_1r1w.sv ym_divider.sv ym_derive.sv ym_desc_fetch.sv ym_cb_gen.sv ym_cmpl.sv ym_srst.sv ym_regs.sv ym_front.sv ym_front_order.sv
prep -top ym_front_order

[files]
rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ram_1r1w.sv
rtl/front/ym_divider.sv
rtl/front/ym_derive.sv
rtl/front/ym_desc_fetch.sv
rtl/front/ym_cb_gen.sv
rtl/front/ym_cmpl.sv
rtl/front/ym_srst.sv
rtl/front/ym_regs.sv
rtl/front/ym_front.sv
formal/ym_front_order.sv
