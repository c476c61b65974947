// HARQ soft combining

module ym_harq_comb
  import ym_pkg::*;
#(
  parameter int unsigned MAP_RAM_DEPTH = 128
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Transport block to combine
  input  logic i_start,
  input  logic i_slot,
  input  logic i_harq_en,
  input  logic i_compand,
  input  logic i_bg2,
  input  logic [CB_IDX_W-1:0] i_num_cb,
  input  logic [WSEL_W:0] i_col_words,
  input  logic [2:0] i_col_beats,
  input  logic [8:0] i_blk_beats,
  input  logic [3:0] i_base_lo,
  input  logic [15:0] i_first_off,
  output logic o_done,

  // Drain of the soft buffer
  input  logic i_drain_blk_valid,
  output logic o_drain_blk_ready,
  input  ym_blk_t i_drain_blk,
  input  logic i_drain_word_valid,
  output logic o_drain_word_ready,
  input  ym_word_t i_drain_word,

  // Stored maps and stored beats
  input  logic i_map_valid,
  output logic o_map_ready,
  input  logic [CB_COLS-1:0] i_map,
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat,

  // Combined block toward the channel buffer
  output logic o_ch_blk_valid,
  input  logic i_ch_blk_ready,
  output ym_blk_t o_ch_blk,
  output logic o_ch_word_valid,
  input  logic i_ch_word_ready,
  output ym_word_t o_ch_word,

  // Written columns toward the packer
  output logic o_wr_valid,
  input  logic i_wr_ready,
  output logic [WORD_W-1:0] o_wr_data,
  output logic [15:0] o_wr_blk_off,
  output logic [3:0] o_wr_base_lo,
  output logic [9:0] o_wr_col_off,
  output logic o_wr_col_last,
  output logic o_wr_run_end,
  output logic o_wr_compand,
  output logic [2:0] o_wr_col_beats,
  output logic o_wr_slot,
  output logic o_wr_marker,

  // New stored maps, four blocks to a RAM word
  output logic o_nm_we,
  output logic [$clog2(MAP_RAM_DEPTH)-1:0] o_nm_waddr,
  output logic [4*CB_COLS-1:0] o_nm_wdata
);

  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);
  localparam int unsigned WR_W = WORD_W + 16 + 4 + 10 + 8;

  typedef enum logic [1:0] {
    CB_IDLE,
    CB_BLOCK,
    CB_COLUMNS,
    CB_END
  } comb_state_e;

  comb_state_e state_r;
  logic slot_r;
  logic harq_en_r;
  logic compand_r;
  logic [CB_IDX_W-1:0] num_cb_r;
  logic [WSEL_W:0] col_words_r;
  logic [2:0] col_beats_r;
  logic [8:0] blk_beats_r;
  logic [CB_COLS-1:0] kernel_mask_r;
  logic [CB_IDX_W-1:0] blk_r;
  logic [15:0] blk_off_r;
  logic [3:0] base_lo_r;
  logic [CB_COLS-1:0] rem_r;
  logic [COL_W-1:0] col_r;
  logic need_new_r;
  logic need_st_r;
  logic rx_col_r;
  logic [CB_COLS-1:0] drained_r;
  logic [CB_COLS-1:0] stored_r;
  logic [CB_COLS-1:0] rx_r;
  logic [WSEL_W-1:0] word_r;
  logic [4*CB_COLS-1:0] nm_acc_r;
  logic ch_blk_valid_r;
  ym_blk_t ch_blk_r;

  logic blk_take;
  logic blk_last;
  logic [CB_COLS-1:0] stored_in;
  logic [CB_COLS-1:0] union_in;
  logic [COL_W-1:0] next_col;
  logic [CB_COLS-1:0] next_onehot;
  logic last_col;
  logic last_word;
  logic need_wr;
  logic fire;
  logic ch_ready;
  logic wr_ready;
  logic st_valid;
  logic [WORD_W-1:0] st_word;
  logic [WORD_W-1:0] new_word;
  logic [WORD_W-1:0] sum_word;
  logic [4*CB_COLS-1:0] nm_next;

  // Kernel columns that the drain always carries
  function automatic logic [CB_COLS-1:0] kernel_mask(input logic bg2);
    logic [CB_COLS-1:0] mask;
    for (int c = 0; c < CB_COLS; c++) begin
      mask[c] = bg2 ? (c < KERNEL_COLS - 14) : (c < KERNEL_COLS - 2);
    end
    return mask;
  endfunction

  assign blk_last = (blk_r == num_cb_r - 1'b1);
  assign stored_in = harq_en_r ? i_map : '0;
  assign union_in = i_drain_blk.rx_map | stored_in;
  assign blk_take = (state_r == CB_BLOCK) && i_drain_blk_valid && !ch_blk_valid_r
                    && (i_map_valid || !harq_en_r);
  assign o_drain_blk_ready = blk_take;
  assign o_map_ready = blk_take && harq_en_r;

  // Look ahead to the lowest column after the current one
  // The current column and its needs are registers, so that the column search
  // stays off the handshake and the unpack shift behind it.
  always_comb begin
    next_col = '0;
    for (int c = CB_COLS - 1; c >= 0; c--) begin
      if (rem_r[c]) next_col = COL_W'(c);
    end
    next_onehot = '0;
    next_onehot[next_col] = 1'b1;
  end

  assign last_col = (rem_r == '0);
  assign last_word = ({1'b0, word_r} == col_words_r - 1'b1);
  // Column maps widened to the index range, so every index is in bounds
  localparam int unsigned COL_SPAN = 1 << COL_W;
  logic [COL_SPAN-1:0] drained_span;
  logic [COL_SPAN-1:0] stored_span;
  logic [COL_SPAN-1:0] rx_span;

  assign drained_span = COL_SPAN'(drained_r);
  assign stored_span = COL_SPAN'(stored_r);
  assign rx_span = COL_SPAN'(rx_r);
  assign need_wr = rx_col_r && harq_en_r;

  assign fire = (state_r == CB_COLUMNS)
                && (!need_new_r || i_drain_word_valid)
                && (!need_st_r || st_valid)
                && ch_ready
                && (!need_wr || wr_ready);
  assign o_drain_word_ready = fire && need_new_r;

  // Stored words, unpacked when the buffer is companded
  ym_harq_unpack u_unpack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_compand(compand_r),
    .i_col_beats(col_beats_r),
    .i_active((state_r == CB_COLUMNS) && need_st_r),
    .i_take(fire && need_st_r),
    .i_take_last(last_word),
    .i_beat_valid(i_beat_valid),
    .o_beat_ready(o_beat_ready),
    .i_beat(i_beat),
    .o_word_valid(st_valid),
    .o_word(st_word)
  );

  // Combine with saturation
  assign new_word = need_new_r ? i_drain_word.data : '0;
  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      sum_word[l*LLR_W+:LLR_W] = sat_llr(
          16'($signed(need_st_r ? st_word[l*LLR_W+:LLR_W] : 8'd0)) + 16'($signed(new_word[l*LLR_W+:LLR_W])));
    end
  end

  // Block and column sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      state_r <= CB_IDLE;
      blk_r <= '0;
      word_r <= '0;
      rem_r <= '0;
    end else begin
      case (state_r)
        CB_IDLE: begin
          if (i_start) begin
            blk_r <= '0;
            state_r <= CB_BLOCK;
          end
        end
        CB_BLOCK: begin
          if (blk_take) begin
            rem_r <= (union_in | kernel_mask_r) & ~CB_COLS'(1);
            word_r <= '0;
            state_r <= CB_COLUMNS;
          end
        end
        CB_COLUMNS: begin
          if (fire) begin
            if (last_word) begin
              word_r <= '0;
              rem_r <= rem_r & ~next_onehot;
              if (last_col) begin
                blk_r <= blk_r + 1'b1;
                state_r <= blk_last ? (harq_en_r ? CB_END : CB_IDLE) : CB_BLOCK;
              end
            end else begin
              word_r <= word_r + 1'b1;
            end
          end
        end
        CB_END: begin
          if (wr_ready) state_r <= CB_IDLE;
        end
        default: state_r <= CB_IDLE;
      endcase
    end
  end

  // Step to the next column and its needs
  // Column 0 is a kernel column of both graphs, so every block starts there.
  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      col_r <= '0;
      need_new_r <= 1'b1;
      need_st_r <= stored_in[0];
      rx_col_r <= i_drain_blk.rx_map[0];
    end else if ((state_r == CB_COLUMNS) && fire && last_word) begin
      col_r <= next_col;
      need_new_r <= drained_span[next_col];
      need_st_r <= stored_span[next_col];
      rx_col_r <= rx_span[next_col];
    end
  end

  assign o_done = ((state_r == CB_END) && wr_ready)
                  || ((state_r == CB_COLUMNS) && fire && last_word && last_col && blk_last
                      && !harq_en_r);

  // Parameters and per-block maps
  always_ff @(posedge i_clk) begin
    if (state_r == CB_IDLE && i_start) begin
      slot_r <= i_slot;
      harq_en_r <= i_harq_en;
      compand_r <= i_compand;
      num_cb_r <= i_num_cb;
      col_words_r <= i_col_words;
      col_beats_r <= i_col_beats;
      blk_beats_r <= i_blk_beats;
      kernel_mask_r <= kernel_mask(i_bg2);
      blk_off_r <= i_first_off;
      base_lo_r <= i_base_lo;
    end
    if (blk_take) begin
      drained_r <= i_drain_blk.rx_map | kernel_mask_r;
      stored_r <= stored_in;
      rx_r <= i_drain_blk.rx_map;
    end
    if (fire && last_word && last_col) begin
      blk_off_r <= blk_off_r + 16'(blk_beats_r);
    end
  end

  // Block header toward the channel buffer, with the merged column map
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      ch_blk_valid_r <= 1'b0;
    end else if (blk_take) begin
      ch_blk_valid_r <= 1'b1;
    end else if (i_ch_blk_ready) begin
      ch_blk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blk_take) begin
      ch_blk_r <= i_drain_blk;
      ch_blk_r.rx_map <= union_in;
    end
  end

  assign o_ch_blk_valid = ch_blk_valid_r;
  assign o_ch_blk = ch_blk_r;

  // Collect new maps and write each group of four
  always_comb begin
    nm_next = (blk_r[1:0] == 2'd0) ? '0 : nm_acc_r;
    nm_next[blk_r[1:0]*CB_COLS+:CB_COLS] = union_in;
  end

  always_ff @(posedge i_clk) begin
    if (blk_take) nm_acc_r <= nm_next;
  end

  assign o_nm_we = blk_take && harq_en_r && ((blk_r[1:0] == 2'd3) || blk_last);
  assign o_nm_waddr = MAP_AW'({slot_r, blk_r[CB_IDX_W-1:2]});
  assign o_nm_wdata = nm_next;

  // Combined word toward the channel buffer
  ym_word_t ch_word;

  always_comb begin
    ch_word.data = sum_word;
    ch_word.col = col_r;
    ch_word.word = word_r;
    ch_word.col_last = last_word;
    ch_word.blk_last = last_word && last_col;
  end

  ym_skid #(
    .WIDTH($bits(ym_word_t))
  ) u_ch_word_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(fire),
    .o_ready(ch_ready),
    .i_data(ch_word),
    .o_valid(o_ch_word_valid),
    .i_ready(i_ch_word_ready),
    .o_data(o_ch_word)
  );

  // Written word toward the packer, or the end marker of the transport block
  logic [9:0] col_off;
  logic run_end;
  logic wr_push;
  logic [WR_W-1:0] wr_in;
  logic [WR_W-1:0] wr_out;

  assign col_off = 10'(col_r) * 10'(col_beats_r);
  assign run_end = !rx_span[col_r + 1'b1];
  assign wr_push = (fire && need_wr) || (state_r == CB_END);
  assign wr_in = {sum_word, blk_off_r, base_lo_r, col_off, last_word, run_end, compand_r,
                  col_beats_r, slot_r, state_r == CB_END};

  ym_skid #(
    .WIDTH(WR_W)
  ) u_wr_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(wr_push),
    .o_ready(wr_ready),
    .i_data(wr_in),
    .o_valid(o_wr_valid),
    .i_ready(i_wr_ready),
    .o_data(wr_out)
  );

  assign {o_wr_data, o_wr_blk_off, o_wr_base_lo, o_wr_col_off, o_wr_col_last, o_wr_run_end,
          o_wr_compand, o_wr_col_beats, o_wr_slot, o_wr_marker} = wr_out;

`ifndef SYNTHESIS
  a_drain_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_drain_word_ready && !i_clr
      |-> (i_drain_word.col == col_r) && (i_drain_word.word == word_r)
          && (i_drain_word.col_last == last_word));
  a_drain_blk_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_drain_word_ready && i_drain_word.blk_last && !i_clr
      |-> ((rem_r & drained_r) == '0));
  a_blk_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    blk_take && !i_clr
      |-> (i_drain_blk.ctx.num_cb == num_cb_r) && (i_drain_blk.ctx.cb_idx == blk_r));
  a_ch_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_ch_blk_valid && !i_ch_blk_ready && !i_clr |=> o_ch_blk_valid && $stable(
      o_ch_blk
  ));
  a_kernel_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) blk_take && !i_clr |-> kernel_mask_r[0]);
  a_cols_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    (state_r == CB_COLUMNS) && !i_clr |-> (COL_SPAN'(rem_r) & ((COL_SPAN'(2) << col_r) - 1'b1)) == '0);
`endif

endmodule
