# ym_enc_core never writes a codeword side that ym_enc_rm owns, and ym_enc_rm reads and
# releases the blocks in hand-over order, each once, at Z_MAX 16. Run from the repository
# root. The prove task is an unbounded proof by k-induction, and the cover task shows a
# release while the core holds the next block.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 64
# The release is first reached at step 60, so the search starts at step 55
cover: skip 55

[engines]
prove: smtbmc bitwuzla
# Boolector writes the 60-step cover trace in seconds, where bitwuzla takes many minutes
cover: smtbmc boolector

[script]
prove: read_slang --top ym_enc_side_prove -G Z_MAX=16 ym_pkg.sv ym_bg_pkg.sv ym_enc_core_pkg.sv ym_fifo.sv ym_ram_1r1w.sv ym_rm_pkg.sv ym_divider.sv ym_shift.sv ym_sched_rom.sv ym_enc_ibuf.sv ym_enc_cwbuf.sv ym_enc_core_setup.sv ym_enc_core_gen.sv ym_enc_core_dp.sv ym_enc_core_wr.sv ym_enc_core.sv ym_rm_geom.sv ym_rm_walk.sv ym_rm_select.sv ym_rm_ilv.sv ym_enc_rm.sv ym_enc_side_prove.sv
cover: read_slang --top ym_enc_side_prove -G Z_MAX=16 -G COVER_PATH=1 ym_pkg.sv ym_bg_pkg.sv ym_enc_core_pkg.sv ym_fifo.sv ym_ram_1r1w.sv ym_rm_pkg.sv ym_divider.sv ym_shift.sv ym_sched_rom.sv ym_enc_ibuf.sv ym_enc_cwbuf.sv ym_enc_core_setup.sv ym_enc_core_gen.sv ym_enc_core_dp.sv ym_enc_core_wr.sv ym_enc_core.sv ym_rm_geom.sv ym_rm_walk.sv ym_rm_select.sv ym_rm_ilv.sv ym_enc_rm.sv ym_enc_side_prove.sv
hierarchy -top ym_enc_side_prove
proc
flatten
# Abstract the data path: circulant shifts, rotations, products, the step remainder and RAM read data
# become free values. Cutting the shift table first keeps its wide multiplexer out of the model.
cutpoint w:u_core.u_gen.table_value w:u_core.u_dp.product
cutpoint t:$mul
cutpoint w:u_rm.u_select.div_remainder
cutpoint w:u_core.u_ibuf.*o_rdata w:u_core.u_cwbuf.*o_rdata
opt_clean
prep -top ym_enc_side_prove

[files]
rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/enc/ym_enc_core_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_rm_pkg.sv
rtl/front/ym_divider.sv
rtl/dec/ym_shift.sv
rtl/dec/ym_sched_rom.sv
rtl/enc/ym_enc_ibuf.sv
rtl/enc/ym_enc_cwbuf.sv
rtl/enc/ym_enc_core_setup.sv
rtl/enc/ym_enc_core_gen.sv
rtl/enc/ym_enc_core_dp.sv
rtl/enc/ym_enc_core_wr.sv
rtl/enc/ym_enc_core.sv
rtl/lib/ym_rm_geom.sv
rtl/lib/ym_rm_walk.sv
rtl/lib/ym_rm_select.sv
rtl/lib/ym_rm_ilv.sv
rtl/enc/ym_enc_rm.sv
formal/ym_enc_side_prove.sv
