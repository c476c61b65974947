# The HARQ master keeps at most 8 read and 8 write bursts outstanding, and reports
# harq_done only after the write responses of its transport block, at Z_MAX 16.
# Run from the repository root. bursts and bursts_plain prove the burst limits by
# k-induction in the default and the all-out build, done adds the harq_done property
# and its invariants, and cover shows 8 bursts outstanding in each direction.

[tasks]
bursts
bursts_plain
done
cover

[options]
bursts: mode prove
bursts: depth 3
bursts_plain: mode prove
bursts_plain: depth 3
done: mode prove
done: depth 3
cover: mode cover
cover: depth 36

[engines]
bursts: smtbmc bitwuzla
bursts_plain: smtbmc bitwuzla
done: smtbmc bitwuzla
cover: smtbmc yices

[script]
bursts: read_slang --top ym_harq_bursts -G Z_MAX=16 -G HARQ_COMPAND=1 -G CHECK_DONE=0 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_bursts.sv
bursts_plain: read_slang --top ym_harq_bursts -G Z_MAX=16 -G HARQ_COMPAND=0 -G CHECK_DONE=0 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_bursts.sv
done: read_slang --top ym_harq_bursts -G Z_MAX=16 -G HARQ_COMPAND=1 -G CHECK_DONE=1 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_bursts.sv
cover: read_slang --top ym_harq_bursts -G Z_MAX=16 -G HARQ_COMPAND=1 -G CHECK_DONE=0 -G COVER_PATH=1 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_bursts.sv
prep -top ym_harq_bursts
# Abstract the data path: RAM read data become free values
cutpoint w:u_env.u_dut.u_stored_map.o_rdata w:u_env.u_dut.u_new_map.o_rdata w:u_env.u_dut.u_rd.u_rdb.o_rdata w:u_env.u_dut.u_wr.u_wb.o_rdata
# The flush decision becomes a free value, so header contents need no model
cutpoint w:u_env.u_dut.u_hdr_rd.hdr_flush
opt_clean
memory_map
opt -fast
# Split registers and multiplexers to bits and keep only what the properties observe
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$adff t:$mux t:$and t:$or t:$not t:$xor t:$bwmux
select -set coi t:$check t:$assert t:$assume t:$cover %u %u %u %ci*
delete t:* @coi %d
opt -fast

[files]
rtl/ym_pkg.sv
rtl/front/ym_harq_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/front/ym_srst.sv
rtl/front/ym_harq_rd.sv
rtl/front/ym_harq_wr.sv
rtl/front/ym_harq_comb.sv
rtl/front/ym_harq_pack.sv
rtl/front/ym_harq_unpack.sv
rtl/front/ym_harq_axi.sv
rtl/front/ym_harq_hdr_rd.sv
rtl/front/ym_harq_seq.sv
rtl/front/ym_harq_commit.sv
rtl/front/ym_harq.sv
formal/ym_harq_formal_env.sv
formal/ym_harq_bursts.sv
