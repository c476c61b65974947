# Every HARQ burst of a transport block lies inside its buffer, harq_addr up to
# harq_addr + 2560 + C S, with the header read data and every response free, at Z_MAX 16.
# Run from the repository root. footprint and footprint_plain check the default and the
# all-out build by bounded model check, and cover shows a stored-data read and a
# header write within the same depth.

[tasks]
footprint
footprint_plain
cover

[options]
footprint: mode bmc
footprint: depth 18
footprint_plain: mode bmc
footprint_plain: depth 18
cover: mode cover
cover: depth 18

[engines]
footprint: abc bmc3
footprint_plain: abc bmc3
cover: smtbmc yices

[script]
footprint: read_slang --top ym_harq_footprint -G Z_MAX=16 -G HARQ_COMPAND=1 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_footprint.sv
footprint_plain: read_slang --top ym_harq_footprint -G Z_MAX=16 -G HARQ_COMPAND=0 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_footprint.sv
cover: read_slang --top ym_harq_footprint -G Z_MAX=16 -G HARQ_COMPAND=1 ym_pkg.sv ym_harq_pkg.sv ym_fifo.sv ym_skid.sv ym_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv ym_srst.sv ym_harq_rd.sv ym_harq_wr.sv ym_harq_comb.sv ym_harq_pack.sv ym_harq_unpack.sv ym_harq_axi.sv ym_harq_hdr_rd.sv ym_harq_seq.sv ym_harq_commit.sv ym_harq.sv ym_harq_formal_env.sv ym_harq_footprint.sv
prep -top ym_harq_footprint
# Free the data path: every RAM read, the stored maps of the header included, is a free value
cutpoint w:u_env.u_dut.u_stored_map.o_rdata w:u_env.u_dut.u_new_map.o_rdata w:u_env.u_dut.u_rd.u_rdb.o_rdata w:u_env.u_dut.u_wr.u_wb.o_rdata
opt_clean
memory_map
opt -fast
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
formal/ym_harq_footprint.sv
