// Information columns of each code block

module ym_enc_in_col
  import ym_pkg::*;
  import ym_enc_in_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Transport blocks and their beats, bytes past the payload zero
  input  logic i_tb_valid,
  output logic o_tb_ready,
  input  ym_enc_in_tb_t i_tb,
  input  logic i_win_valid,
  output logic o_win_ready,
  input  logic [AXI_DATA_W-1:0] i_win_data,

  // Parity in block order
  input  logic i_tb_crc_valid,
  output logic o_tb_crc_ready,
  input  logic [CRC_MAX_W-1:0] i_tb_crc,
  input  logic i_cb_crc_valid,
  output logic o_cb_crc_ready,
  input  logic [CRC_MAX_W-1:0] i_cb_crc,

  // Block contexts in order
  input  logic i_cb_valid,
  output logic o_cb_ready,
  input  ym_enc_cb_t i_cb,

  // Information buffer write port
  output logic o_info_we,
  output logic o_info_side,
  output logic [4:0] o_info_col,
  output logic [Z_MAX-1:0] o_info_data,

  // Complete sides and their release
  output logic o_blk_valid,
  input  logic i_blk_ready,
  output ym_enc_cb_t o_blk,
  output logic o_blk_side,
  input  logic i_info_release,
  input  logic i_info_release_side
);

  localparam int unsigned REM_W = KP_W + 2;
  localparam int unsigned OFF_W = 9;
  localparam int unsigned CNT_W = 10;
  localparam int unsigned TAIL_SHIFT_W = 10;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam logic signed [REM_W-1:0] TAIL_SPAN = REM_W'(TAIL_W);
  localparam logic signed [REM_W-1:0] LANES = REM_W'(Z_MAX);
  localparam logic [CRC_MAX_W-1:0][FEED_W-1:0] FIX_MASK = crc_feed_masks(CRC24B_POLY, 24, 24);

  typedef enum logic [1:0] {
    SIDE_FREE,
    SIDE_FILL,
    SIDE_HELD
  } side_state_e;

  logic up;
  assign up = i_rst_n && !i_clr;

  side_state_e side_state_r[2];
  logic next_side_r;

  // Current transport block
  ym_enc_in_tb_t tb_r;
  logic tb_valid_r;
  logic tb_take;

  // Block and column walk
  logic active_r;
  logic [4:0] col_r;
  logic [BIT_POS_W-1:0] pos_r;
  logic signed [REM_W-1:0] rem_r;
  logic [CB_IDX_W-1:0] blk_r;
  logic [BIT_POS_W-1:0] base_r;
  logic last_blk_r;
  logic [5:0] tail_len_r;
  logic tail_ready_r;
  logic [TAIL_W-1:0] tail_r;
  logic side_r;
  ym_enc_cb_t ctx_r;
  logic blk_pend_r;
  logic blk_valid_r;

  // Column window: e0 holds beat w of the transport block, e1 beat w + 1
  logic [AXI_DATA_W-1:0] e0_r;
  logic [AXI_DATA_W-1:0] e1_r;
  logic e0_valid_r;
  logic e1_valid_r;
  logic [BEATS_W-1:0] w_r;
  logic [BEATS_W-1:0] loaded_r;

  logic multi;
  logic [4:0] last_col;
  logic start;
  logic blk_last_now;
  logic [BIT_POS_W-1:0] start_payload;
  logic [5:0] start_tail_len;
  logic signed [REM_W-1:0] zc_signed;
  logic signed [REM_W-1:0] tail_len_signed;
  logic signed [REM_W-1:0] rem_next;
  logic signed [REM_W-1:0] tail_len_next;
  logic [CNT_W-1:0] take_r;
  logic tail_touch_r;
  logic [TAIL_SHIFT_W-1:0] tail_shift_r;
  logic has_payload;
  logic [CNT_W-1:0] reach;
  logic need_hi;
  logic final_col;
  logic emit;
  logic pop;
  logic push;
  logic tb_last_col;
  logic tail_load;
  logic need_cb_crc;
  logic need_tb_crc;

  // Take the next transport block once the last column of the current one is written
  assign o_tb_ready = up && !tb_valid_r;
  assign tb_take = i_tb_valid && o_tb_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      tb_valid_r <= 1'b0;
    end else if (tb_take) begin
      tb_valid_r <= 1'b1;
    end else if (emit && tb_last_col) begin
      tb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tb_take) tb_r <= i_tb;
  end

  assign multi = (tb_r.num_cb > CB_IDX_W'(1));
  assign last_col = tb_r.bg2 ? 5'(BG2_INFO_COLS - 1) : 5'(BG1_INFO_COLS - 1);
  assign zc_signed = REM_W'(tb_r.zc);
  assign tail_len_signed = REM_W'(tail_len_r);

  // Start a block on the next side once that side is free
  assign o_cb_ready = up && !active_r && tb_valid_r && (side_state_r[next_side_r] == SIDE_FREE);
  assign start = o_cb_ready && i_cb_valid;

  // The last block carries the TB CRC ahead of its own, so its payload from the stream ends at A
  assign blk_last_now = (blk_r == tb_r.num_cb - 1'b1);
  assign start_payload = blk_last_now ? (BIT_POS_W'(tb_r.tbs) - base_r) : BIT_POS_W'(tb_r.seg_bits);
  assign start_tail_len = (blk_last_now ? (tb_r.crc24 ? 6'd24 : 6'd16) : 6'd0)
                        + (multi ? 6'(CB_CRC_BITS) : 6'd0);

  // Lanes of the next column: payload up to rem, then the tail, found a column ahead
  assign rem_next = start ? REM_W'(start_payload) : (rem_r - zc_signed);
  assign tail_len_next = start ? REM_W'(start_tail_len) : tail_len_signed;

  always_ff @(posedge i_clk) begin
    if (start || emit) begin
      if (rem_next <= 0) take_r <= '0;
      else if (rem_next >= zc_signed) take_r <= CNT_W'(tb_r.zc);
      else take_r <= CNT_W'(rem_next);
      tail_touch_r <= (rem_next < zc_signed) && ((rem_next + tail_len_next) > 0);
      tail_shift_r <= TAIL_SHIFT_W'(rem_next + TAIL_SPAN);
    end
  end

  // Wait for the next beat too unless the low one is the last of the transport block
  assign has_payload = (take_r != '0);
  assign reach = CNT_W'(pos_r[OFF_W-1:0]) + take_r;
  assign need_hi = has_payload && (w_r + 1'b1 != tb_r.beats);
  assign final_col = (col_r == last_col);
  assign tb_last_col = final_col && last_blk_r;

  assign emit = up && active_r
                && (!has_payload || e0_valid_r) && (!need_hi || e1_valid_r)
                && (!tail_touch_r || tail_ready_r)
                && (!final_col || (!blk_pend_r && !blk_valid_r));

  // Drop the low beat once the column has used its last bit
  assign pop = emit && has_payload && (reach >= CNT_W'(AXI_DATA_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      active_r <= 1'b0;
      col_r <= '0;
      blk_r <= '0;
      base_r <= '0;
      tail_ready_r <= 1'b0;
      next_side_r <= 1'b0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        col_r <= '0;
        tail_ready_r <= 1'b0;
        next_side_r <= !next_side_r;
      end
      if (tail_load) tail_ready_r <= 1'b1;
      if (emit) begin
        col_r <= col_r + 1'b1;
        if (final_col) begin
          active_r <= 1'b0;
          blk_r <= last_blk_r ? '0 : blk_r + 1'b1;
          base_r <= last_blk_r ? '0 : base_r + BIT_POS_W'(tb_r.seg_bits);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      pos_r <= base_r;
      rem_r <= REM_W'(start_payload);
      last_blk_r <= blk_last_now;
      tail_len_r <= start_tail_len;
      side_r <= next_side_r;
      ctx_r <= i_cb;
    end else if (emit) begin
      pos_r <= pos_r + BIT_POS_W'(tb_r.zc);
      rem_r <= rem_r - zc_signed;
    end
  end

  // Parity bits after the payload, first bit sent at the top
  assign need_cb_crc = multi;
  assign need_tb_crc = last_blk_r;
  assign tail_load = up && active_r && !tail_ready_r
                     && (!need_cb_crc || i_cb_crc_valid) && (!need_tb_crc || i_tb_crc_valid);
  assign o_cb_crc_ready = tail_load && need_cb_crc;
  assign o_tb_crc_ready = tail_load && need_tb_crc;

  // Add the TB CRC to the last block's CRC24B, which covered the payload part only. A segmented
  // transport block is longer than 3824 bits, so its TB CRC is always CRC24A.
  function automatic logic [23:0] fix_crc(input logic [23:0] crc, input logic [23:0] parity);
    logic [FEED_W-1:0] feed;
    logic [23:0] fixed;
    feed = '0;
    feed[CRC_MAX_W-1:0] = crc;
    for (int i = 0; i < 24; i++) feed[CRC_MAX_W+i] = parity[23-i];
    for (int k = 0; k < 24; k++) fixed[k] = ^(FIX_MASK[k] & feed);
    return fixed;
  endfunction

  logic [TAIL_W-1:0] tail_first;

  always_comb begin
    if (!last_blk_r) begin
      tail_first = {i_cb_crc, 24'd0};
    end else if (!multi) begin
      tail_first = tb_r.crc24 ? {i_tb_crc, 24'd0} : {i_tb_crc[15:0], 32'd0};
    end else begin
      tail_first = {i_tb_crc, fix_crc(i_cb_crc, i_tb_crc)};
    end
  end

  // Keep the tail with its first bit at bit 0
  always_ff @(posedge i_clk) begin
    if (tail_load) begin
      for (int t = 0; t < int'(TAIL_W); t++) tail_r[t] <= tail_first[TAIL_W-1-t];
    end
  end

  // Window of two beats, refilled in order within the transport block
  assign o_win_ready = up && tb_valid_r && !e1_valid_r && (loaded_r < tb_r.beats);
  assign push = i_win_valid && o_win_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      e0_valid_r <= 1'b0;
      e1_valid_r <= 1'b0;
      w_r <= '0;
      loaded_r <= '0;
    end else if (emit && tb_last_col) begin
      e0_valid_r <= 1'b0;
      e1_valid_r <= 1'b0;
      w_r <= '0;
      loaded_r <= '0;
    end else begin
      if (push) loaded_r <= loaded_r + 1'b1;
      if (pop) begin
        w_r <= w_r + 1'b1;
        e0_valid_r <= e1_valid_r || push;
        e1_valid_r <= e1_valid_r && push;
      end else if (push) begin
        e0_valid_r <= 1'b1;
        e1_valid_r <= e0_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      e0_r <= e1_valid_r ? e1_r : i_win_data;
      if (push) e1_r <= i_win_data;
    end else if (push) begin
      if (e0_valid_r) e1_r <= i_win_data;
      else e0_r <= i_win_data;
    end
  end

  // Column lanes: payload from the window, then the tail, then zero fillers
  logic [2*AXI_DATA_W-1:0] window;
  logic [Z_MAX-1:0] window_lanes;
  logic [Z_MAX-1:0] payload_mask;
  logic [Z_MAX-1:0] zc_mask;
  logic [Z_MAX-1:0] tail_lanes;
  logic [Z_MAX-1:0] column;

  assign window = {e1_r, e0_r};
  assign window_lanes = Z_MAX'(window >> pos_r[OFF_W-1:0]);

  // Place tail bit t on lane rem + t; the shift is offset by the tail width to stay positive
  assign tail_lanes = Z_MAX'(((Z_MAX + TAIL_W)'(tail_r) << tail_shift_r) >> TAIL_W);

  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) begin
      payload_mask[l] = (CNT_W'(l) < take_r);
      zc_mask[l] = (ZC_W'(l) < tb_r.zc);
    end
  end

  assign column = (window_lanes & payload_mask) | (tail_touch_r ? (tail_lanes & zc_mask) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      o_info_we <= 1'b0;
    end else begin
      o_info_we <= emit;
    end
    if (emit) begin
      o_info_side <= side_r;
      o_info_col <= col_r;
      o_info_data <= column;
    end
  end

  // Hand the side over in the cycle after its last column write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      blk_pend_r <= 1'b0;
      blk_valid_r <= 1'b0;
    end else begin
      blk_pend_r <= emit && final_col;
      if (blk_pend_r) blk_valid_r <= 1'b1;
      else if (i_blk_ready) blk_valid_r <= 1'b0;
    end
    if (emit && final_col) begin
      o_blk <= ctx_r;
      o_blk_side <= side_r;
    end
  end

  assign o_blk_valid = blk_valid_r;

  // Ownership of the two sides
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      side_state_r[0] <= SIDE_FREE;
      side_state_r[1] <= SIDE_FREE;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (start && (next_side_r == 1'(s))) side_state_r[s] <= SIDE_FILL;
        if (o_blk_valid && i_blk_ready && (o_blk_side == 1'(s))) side_state_r[s] <= SIDE_HELD;
        if (i_info_release && (i_info_release_side == 1'(s))) side_state_r[s] <= SIDE_FREE;
      end
    end
  end

`ifndef SYNTHESIS
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_blk_valid && !i_blk_ready && !i_clr |=> o_blk_valid && $stable(
      o_blk
  ) && $stable(
      o_blk_side
  ));
  a_write_owned_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_info_we |-> side_state_r[o_info_side] == SIDE_FILL);
  a_write_column_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_info_we |-> o_info_col <= 5'(BG1_INFO_COLS - 1));
  a_hand_over_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_blk_valid |-> side_state_r[o_blk_side] == SIDE_FILL);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_info_release |-> side_state_r[i_info_release_side] == SIDE_HELD);
  a_window_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    emit && has_payload |-> (BEATS_W'(pos_r >> OFF_W) == w_r) && (w_r < loaded_r));
  a_tail_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) emit && tail_touch_r |-> tail_ready_r);
  a_tail_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    active_r && tail_touch_r |-> (rem_r > -TAIL_SPAN) && (rem_r < LANES));
  a_lanes_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    active_r |-> (has_payload == (rem_r > 0)) && (tail_shift_r == TAIL_SHIFT_W'(rem_r + TAIL_SPAN)));
  a_high_beat_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    emit && has_payload && (reach > CNT_W'(AXI_DATA_W)) |-> need_hi);
  a_tb_beats_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    emit && tb_last_col |-> loaded_r == tb_r.beats);
  a_payload_before_fillers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    start |-> 32'(start_payload) + 32'(start_tail_len) <= 32'(last_col + 1) * 32'(tb_r.zc));
  a_context_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    start |-> (i_cb.tag == tb_r.tag) && (i_cb.cb_idx == blk_r) && (i_cb.num_cb == tb_r.num_cb)
      && (i_cb.zc == tb_r.zc) && (i_cb.bg2 == tb_r.bg2) && (i_cb.cb_last == blk_last_now));
  a_segmented_crc24 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) tb_valid_r && multi |-> tb_r.crc24);
  a_zc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    tb_valid_r |-> (tb_r.zc != '0) && (32'(tb_r.zc) <= Z_MAX));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_info_we && !o_blk_valid);
`endif

endmodule
