// Iteration verdict, hard decisions and result hand-off

module ym_term
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned QUEUE_W = 3
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block parameters
  input  ym_cb_ctx_t i_blk_ctx [2],
  input  logic i_blk_start,
  input  logic i_blk_start_tag,

  // Layer queue, pushed at the first read of each layer
  input  logic i_q_push,
  input  logic i_q_tag,
  input  logic [ITER_CNT_W-1:0] i_q_iter,
  input  logic i_q_iter_first,
  input  logic i_q_iter_last,
  input  logic i_q_iter_max,
  input  logic i_q_early_term,
  output logic o_q_full,
  output logic [QUEUE_W-1:0] o_q_wptr,

  // Hard-decision writes and layer completion
  input  logic [1:0] i_hd_valid,
  input  logic [COL_W-1:0] i_hd_col [2],
  input  logic [Z_MAX-1:0] i_hd_data [2],
  input  logic [1:0] i_hd_tag,
  input  logic [ITER_CNT_W-1:0] i_hd_iter [2],
  input  logic [1:0] i_layer_done,
  input  logic [QUEUE_W-1:0] i_layer_qidx [2],
  input  logic [1:0] i_layer_fail,

  // Iterations stopped by the budget, per tag
  input  logic [1:0] i_stop,
  input  logic [ITER_CNT_W-1:0] i_stop_iter [2],

  // Early termination and snapshot ownership
  output logic o_flush_valid,
  output logic o_flush_tag,
  output logic [1:0] o_handed_off,

  // Result hand-off
  output logic o_dec_res_valid,
  input  logic i_dec_res_ready,
  output ym_cb_result_t o_dec_res,
  output logic o_dec_col_valid,
  input  logic i_dec_col_ready,
  output logic [Z_MAX-1:0] o_dec_col_data,
  output logic [4:0] o_dec_col_index,
  output logic o_dec_col_last,

  output logic o_iter_done,
  output logic o_busy
);

  localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_W;
  localparam int unsigned HD_COLS = BG1_INFO_COLS;

  typedef struct packed {
    logic tag;
    logic [ITER_CNT_W-1:0] iter;
    logic iter_first;
    logic iter_last;
    logic iter_max;
    logic early_term;
  } layer_t;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // In-order layer queue
  layer_t queue_r [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] done_r;
  logic [QUEUE_DEPTH-1:0] fail_r;
  logic [QUEUE_W-1:0] wptr_r;
  logic [QUEUE_W-1:0] rptr_r;
  logic [QUEUE_W:0] count_r;
  logic retire;
  layer_t head;
  logic iter_fail_r;
  logic iter_fail;

  assign head = queue_r[rptr_r];
  assign retire = (count_r != '0) && done_r[rptr_r];
  assign iter_fail = (head.iter_first ? 1'b0 : iter_fail_r) | fail_r[rptr_r];
  assign o_q_full = (count_r >= (QUEUE_W + 1)'(QUEUE_DEPTH - 1));
  assign o_q_wptr = wptr_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      wptr_r <= '0;
      rptr_r <= '0;
      count_r <= '0;
      done_r <= '0;
      iter_fail_r <= 1'b0;
    end else begin
      if (i_q_push) begin
        wptr_r <= wptr_r + 1'b1;
        done_r[wptr_r] <= 1'b0;
      end
      for (int n = 0; n < 2; n++) begin
        if (i_layer_done[n]) begin
          done_r[i_layer_qidx[n]] <= 1'b1;
          fail_r[i_layer_qidx[n]] <= i_layer_fail[n];
        end
      end
      if (retire) begin
        rptr_r <= rptr_r + 1'b1;
        iter_fail_r <= iter_fail;
      end
      count_r <= count_r + (QUEUE_W + 1)'(i_q_push) - (QUEUE_W + 1)'(retire);
    end
    if (i_q_push) begin
      queue_r[wptr_r].tag <= i_q_tag;
      queue_r[wptr_r].iter <= i_q_iter;
      queue_r[wptr_r].iter_first <= i_q_iter_first;
      queue_r[wptr_r].iter_last <= i_q_iter_last;
      queue_r[wptr_r].iter_max <= i_q_iter_max;
      queue_r[wptr_r].early_term <= i_q_early_term;
    end
  end

  // End of an iteration whose block is still open
  logic [1:0] decided_r;
  logic [1:0] handed_off_r;
  logic iter_end;

  assign iter_end = retire && head.iter_last && !decided_r[head.tag];

  // Natural-order hard decisions and the end-of-iteration snapshot
  logic [Z_MAX-1:0] hd_r [HD_COLS];
  logic [Z_MAX-1:0] snap_r [HD_COLS];
  logic [HD_COLS-1:0] captured_r;

  always_ff @(posedge i_clk) begin
    logic [HD_COLS-1:0] captured;
    captured = captured_r;
    for (int n = 0; n < 2; n++) begin
      logic [4:0] col;
      col = i_hd_col[n][4:0];
      // Bound the cut index on its own, so no read below can pass the table
      if (i_hd_valid[n] && (i_hd_col[n] < COL_W'(HD_COLS))) begin
        if (col < 5'(HD_COLS)) begin
          if ((count_r != '0) && (i_hd_tag[n] == head.tag) && (i_hd_iter[n] == head.iter + 1'b1) &&
              !captured[col] && !decided_r[head.tag]) begin
            snap_r[col] <= hd_r[col];
            captured[col] = 1'b1;
          end
          hd_r[col] <= i_hd_data[n];
        end
      end
    end
    if (iter_end) begin
      for (int c = 0; c < int'(HD_COLS); c++) begin
        if (!captured_r[c]) snap_r[c] <= hd_r[c];
      end
      captured = '0;
    end
    captured_r <= rst ? '0 : captured;
  end

  // CRC of the snapshot while the next iteration runs
  logic crc_done;
  logic crc_ok;
  logic crc_busy;
  logic [4:0] crc_col;
  logic [1:0] crc_sel;
  logic pend_tag_r;
  logic [ITER_CNT_W-1:0] pend_iter_r;
  logic pend_max_r;
  logic pend_et_r;
  logic pend_fail_r;
  logic pend_stop_r;
  logic stop_hit;

  // An iteration that the budget stopped ends its block like the last one
  assign stop_hit = i_stop[head.tag] && (i_stop_iter[head.tag] == head.iter);

  assign crc_sel = (i_blk_ctx[head.tag].num_cb > CB_IDX_W'(1)) ? 2'd1 :
                   (i_blk_ctx[head.tag].tb_crc24 ? 2'd0 : 2'd2);

  ym_crc_wide #(
    .Z_MAX(Z_MAX)
  ) u_crc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(iter_end),
    .i_sel(crc_sel),
    .i_zc(i_blk_ctx[head.tag].zc),
    .i_kprime(i_blk_ctx[head.tag].kprime),
    .i_num_cols(i_blk_ctx[head.tag].bg2 ? 5'(BG2_INFO_COLS) : 5'(BG1_INFO_COLS)),
    .o_col_index(crc_col),
    .i_col_data((crc_col < 5'(HD_COLS)) ? snap_r[crc_col] : '0),
    .o_busy(crc_busy),
    .o_done(crc_done),
    .o_ok(crc_ok)
  );

  always_ff @(posedge i_clk) begin
    if (iter_end) begin
      pend_tag_r <= head.tag;
      pend_iter_r <= head.iter;
      pend_max_r <= head.iter_max || stop_hit;
      pend_et_r <= head.early_term;
      pend_fail_r <= iter_fail;
      pend_stop_r <= stop_hit && !head.iter_max;
    end
  end

  // Verdict
  logic pass;
  logic finish;

  assign pass = !pend_fail_r && crc_ok;
  assign finish = crc_done && ((pend_et_r && pass) || pend_max_r);
  assign o_flush_valid = crc_done && pend_et_r && pass;
  assign o_flush_tag = pend_tag_r;
  assign o_iter_done = crc_done && !rst;

  // Result hand-off from the frozen snapshot
  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_RES,
    OUT_COLS
  } out_state_t;

  out_state_t out_state_r;
  logic out_tag_r;
  logic out_crc_ok_r;
  logic [ITER_CNT_W-1:0] out_iters_r;
  logic out_stop_r;
  logic [4:0] out_col_r;
  logic [4:0] out_num_cols;

  assign out_num_cols = i_blk_ctx[out_tag_r].bg2 ? 5'(BG2_INFO_COLS) : 5'(BG1_INFO_COLS);

  always_ff @(posedge i_clk) begin
    if (rst) begin
      out_state_r <= OUT_IDLE;
      out_col_r <= '0;
    end else begin
      case (out_state_r)
        OUT_IDLE: begin
          if (finish) out_state_r <= OUT_RES;
          out_col_r <= '0;
        end
        OUT_RES: begin
          if (i_dec_res_ready) out_state_r <= OUT_COLS;
        end
        default: begin
          if (i_dec_col_ready) begin
            out_col_r <= out_col_r + 1'b1;
            if (out_col_r == out_num_cols - 1'b1) out_state_r <= OUT_IDLE;
          end
        end
      endcase
    end
    if (finish) begin
      out_tag_r <= pend_tag_r;
      out_crc_ok_r <= crc_ok;
      out_iters_r <= pend_iter_r;
      out_stop_r <= pend_stop_r && !pass;
    end
  end

  // Hold the outputs low in the cycles of a reset
  assign o_dec_res_valid = (out_state_r == OUT_RES) && !rst;
  assign o_dec_res.ctx = i_blk_ctx[out_tag_r];
  assign o_dec_res.crc_ok = out_crc_ok_r;
  assign o_dec_res.iters = out_iters_r;
  assign o_dec_res.budget_stop = out_stop_r;
  assign o_dec_col_valid = (out_state_r == OUT_COLS) && !rst;
  assign o_dec_col_data = (out_col_r < 5'(HD_COLS)) ? snap_r[out_col_r] : '0;
  assign o_dec_col_index = out_col_r;
  assign o_dec_col_last = (out_col_r == out_num_cols - 1'b1);

  // Block ownership of the snapshot
  always_ff @(posedge i_clk) begin
    if (rst) begin
      decided_r <= '0;
      handed_off_r <= '1;
    end else begin
      if (i_blk_start) begin
        decided_r[i_blk_start_tag] <= 1'b0;
        handed_off_r[i_blk_start_tag] <= 1'b0;
      end
      if (finish) decided_r[pend_tag_r] <= 1'b1;
      if (o_dec_col_valid && i_dec_col_ready && o_dec_col_last) handed_off_r[out_tag_r] <= 1'b1;
    end
  end

  assign o_handed_off = handed_off_r;
  assign o_busy = (count_r != '0) || crc_busy || (out_state_r != OUT_IDLE) || crc_done;

`ifndef SYNTHESIS
  // Tags of the layers that stay queued past this cycle
  logic [1:0] queued_tags;

  always_comb begin
    queued_tags = '0;
    for (int n = 0; n < int'(QUEUE_DEPTH); n++) begin
      logic [QUEUE_W-1:0] index;
      index = rptr_r + QUEUE_W'(n);
      if (((QUEUE_W + 1)'(n) < count_r) && !(retire && (n == 0))) queued_tags[queue_r[index].tag] = 1'b1;
    end
  end

  // A block start clears the flags of its tag only once the older block of that tag is handed
  // off and none of its layers is left in the queue
  a_start_free :
  assert property (@(posedge i_clk) disable iff (rst)
    i_blk_start |-> handed_off_r[i_blk_start_tag] && !queued_tags[i_blk_start_tag]);
  // The snapshot is complete before the CRC needs it again
  a_crc_free :
  assert property (@(posedge i_clk) disable iff (rst) iter_end |-> !crc_busy && !crc_done);
  // A new result never lands on one being handed off
  a_out_free :
  assert property (@(posedge i_clk) disable iff (rst) finish |-> (out_state_r == OUT_IDLE));
  // The queue never overflows and layers complete only once
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (rst) i_q_push |-> (count_r < (QUEUE_W + 1)'(QUEUE_DEPTH)));
  a_done_once :
  assert property (@(posedge i_clk) disable iff (rst)
    i_layer_done[0] && i_layer_done[1] |-> (i_layer_qidx[0] != i_layer_qidx[1]));
  // A block ends within its iteration bound
  a_iter_bound :
  assert property (@(posedge i_clk) disable iff (rst)
    crc_done |-> (pend_iter_r <= ITER_CNT_W'(i_blk_ctx[pend_tag_r].max_iter) +
                                 ITER_CNT_W'(i_blk_ctx[pend_tag_r].pre_iter)));
  a_max_ends :
  assert property (@(posedge i_clk) disable iff (rst) crc_done && pend_max_r |-> finish);
  // A budget stop is reported only for a block with budget_en, after min_iter iterations
  a_stop_budget_en :
  assert property (@(posedge i_clk) disable iff (rst)
    o_dec_res_valid && o_dec_res.budget_stop |-> o_dec_res.ctx.budget_en &&
                                               (o_dec_res.iters >= ITER_CNT_W'(o_dec_res.ctx.min_iter)));
  // Handshake stability
  a_res_stable :
  assert property (@(posedge i_clk) disable iff (rst)
    o_dec_res_valid && !i_dec_res_ready |=> o_dec_res_valid && $stable(
      o_dec_res
  ));
  // Snapshot reads stay inside the information columns
  a_out_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    (out_state_r == OUT_COLS) |-> (out_col_r < 5'(HD_COLS)));
  a_col_stable :
  assert property (@(posedge i_clk) disable iff (rst)
    o_dec_col_valid && !i_dec_col_ready |=> o_dec_col_valid && $stable(
      o_dec_col_data
  ) && $stable(
      o_dec_col_index
  ));
`endif

endmodule
