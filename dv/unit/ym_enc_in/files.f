rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/enc/ym_enc_in_pkg.sv
rtl/enc/ym_enc_in_crc.sv
rtl/enc/ym_enc_in_rd.sv
rtl/enc/ym_enc_in_seg.sv
rtl/enc/ym_enc_in_col.sv
rtl/enc/ym_enc_in.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/ym_enc_in/ym_enc_in_tb.sv
