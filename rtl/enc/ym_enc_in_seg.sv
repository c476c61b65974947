// Transport-block and code-block CRC over payload beats

module ym_enc_in_seg
  import ym_pkg::*;
  import ym_enc_in_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Transport blocks and payload beats in read order
  input  logic i_job_valid,
  output logic o_job_ready,
  input  ym_enc_in_tb_t i_job,
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat,
  input  logic i_beat_err,

  // Transport blocks and beats toward the column stage, bytes past the payload zero
  output logic o_tb_valid,
  input  logic i_tb_ready,
  output ym_enc_in_tb_t o_tb,
  output logic o_win_valid,
  input  logic i_win_ready,
  output logic [AXI_DATA_W-1:0] o_win_data,

  // TB CRC per transport block and CRC24B of the payload part of each block, in order
  output logic o_tb_crc_valid,
  input  logic i_tb_crc_ready,
  output logic [CRC_MAX_W-1:0] o_tb_crc,
  output logic o_cb_crc_valid,
  input  logic i_cb_crc_ready,
  output logic [CRC_MAX_W-1:0] o_cb_crc,

  // Outcome per transport block
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done
);

  localparam int unsigned RES_DEPTH = 2;
  localparam int unsigned RES_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned TB_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 2;

  logic up;
  assign up = i_rst_n && !i_clr;

  // Current transport block and the position in it
  /* verilator lint_off UNUSEDSIGNAL */  // the lifting size serves the column stage
  ym_enc_in_tb_t job_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEATS_W-1:0] beat_r;
  logic [BEATS_W-1:0] last_beat_r;
  logic started_r;
  logic err_r;
  logic second_r;
  logic multi_r;
  logic [CB_IDX_W-1:0] blk_left_r;
  logic last_blk_r;
  logic [BYTE_POS_W-1:0] blk_start_r;
  logic [BYTE_POS_W-1:0] blk_end_r;
  logic [BEATS_W-1:0] blk_end_beat_r;
  logic [RES_W-1:0] tb_pend_r;
  logic [RES_W-1:0] cb_pend_r;

  // Engine inputs
  logic [AXI_DATA_W-1:0] data_r;
  logic win_valid_r;
  logic tbe_valid_r;
  logic tbe_first_r;
  logic tbe_last_r;
  logic [5:0] tbe_pad_r;
  logic tbe_sel_r;
  logic cbe_valid_r;
  logic cbe_first_r;
  logic cbe_last_r;
  logic [5:0] cbe_pad_r;
  logic [BEAT_BYTES-1:0] cbe_keep_r;

  logic [BYTE_POS_W-1:0] tb_bytes;
  logic [BYTE_POS_W-1:0] seg_bytes;
  logic [5:0] tb_tail;
  logic last_beat;
  logic [BYTE_POS_W-1:0] next_end;
  logic cb_first;
  logic cb_last;
  logic [5:0] cb_lo;
  logic [5:0] cb_end;
  logic need_second;
  logic [BEAT_BYTES-1:0] tb_keep;
  logic [BEAT_BYTES-1:0] cb_keep;
  logic tb_fifo_ready;
  logic tb_push;
  logic done_fifo_ready;
  logic go;
  logic first_pass;
  logic consume;
  logic tb_end;
  logic tb_crc_pop;
  logic cb_crc_pop;

  // Locate the beat in the transport block and in the current code block
  assign tb_bytes = BYTE_POS_W'(job_r.tbs >> 3);
  assign seg_bytes = BYTE_POS_W'(job_r.seg_bits >> 3);
  assign tb_tail = tb_bytes[5:0];
  assign last_beat = (beat_r == last_beat_r);
  assign cb_first = (beat_r == BEATS_W'(blk_start_r >> 6));
  assign cb_last = (beat_r == blk_end_beat_r);
  assign cb_lo = cb_first ? blk_start_r[5:0] : '0;
  assign cb_end = cb_last ? blk_end_r[5:0] : '0;

  // The last block's CRC covers its payload bits only, because the TB CRC is added later
  assign next_end = (blk_left_r == CB_IDX_W'(1)) ? tb_bytes : blk_end_r + seg_bytes;

  // A beat that ends one block and starts the next goes through the block CRC twice
  assign need_second = multi_r && cb_last && !last_blk_r && (blk_end_r[5:0] != '0);

  always_comb begin
    for (int b = 0; b < int'(BEAT_BYTES); b++) begin
      tb_keep[b] = !last_beat || (tb_tail == '0) || (6'(b) < tb_tail);
      cb_keep[b] = (6'(b) >= cb_lo) && ((cb_end == '0) || (6'(b) < cb_end));
    end
  end

  // Take the transport block and pass it on before its first beat
  assign tb_push = up && i_job_valid && !started_r && tb_fifo_ready;
  assign first_pass = !second_r;

  always_ff @(posedge i_clk) begin
    if (tb_push) job_r <= i_job;
  end

  assign go = up && started_r && i_beat_valid
              && (!first_pass || !win_valid_r || i_win_ready)
              && (!first_pass || !last_beat || (tb_pend_r < RES_W'(RES_DEPTH)))
              && (!(multi_r && cb_last) || (cb_pend_r < RES_W'(RES_DEPTH)))
              && (need_second || !last_beat || done_fifo_ready);
  assign consume = go && !need_second;
  assign tb_end = consume && last_beat;

  assign o_beat_ready = consume;
  assign o_job_ready = tb_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      beat_r <= '0;
      started_r <= 1'b0;
      err_r <= 1'b0;
      second_r <= 1'b0;
    end else begin
      started_r <= !tb_end && (started_r || tb_push);
      if (go) second_r <= need_second;
      if (consume) begin
        beat_r <= last_beat ? '0 : beat_r + 1'b1;
        err_r <= !last_beat && (err_r || i_beat_err);
      end
    end
  end

  // Keep the byte range of the current block and the beat of its end ahead of use
  always_ff @(posedge i_clk) begin
    if (tb_push) begin
      last_beat_r <= i_job.beats - 1'b1;
      multi_r <= (i_job.num_cb > CB_IDX_W'(1));
      blk_left_r <= i_job.num_cb - 1'b1;
      last_blk_r <= (i_job.num_cb == CB_IDX_W'(1));
      blk_start_r <= '0;
      blk_end_r <= BYTE_POS_W'(i_job.seg_bits >> 3);
      blk_end_beat_r <= BEATS_W'((BYTE_POS_W'(i_job.seg_bits >> 3) - 1'b1) >> 6);
    end else if (go && multi_r && cb_last && !last_blk_r) begin
      blk_left_r <= blk_left_r - 1'b1;
      last_blk_r <= (blk_left_r == CB_IDX_W'(1));
      blk_start_r <= blk_end_r;
      blk_end_r <= next_end;
      blk_end_beat_r <= BEATS_W'((next_end - 1'b1) >> 6);
    end
  end

  // Register the beat and the pass for the engines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      win_valid_r <= 1'b0;
      tbe_valid_r <= 1'b0;
      cbe_valid_r <= 1'b0;
    end else begin
      if (go && first_pass) win_valid_r <= 1'b1;
      else if (i_win_ready) win_valid_r <= 1'b0;
      tbe_valid_r <= go && first_pass;
      cbe_valid_r <= go && multi_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go && first_pass) begin
      data_r <= i_beat & byte_mask_bits(tb_keep);
      tbe_first_r <= (beat_r == '0);
      tbe_last_r <= last_beat;
      tbe_pad_r <= 6'd0 - tb_tail;
      tbe_sel_r <= job_r.crc24;
    end
    if (go) begin
      cbe_first_r <= cb_first;
      cbe_last_r <= cb_last;
      cbe_pad_r <= 6'd0 - cb_end;
      cbe_keep_r <= cb_keep;
    end
  end

  assign o_win_valid = win_valid_r;
  assign o_win_data = data_r;

  // Transport-block CRC, both generators, chosen when the result leaves
  logic crc24a_valid;
  logic [23:0] crc24a;
  logic crc16_valid;
  logic [15:0] crc16;
  logic crc24b_valid;
  logic [23:0] crc24b;
  logic sel_p1_r;
  logic sel_p2_r;

  ym_enc_in_crc #(
    .WIDTH(24),
    .POLY(CRC24A_POLY)
  ) u_crc24a (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(tbe_valid_r),
    .i_first(tbe_first_r),
    .i_last(tbe_last_r),
    .i_data(data_r),
    .i_pad(tbe_pad_r),
    .o_valid(crc24a_valid),
    .o_crc(crc24a)
  );

  ym_enc_in_crc #(
    .WIDTH(16),
    .POLY(CRC16_POLY)
  ) u_crc16 (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(tbe_valid_r),
    .i_first(tbe_first_r),
    .i_last(tbe_last_r),
    .i_data(data_r),
    .i_pad(tbe_pad_r),
    .o_valid(crc16_valid),
    .o_crc(crc16)
  );

  always_ff @(posedge i_clk) begin
    sel_p1_r <= tbe_sel_r;
    sel_p2_r <= sel_p1_r;
  end

  // Code-block CRC over the bytes of the block in this beat
  ym_enc_in_crc #(
    .WIDTH(24),
    .POLY(CRC24B_POLY)
  ) u_crc24b (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(cbe_valid_r),
    .i_first(cbe_first_r),
    .i_last(cbe_last_r),
    .i_data(data_r & byte_mask_bits(cbe_keep_r)),
    .i_pad(cbe_pad_r),
    .o_valid(crc24b_valid),
    .o_crc(crc24b)
  );

  // Results, with room reserved when the last beat of a message enters its engine
  logic tb_res_ready;
  logic cb_res_ready;
  logic [$clog2(RES_DEPTH+1)-1:0] tb_res_count;
  logic [$clog2(RES_DEPTH+1)-1:0] cb_res_count;

  ym_fifo #(
    .WIDTH(CRC_MAX_W),
    .DEPTH(RES_DEPTH)
  ) u_tb_crc_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(crc24a_valid),
    .o_ready(tb_res_ready),
    .i_data(sel_p2_r ? crc24a : CRC_MAX_W'(crc16)),
    .o_valid(o_tb_crc_valid),
    .i_ready(i_tb_crc_ready),
    .o_data(o_tb_crc),
    .o_count(tb_res_count)
  );

  ym_fifo #(
    .WIDTH(CRC_MAX_W),
    .DEPTH(RES_DEPTH)
  ) u_cb_crc_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(crc24b_valid),
    .o_ready(cb_res_ready),
    .i_data(crc24b),
    .o_valid(o_cb_crc_valid),
    .i_ready(i_cb_crc_ready),
    .o_data(o_cb_crc),
    .o_count(cb_res_count)
  );

  assign tb_crc_pop = o_tb_crc_valid && i_tb_crc_ready;
  assign cb_crc_pop = o_cb_crc_valid && i_cb_crc_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      tb_pend_r <= '0;
      cb_pend_r <= '0;
    end else begin
      tb_pend_r <= tb_pend_r + RES_W'(go && first_pass && last_beat) - RES_W'(tb_crc_pop);
      cb_pend_r <= cb_pend_r + RES_W'(go && multi_r && cb_last) - RES_W'(cb_crc_pop);
    end
  end

  // Transport blocks toward the column stage, and outcomes
  logic [$clog2(TB_DEPTH+1)-1:0] tb_count;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;
  ym_tb_done_t done_new;

  ym_fifo #(
    .WIDTH($bits(ym_enc_in_tb_t)),
    .DEPTH(TB_DEPTH)
  ) u_tb_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(tb_push),
    .o_ready(tb_fifo_ready),
    .i_data(i_job),
    .o_valid(o_tb_valid),
    .i_ready(i_tb_ready),
    .o_data(o_tb),
    .o_count(tb_count)
  );

  always_comb begin
    done_new.tag = job_r.tag;
    done_new.err = err_r || i_beat_err;
    done_new.tb_crc_ok = 1'b0;
  end

  ym_fifo #(
    .WIDTH($bits(ym_tb_done_t)),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(tb_end),
    .o_ready(done_fifo_ready),
    .i_data(done_new),
    .o_valid(o_done_valid),
    .i_ready(i_done_ready),
    .o_data(o_done),
    .o_count(done_count)
  );

`ifndef SYNTHESIS
  a_win_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_win_valid && !i_win_ready && !i_clr |=> o_win_valid && $stable(
      o_win_data
  ));
  a_tb_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) crc24a_valid |-> tb_res_ready && crc16_valid);
  a_cb_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) crc24b_valid |-> cb_res_ready);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tb_pend_r <= RES_W'(RES_DEPTH)) && (cb_pend_r <= RES_W'(RES_DEPTH))
      && (tb_res_count <= tb_pend_r) && (cb_res_count <= cb_pend_r));
  a_second_within_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) go && second_r |-> !cb_last);
  a_block_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    go && multi_r |-> (blk_start_r < blk_end_r) && (beat_r >= BEATS_W'(blk_start_r >> 6))
      && (blk_end_beat_r == BEATS_W'((blk_end_r - 1'b1) >> 6)));
  a_last_block_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    started_r && multi_r && last_blk_r |-> blk_end_r == tb_bytes);
  a_tb_ends_last_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    tb_end && multi_r |-> last_blk_r && cb_last);
  a_single_block_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    started_r && !multi_r |-> 32'(job_r.seg_bits) == 32'(job_r.tbs) + (job_r.crc24 ? 24 : 16));
  a_byte_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    started_r |-> (job_r.tbs[2:0] == '0) && (job_r.seg_bits[2:0] == '0));
  a_fifo_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(tb_count) <= TB_DEPTH) && (32'(done_count) <= DONE_DEPTH));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_win_valid && !o_tb_valid && !o_done_valid);
`endif

endmodule
