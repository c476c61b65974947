# Equivalence of mutant M81
#
# Run from a mutant copy of the tree, with the original RTL under gold/. The fault turns the
# ascending part-select of one gather entry into a descending one, which selects the same
# element when the element is one bit wide, as in ym_enc_rm.

[gold]
read_slang --top ym_enc_rm gold/rtl/ym_pkg.sv gold/rtl/lib/ym_rm_pkg.sv gold/rtl/lib/ym_fifo.sv gold/rtl/front/ym_divider.sv gold/rtl/lib/ym_rm_geom.sv gold/rtl/lib/ym_rm_walk.sv gold/rtl/lib/ym_rm_select.sv gold/rtl/lib/ym_rm_ilv.sv gold/rtl/enc/ym_enc_rm.sv
prep -top ym_enc_rm
memory_map
opt_clean

[gate]
read_slang --top ym_enc_rm rtl/ym_pkg.sv rtl/lib/ym_rm_pkg.sv rtl/lib/ym_fifo.sv rtl/front/ym_divider.sv rtl/lib/ym_rm_geom.sv rtl/lib/ym_rm_walk.sv rtl/lib/ym_rm_select.sv rtl/lib/ym_rm_ilv.sv rtl/enc/ym_enc_rm.sv
prep -top ym_enc_rm
memory_map
opt_clean

[collect *]
join *

[strategy sat]
use sat
depth 5
