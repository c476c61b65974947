rtl/ym_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_ring_wr.sv
rtl/front/ym_srst.sv
rtl/front/ym_divider.sv
rtl/front/ym_derive.sv
rtl/front/ym_desc_fetch.sv
rtl/front/ym_cb_gen.sv
rtl/enc/ym_enc_cmpl.sv
rtl/enc/ym_enc_front.sv
dv/unit/common/ym_unit_vec_pkg.sv
dv/unit/ym_enc_front/ym_enc_front_tb.sv
