// Layered min-sum decoder core

module ym_dec
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block from the channel buffer
  input  logic i_dec_blk_valid,
  output logic o_dec_blk_ready,
  input  ym_dec_blk_t i_dec_blk,

  // Channel-buffer read ports
  output logic o_ch_rd0_en,
  output logic o_ch_rd0_side,
  output logic [COL_W-1:0] o_ch_rd0_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd0_data,
  output logic o_ch_rd1_en,
  output logic o_ch_rd1_side,
  output logic [COL_W-1:0] o_ch_rd1_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd1_data,
  input  logic [1:0] i_side_complete,
  output logic o_dec_release,
  output logic o_dec_release_side,

  // Results
  output logic o_dec_res_valid,
  input  logic i_dec_res_ready,
  output ym_cb_result_t o_dec_res,
  output logic o_dec_col_valid,
  input  logic i_dec_col_ready,
  output logic [Z_MAX-1:0] o_dec_col_data,
  output logic [4:0] o_dec_col_index,
  output logic o_dec_col_last,

  // Soft-output export
  output logic o_soft_req,
  output ym_cb_ctx_t o_soft_ctx,
  input  logic i_soft_grant,
  output logic o_soft_col_valid,
  output logic [Z_MAX*LLR_W-1:0] o_soft_col_data,
  output logic [COL_W-1:0] o_soft_col_index,
  output logic o_soft_col_last,

  // Iteration budget
  input  logic [TIME_W-1:0] i_time,
  input  logic [RESV_W-1:0] i_reserve,
  output logic [SLOT_IDX_W-1:0] o_budget_slot,
  output logic o_budget_start,
  output logic [BLK_AFTER_W-1:0] o_budget_after,
  output logic [15:0] o_iter_cycles,

  // Status and counters
  output logic o_busy,
  output logic o_iter_done,
  output logic o_issue,
  output logic o_stall
);

  // A pair holds two layer slots at once, so dual issue adds one
  localparam int unsigned NUM_SLOTS = DUAL_ISSUE ? 4 : 3;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned SIGN_DEPTH = 274;
  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned SLOT_AW = $clog2(NUM_SLOTS);

  // Block parameters by tag
  ym_cb_ctx_t blk_ctx [2];
  logic blk_side [2];
  logic blk_start;
  logic blk_start_tag;

  // Issue stage
  logic iss_valid;
  logic iss_stall;
  logic iss_fire;
  logic [COL_W-1:0] iss_col;
  logic iss_ext;
  logic [ZC_W-1:0] iss_shift;
  logic [SLOT_W-1:0] iss_slot;
  logic [ROW_W-1:0] iss_row;
  logic [DEG_W-1:0] iss_kdeg;
  logic [SIGN_AW-1:0] iss_sign_addr;
  logic iss_first;
  logic iss_last;
  logic iss_tag;
  logic iss_blk_first;
  logic iss_iter_first;
  logic iss_iter_last;
  logic [ITER_CNT_W-1:0] iss_iter;
  logic iss_iter_max;
  logic iss_early_term;
  logic [1:0] iss_act;
  logic [COL_W-1:0] iss2_col;
  logic iss2_ext;
  logic [ZC_W-1:0] iss2_shift;
  logic [SLOT_W-1:0] iss2_slot;
  logic [ROW_W-1:0] iss2_row;
  logic [DEG_W-1:0] iss2_kdeg;
  logic [SIGN_AW-1:0] iss2_sign_addr;
  logic iss2_first;
  logic iss2_last;
  logic iss2_iter_last;
  logic iss_fire0;
  logic iss_fire1;
  logic q_push;
  logic q_iter_last;

  // Termination
  logic flush_valid;
  logic flush_tag;
  logic [1:0] handed_off;
  logic [1:0] stop;
  logic [ITER_CNT_W-1:0] stop_iter [2];
  logic q_full;
  logic [QUEUE_W-1:0] q_wptr;

  // Read and write data paths
  logic [SLOT_AW-1:0] rd_slot;
  logic [Z_MAX*APP_W-1:0] rd_data;
  logic [SLOT_AW-1:0] rd2_slot;
  logic [Z_MAX*APP_W-1:0] rd2_data;
  logic [1:0] ln_valid;
  logic [1:0] ln_first;
  logic [1:0] ln_last;
  logic [SLOT_W-1:0] ln_pos [2];
  logic [SLOT_AW-1:0] ln_slot [2];
  logic [Z_MAX*APP_W-1:0] ln_data [2];
  logic [1:0] ln_out_valid;
  logic [Z_MAX*APP_W-1:0] ln_app [2];
  logic [Z_MAX-1:0] ln_hd [2];
  logic [1:0] ln_change;
  logic [1:0] ln_parity_fail;

  logic [1:0] hd_valid;
  logic [COL_W-1:0] hd_col [2];
  logic [Z_MAX-1:0] hd_data [2];
  logic [1:0] hd_tag;
  logic [ITER_CNT_W-1:0] hd_iter [2];
  logic [1:0] layer_done;
  logic [QUEUE_W-1:0] layer_qidx [2];
  logic [1:0] layer_fail;

  logic sched_busy;
  logic app_busy;
  logic term_busy;
  logic drain_busy;

  // Soft-output drain
  logic soft_end;
  logic soft_end_tag;
  logic drain_done;
  logic drain_release;
  logic drain_release_side;
  logic sched_release;
  logic sched_release_side;
  logic drain_rec_re;
  logic [ROW_W-1:0] drain_rec_row;
  logic drain_rec_tag;
  logic [SLOT_W-1:0] drain_rec_pos;
  logic [Z_MAX*APP_W-1:0] drain_c2v;
  logic drain_rd_valid;
  logic drain_rd_ext;
  logic [COL_W-1:0] drain_rd_col;
  logic drain_rd_tag;
  logic [ZC_W-1:0] drain_rd_shift;
  logic [ZC_W-1:0] drain_rd_up_shift;
  logic app_ch_rd0_en;
  logic app_ch_rd0_side;
  logic [COL_W-1:0] app_ch_rd0_col;
  logic app_ch_rd1_en;
  logic app_ch_rd1_side;
  logic [COL_W-1:0] app_ch_rd1_col;
  logic drain_ch_rd0_en;
  logic drain_ch_rd0_side;
  logic [COL_W-1:0] drain_ch_rd0_col;
  logic drain_ch_rd1_en;
  logic drain_ch_rd1_side;
  logic [COL_W-1:0] drain_ch_rd1_col;

  ym_sched #(
    .SIGN_DEPTH(SIGN_DEPTH),
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_dec_blk_valid(i_dec_blk_valid),
    .o_dec_blk_ready(o_dec_blk_ready),
    .i_dec_blk(i_dec_blk),
    .o_blk_ctx(blk_ctx),
    .o_blk_side(blk_side),
    .o_blk_start(blk_start),
    .o_blk_start_tag(blk_start_tag),
    .o_iss_valid(iss_valid),
    .i_iss_stall(iss_stall),
    .o_iss_fire(iss_fire),
    .o_iss_col(iss_col),
    .o_iss_ext(iss_ext),
    .o_iss_shift(iss_shift),
    .o_iss_slot(iss_slot),
    .o_iss_row(iss_row),
    .o_iss_kdeg(iss_kdeg),
    .o_iss_sign_addr(iss_sign_addr),
    .o_iss_first(iss_first),
    .o_iss_last(iss_last),
    .o_iss_tag(iss_tag),
    .o_iss_blk_first(iss_blk_first),
    .o_iss_iter_first(iss_iter_first),
    .o_iss_iter_last(iss_iter_last),
    .o_iss_iter(iss_iter),
    .o_iss_iter_max(iss_iter_max),
    .o_iss_early_term(iss_early_term),
    .o_iss_act(iss_act),
    .o_iss2_col(iss2_col),
    .o_iss2_ext(iss2_ext),
    .o_iss2_shift(iss2_shift),
    .o_iss2_slot(iss2_slot),
    .o_iss2_row(iss2_row),
    .o_iss2_kdeg(iss2_kdeg),
    .o_iss2_sign_addr(iss2_sign_addr),
    .o_iss2_first(iss2_first),
    .o_iss2_last(iss2_last),
    .o_iss2_iter_last(iss2_iter_last),
    .i_flush_valid(flush_valid),
    .i_flush_tag(flush_tag),
    .i_handed_off(handed_off),
    .i_verdict_valid(o_iter_done),
    .i_verdict_tag(flush_tag),
    .o_soft_end(soft_end),
    .o_soft_end_tag(soft_end_tag),
    .i_drain_done(drain_done),
    .i_side_complete(i_side_complete),
    .o_dec_release(sched_release),
    .o_dec_release_side(sched_release_side),
    .i_time(i_time),
    .i_reserve(i_reserve),
    .o_budget_slot(o_budget_slot),
    .o_budget_start(o_budget_start),
    .o_budget_after(o_budget_after),
    .o_stop(stop),
    .o_stop_iter(stop_iter),
    .o_iter_cycles(o_iter_cycles),
    .o_busy(sched_busy)
  );

  ym_app #(
    .Z_MAX(Z_MAX),
    .NUM_SLOTS(NUM_SLOTS),
    .QUEUE_W(QUEUE_W),
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_app (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx(blk_ctx),
    .i_blk_side(blk_side),
    .i_iss_valid(iss_valid),
    .i_iss_fire(iss_fire),
    .o_iss_stall(iss_stall),
    .i_iss_col(iss_col),
    .i_iss_ext(iss_ext),
    .i_iss_shift(iss_shift),
    .i_iss_slot(iss_slot),
    .i_iss_row(iss_row),
    .i_iss_kdeg(iss_kdeg),
    .i_iss_first(iss_first),
    .i_iss_last(iss_last),
    .i_iss_tag(iss_tag),
    .i_iss_blk_first(iss_blk_first),
    .i_iss_iter_first(iss_iter_first),
    .i_iss_iter(iss_iter),
    .i_iss_act(iss_act),
    .i_iss2_col(iss2_col),
    .i_iss2_ext(iss2_ext),
    .i_iss2_shift(iss2_shift),
    .i_iss2_slot(iss2_slot),
    .i_iss2_row(iss2_row),
    .i_iss2_kdeg(iss2_kdeg),
    .i_iss2_first(iss2_first),
    .i_iss2_last(iss2_last),
    .i_drain_valid(drain_rd_valid),
    .i_drain_ext(drain_rd_ext),
    .i_drain_col(drain_rd_col),
    .i_drain_tag(drain_rd_tag),
    .i_drain_shift(drain_rd_shift),
    .i_drain_up_shift(drain_rd_up_shift),
    .i_drain_c2v(drain_c2v),
    .o_rd_slot(rd_slot),
    .o_rd_data(rd_data),
    .o_rd2_slot(rd2_slot),
    .o_rd2_data(rd2_data),
    .o_ch_rd0_en(app_ch_rd0_en),
    .o_ch_rd0_side(app_ch_rd0_side),
    .o_ch_rd0_col(app_ch_rd0_col),
    .i_ch_rd0_data(i_ch_rd0_data),
    .o_ch_rd1_en(app_ch_rd1_en),
    .o_ch_rd1_side(app_ch_rd1_side),
    .o_ch_rd1_col(app_ch_rd1_col),
    .i_ch_rd1_data(i_ch_rd1_data),
    .o_ln_valid(ln_valid),
    .o_ln_first(ln_first),
    .o_ln_last(ln_last),
    .o_ln_pos(ln_pos),
    .o_ln_slot(ln_slot),
    .o_ln_data(ln_data),
    .i_ln_valid(ln_out_valid),
    .i_ln_app(ln_app),
    .i_ln_hd(ln_hd),
    .i_ln_change(ln_change),
    .i_ln_parity_fail(ln_parity_fail),
    .i_q_full(q_full),
    .i_q_wptr(q_wptr),
    .o_hd_valid(hd_valid),
    .o_hd_col(hd_col),
    .o_hd_data(hd_data),
    .o_hd_tag(hd_tag),
    .o_hd_iter(hd_iter),
    .o_layer_done(layer_done),
    .o_layer_qidx(layer_qidx),
    .o_layer_fail(layer_fail),
    .o_busy(app_busy),
    .o_stall(o_stall)
  );

  ym_cnu #(
    .Z_MAX(Z_MAX),
    .NUM_SLOTS(NUM_SLOTS),
    .SIGN_DEPTH(SIGN_DEPTH),
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_cnu (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx(blk_ctx),
    .i_blk_start(blk_start),
    .i_blk_start_tag(blk_start_tag),
    .i_rd_fire(iss_fire0),
    .i_rd_first(iss_first),
    .i_rd_last(iss_last),
    .i_rd_ext(iss_ext),
    .i_rd_row(iss_row),
    .i_rd_pos(iss_slot),
    .i_rd_sign_addr(iss_sign_addr),
    .i_rd_tag(iss_tag),
    .i_rd_slot(rd_slot),
    .i_rd_data(rd_data),
    .i_rd2_fire(iss_fire1),
    .i_rd2_first(iss2_first),
    .i_rd2_last(iss2_last),
    .i_rd2_ext(iss2_ext),
    .i_rd2_row(iss2_row),
    .i_rd2_pos(iss2_slot),
    .i_rd2_sign_addr(iss2_sign_addr),
    .i_rd2_slot(rd2_slot),
    .i_rd2_data(rd2_data),
    .i_ln_valid(ln_valid),
    .i_ln_first(ln_first),
    .i_ln_last(ln_last),
    .i_ln_pos(ln_pos),
    .i_ln_slot(ln_slot),
    .i_ln_data(ln_data),
    .o_ln_valid(ln_out_valid),
    .o_ln_app(ln_app),
    .o_ln_hd(ln_hd),
    .o_ln_change(ln_change),
    .o_ln_parity_fail(ln_parity_fail),
    .i_drain_re(drain_rec_re),
    .i_drain_row(drain_rec_row),
    .i_drain_tag(drain_rec_tag),
    .i_drain_pos(drain_rec_pos),
    .o_drain_c2v(drain_c2v)
  );

  ym_term #(
    .Z_MAX(Z_MAX),
    .QUEUE_W(QUEUE_W)
  ) u_term (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx(blk_ctx),
    .i_blk_start(blk_start),
    .i_blk_start_tag(blk_start_tag),
    .i_q_push(q_push),
    .i_q_tag(iss_tag),
    .i_q_iter(iss_iter),
    .i_q_iter_first(iss_iter_first),
    .i_q_iter_last(q_iter_last),
    .i_q_iter_max(iss_iter_max),
    .i_q_early_term(iss_early_term),
    .o_q_full(q_full),
    .o_q_wptr(q_wptr),
    .i_hd_valid(hd_valid),
    .i_hd_col(hd_col),
    .i_hd_data(hd_data),
    .i_hd_tag(hd_tag),
    .i_hd_iter(hd_iter),
    .i_layer_done(layer_done),
    .i_layer_qidx(layer_qidx),
    .i_layer_fail(layer_fail),
    .i_stop(stop),
    .i_stop_iter(stop_iter),
    .o_flush_valid(flush_valid),
    .o_flush_tag(flush_tag),
    .o_handed_off(handed_off),
    .o_dec_res_valid(o_dec_res_valid),
    .i_dec_res_ready(i_dec_res_ready),
    .o_dec_res(o_dec_res),
    .o_dec_col_valid(o_dec_col_valid),
    .i_dec_col_ready(i_dec_col_ready),
    .o_dec_col_data(o_dec_col_data),
    .o_dec_col_index(o_dec_col_index),
    .o_dec_col_last(o_dec_col_last),
    .o_iter_done(o_iter_done),
    .o_busy(term_busy)
  );

  ym_drain #(
    .Z_MAX(Z_MAX)
  ) u_drain (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx(blk_ctx),
    .i_blk_side(blk_side),
    .i_blk_take(i_dec_blk_valid && o_dec_blk_ready),
    .i_blk_active(i_dec_blk.active_ext),
    .i_blk_start(blk_start),
    .i_blk_start_tag(blk_start_tag),
    .i_end_valid(soft_end),
    .i_end_tag(soft_end_tag),
    .i_app_idle(!app_busy),
    .i_side_complete(i_side_complete),
    .o_done(drain_done),
    .o_release(drain_release),
    .o_release_side(drain_release_side),
    .o_soft_req(o_soft_req),
    .o_soft_ctx(o_soft_ctx),
    .i_soft_grant(i_soft_grant),
    .o_rec_re(drain_rec_re),
    .o_rec_row(drain_rec_row),
    .o_rec_tag(drain_rec_tag),
    .o_rec_pos(drain_rec_pos),
    .o_rd_valid(drain_rd_valid),
    .o_rd_ext(drain_rd_ext),
    .o_rd_col(drain_rd_col),
    .o_rd_tag(drain_rd_tag),
    .o_rd_shift(drain_rd_shift),
    .o_rd_up_shift(drain_rd_up_shift),
    .i_rd_data(rd_data),
    .o_ch_rd0_en(drain_ch_rd0_en),
    .o_ch_rd0_side(drain_ch_rd0_side),
    .o_ch_rd0_col(drain_ch_rd0_col),
    .i_ch_rd0_data(i_ch_rd0_data),
    .o_ch_rd1_en(drain_ch_rd1_en),
    .o_ch_rd1_side(drain_ch_rd1_side),
    .o_ch_rd1_col(drain_ch_rd1_col),
    .i_ch_rd1_data(i_ch_rd1_data),
    .o_col_valid(o_soft_col_valid),
    .o_col_data(o_soft_col_data),
    .o_col_index(o_soft_col_index),
    .o_col_last(o_soft_col_last),
    .o_busy(drain_busy)
  );

  // Share the channel-buffer ports and the side release with the drain, which never meets
  // the layer pipeline on them
  assign o_ch_rd0_en = app_ch_rd0_en || drain_ch_rd0_en;
  assign o_ch_rd0_side = drain_ch_rd0_en ? drain_ch_rd0_side : app_ch_rd0_side;
  assign o_ch_rd0_col = drain_ch_rd0_en ? drain_ch_rd0_col : app_ch_rd0_col;
  assign o_ch_rd1_en = app_ch_rd1_en || drain_ch_rd1_en;
  assign o_ch_rd1_side = drain_ch_rd1_en ? drain_ch_rd1_side : app_ch_rd1_side;
  assign o_ch_rd1_col = drain_ch_rd1_en ? drain_ch_rd1_col : app_ch_rd1_col;
  assign o_dec_release = sched_release || drain_release;
  assign o_dec_release_side = drain_release ? drain_release_side : sched_release_side;

  // Circulants issued by each slot. The layers of a pair start in different cycles, so the
  // layer queue takes one entry per cycle.
  assign iss_fire0 = iss_fire && (!DUAL_ISSUE || iss_act[0]);
  assign iss_fire1 = DUAL_ISSUE && iss_fire && iss_act[1];
  assign q_push = (iss_fire0 && iss_first) || (iss_fire1 && iss2_first);
  assign q_iter_last = (iss_fire1 && iss2_first) ? iss2_iter_last : iss_iter_last;

  assign o_issue = iss_fire && i_rst_n && !i_srst_clear;
  assign o_busy = sched_busy || app_busy || term_busy || drain_busy;

`ifndef SYNTHESIS
  // Kernel and extension reads never meet, because a pair only runs after the core rows
  a_channel_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear) !(o_ch_rd0_en && o_ch_rd1_en));
  // The extension bank of a side is read only once its load is complete
  a_rd1_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    o_ch_rd1_en |-> i_side_complete[o_ch_rd1_side]);
  // The drain shares no port or release with the layer pipeline in a cycle
  a_drain_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    !(drain_ch_rd0_en && app_ch_rd0_en) && !(drain_ch_rd1_en && app_ch_rd1_en) &&
    !(drain_release && sched_release));
  a_drain_no_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_srst_clear)
    (drain_rd_valid || drain_rec_re || drain_ch_rd0_en || drain_ch_rd1_en) |-> !iss_fire);
`endif

endmodule
