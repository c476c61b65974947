rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/front/ym_harq_pkg.sv
rtl/front/ym_harq_rd.sv
rtl/front/ym_harq_unpack.sv
rtl/front/ym_harq_comb.sv
rtl/front/ym_harq_pack.sv
rtl/front/ym_harq_wr.sv
rtl/front/ym_harq_axi.sv
rtl/front/ym_harq_hdr_rd.sv
rtl/front/ym_harq_seq.sv
rtl/front/ym_harq_commit.sv
rtl/front/ym_harq.sv
dv/unit/common/ym_unit_axi_mem.sv
dv/unit/ym_harq/ym_harq_tb.sv
