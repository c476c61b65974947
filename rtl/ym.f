rtl/ym_pkg.sv
rtl/ym_bg_pkg.sv
rtl/lib/ym_rm_pkg.sv
rtl/lib/ym_fifo.sv
rtl/lib/ym_skid.sv
rtl/lib/ym_ram_1r1w.sv
rtl/lib/ym_ram_1rw.sv
rtl/lib/ym_host_wr_arb.sv
rtl/lib/ym_host_rd_arb.sv
rtl/lib/ym_wr_run.sv
rtl/lib/ym_ring_wr.sv
rtl/front/ym_regs.sv
rtl/front/ym_srst.sv
rtl/front/ym_divider.sv
rtl/lib/ym_rm_geom.sv
rtl/lib/ym_rm_walk.sv
rtl/lib/ym_rm_select.sv
rtl/lib/ym_rm_ilv.sv
rtl/front/ym_derive.sv
rtl/front/ym_part.sv
rtl/front/ym_desc_fetch.sv
rtl/front/ym_cb_gen.sv
rtl/front/ym_cmpl.sv
rtl/front/ym_front.sv
rtl/front/ym_ingress_align.sv
rtl/front/ym_ingress_deint.sv
rtl/front/ym_ingress.sv
rtl/front/ym_rrec_colmap.sv
rtl/front/ym_rrec_drain.sv
rtl/front/ym_rrec_walk.sv
rtl/front/ym_rrec_rmw.sv
rtl/front/ym_rrec.sv
rtl/front/ym_chbuf.sv
rtl/front/ym_budget.sv
rtl/dec/ym_shift.sv
rtl/dec/ym_crc_wide.sv
rtl/dec/ym_sched_rom.sv
rtl/dec/ym_sched_layer_rom.sv
rtl/dec/ym_sched_slot.sv
rtl/dec/ym_sched_look.sv
rtl/dec/ym_sched_budget.sv
rtl/dec/ym_sched_blk.sv
rtl/dec/ym_sched_end.sv
rtl/dec/ym_sched.sv
rtl/dec/ym_cnu_sign_ram.sv
rtl/dec/ym_cnu.sv
rtl/dec/ym_app_lanes.sv
rtl/dec/ym_app.sv
rtl/dec/ym_term.sv
rtl/dec/ym_drain.sv
rtl/dec/ym_dec.sv
rtl/front/ym_harq_pkg.sv
rtl/front/ym_harq_unpack.sv
rtl/front/ym_harq_pack.sv
rtl/front/ym_harq_comb.sv
rtl/front/ym_harq_rd.sv
rtl/front/ym_harq_wr.sv
rtl/front/ym_harq_axi.sv
rtl/front/ym_harq_hdr_rd.sv
rtl/front/ym_harq_seq.sv
rtl/front/ym_harq_commit.sv
rtl/front/ym_harq.sv
rtl/soft/ym_soft_order.sv
rtl/soft/ym_soft_pack.sv
rtl/soft/ym_soft_match.sv
rtl/soft/ym_soft_wr.sv
rtl/soft/ym_soft.sv
rtl/out/ym_crc_tb.sv
rtl/out/ym_out_pack.sv
rtl/out/ym_out_sel.sv
rtl/out/ym_out.sv
rtl/enc/ym_enc_in_pkg.sv
rtl/enc/ym_enc_in_crc.sv
rtl/enc/ym_enc_in_rd.sv
rtl/enc/ym_enc_in_seg.sv
rtl/enc/ym_enc_in_col.sv
rtl/enc/ym_enc_in.sv
rtl/enc/ym_enc_core_pkg.sv
rtl/enc/ym_enc_ibuf.sv
rtl/enc/ym_enc_cwbuf.sv
rtl/enc/ym_enc_core_setup.sv
rtl/enc/ym_enc_core_gen.sv
rtl/enc/ym_enc_core_dp.sv
rtl/enc/ym_enc_core_wr.sv
rtl/enc/ym_enc_core.sv
rtl/enc/ym_enc_rm.sv
rtl/enc/ym_enc_out.sv
rtl/enc/ym_enc_cmpl.sv
rtl/enc/ym_enc_front.sv
rtl/ym_top.sv
