# Equivalence of mutant M62
#
# Run from a mutant copy of the tree, with the original RTL under gold/. The units that the
# fault does not touch are black boxes, so their inputs are compared and their outputs are
# shared.

[gold]
read_slang --top ym_enc_core_reset_first --blackboxed-module ym_enc_core_gen --blackboxed-module ym_enc_core_dp --blackboxed-module ym_enc_core_wr --blackboxed-module ym_enc_cwbuf --blackboxed-module ym_enc_ibuf gold/rtl/ym_pkg.sv gold/rtl/ym_bg_pkg.sv gold/rtl/enc/ym_enc_core_pkg.sv gold/rtl/lib/ym_fifo.sv gold/rtl/lib/ym_ram_1r1w.sv gold/rtl/lib/macros/fakeregfile_32x46.sv gold/rtl/lib/macros/fakeregfile_64x64.sv gold/rtl/lib/macros/fakeregfile_128x64.sv gold/rtl/dec/ym_shift.sv gold/rtl/dec/ym_sched_rom.sv gold/rtl/enc/ym_enc_ibuf.sv gold/rtl/enc/ym_enc_cwbuf.sv gold/rtl/enc/ym_enc_core_setup.sv gold/rtl/enc/ym_enc_core_gen.sv gold/rtl/enc/ym_enc_core_dp.sv gold/rtl/enc/ym_enc_core_wr.sv gold/rtl/enc/ym_enc_core.sv dv/mutants/ym_enc_core_reset_first.sv
prep -top ym_enc_core_reset_first
memory_map
opt_clean

[gate]
read_slang --top ym_enc_core_reset_first --blackboxed-module ym_enc_core_gen --blackboxed-module ym_enc_core_dp --blackboxed-module ym_enc_core_wr --blackboxed-module ym_enc_cwbuf --blackboxed-module ym_enc_ibuf rtl/ym_pkg.sv rtl/ym_bg_pkg.sv rtl/enc/ym_enc_core_pkg.sv rtl/lib/ym_fifo.sv rtl/lib/ym_ram_1r1w.sv rtl/lib/macros/fakeregfile_32x46.sv rtl/lib/macros/fakeregfile_64x64.sv rtl/lib/macros/fakeregfile_128x64.sv rtl/dec/ym_shift.sv rtl/dec/ym_sched_rom.sv rtl/enc/ym_enc_ibuf.sv rtl/enc/ym_enc_cwbuf.sv rtl/enc/ym_enc_core_setup.sv rtl/enc/ym_enc_core_gen.sv rtl/enc/ym_enc_core_dp.sv rtl/enc/ym_enc_core_wr.sv rtl/enc/ym_enc_core.sv dv/mutants/ym_enc_core_reset_first.sv
prep -top ym_enc_core_reset_first
memory_map
opt_clean

[collect *]
join *

# Prove the start index together with the per-side filler registers, the stage valid and tag
# bits, the side toggle and the reset. Cut apart, the tag would be free in every cycle, and two
# blocks in a row could then share a side, which the core never does.
[partition *]
name setup_start u_core.u_setup.start_index_r*
merge /u_core\.u_setup\.(start_index|fillers|filler_start|filler_end)_r\[[01]\]/,u_core.u_setup.valid_r,u_core.u_setup.tag_r,u_core.u_setup.i_start,u_core.u_setup.i_start_tag,u_core.accept_side_r,u_core.accept,first_r,rst_n,u_core.rst,u_core.u_setup.rst,u_core.i_rst_n,u_core.u_setup.i_rst_n

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
