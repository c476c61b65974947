// Rate recovery into the soft buffer

module ym_rrec
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Code-block contexts
  input  logic i_cb_rrec_valid,
  output logic o_cb_rrec_ready,
  input  ym_cb_ctx_t i_cb_rrec,

  // Row segments
  input  logic i_seg_valid,
  output logic o_seg_ready,
  input  ym_seg_t i_seg,

  // Drain
  output logic o_drain_blk_valid,
  input  logic i_drain_blk_ready,
  output ym_blk_t o_drain_blk,
  output logic o_drain_word_valid,
  input  logic i_drain_word_ready,
  output ym_word_t o_drain_word
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned NCB_MAX = CB_COLS * Z_MAX;
  localparam int unsigned NWORDS = (NCB_MAX + LANES - 1) / LANES;
  localparam int unsigned BANK_DEPTH = (NWORDS + 1) / 2;
  localparam int unsigned BADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WIDX_W = $clog2(NWORDS);
  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned MAX_ROWS = 8;
  localparam int unsigned SETUP_CYCLES = 7;
  localparam int unsigned RANGES = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_FILL,
    ST_DRAIN,
    ST_CLEAR
  } state_t;

  // Index into the non-filler sequence with its distances to the filler start
  // and to the wrap
  typedef struct packed {
    logic [NCB_W-1:0] v;
    logic [NCB_W-1:0] to_fs;
    logic [NCB_W-1:0] to_len;
    logic lt_fs;
  } vpos_t;

  state_t state_r;
  logic [2:0] setup_cnt_r;

  // Context queue
  logic ctx_valid;
  logic ctx_pop;
  ym_cb_ctx_t ctx;

  // Block geometry: filler range, non-filler length and start index
  logic [POS_W-1:0] fs_raw_r;
  logic [POS_W-1:0] fe_raw_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] fe_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic [NCB_W-1:0] v0_r;
  logic kernel_final_r;
  logic fs_is_len_r;
  vpos_t wrap_pos_r;
  logic [POS_W-1:0] va_lo_r;
  logic [POS_W-1:0] va_hi_r;
  logic [POS_W-1:0] vb_hi_r;
  logic vb_valid_r;
  logic [RANGES-1:0] range_valid_r;
  logic [POS_W-1:0] range_lo_r [RANGES];
  logic [POS_W-1:0] range_hi_r [RANGES];

  // Segment input
  logic head_valid;
  logic head_ready;
  ym_seg_t head;

  // Row table
  logic [3:0] rows_r;
  logic in_round0_r;
  logic [2:0] ptr_r;
  vpos_t v_next_r [MAX_ROWS];
  vpos_t pos0_r;
  vpos_t new_pos_r;
  logic new_ready_r;
  logic [E_W-1:0] e_next_r [MAX_ROWS];
  logic [NCB_W-1:0] start_v_r;
  logic [NCB_W-1:0] step_r;
  logic step_valid_r;
  logic last_taken_r;

  // Remainder of the row step modulo the non-filler length
  logic rem_busy_r;
  logic [4:0] rem_bit_r;
  logic [POS_W-1:0] rem_acc_r;

  // Walker
  logic w_active_r;
  logic [WORD_W-1:0] w_data_r;
  vpos_t w_pos_r;
  logic [6:0] w_rem_r;
  logic [6:0] w_lane_r;
  logic [2:0] w_row_r;
  logic [E_W-1:0] w_e_next_r;

  // Run register
  logic run_valid_r;
  logic [NCB_W-1:0] run_p_r;
  logic [6:0] run_len_r;
  logic [5:0] run_lane_r;
  logic [WORD_W-1:0] run_data_r;

  // Add stage
  logic add_valid_r;
  logic [1:0] add_en_r;
  logic [BADDR_W-1:0] add_addr_r [2];
  logic [LANES-1:0] add_mask_r [2];
  logic [WORD_W-1:0] add_rot_r;
  logic [1:0] add_fwd_r;
  logic [1:0] add_old_valid_r;

  // Last write of each bank, for forwarding
  logic [WORD_W-1:0] last_data_r [2];

  // Soft buffer
  logic [NWORDS-1:0] word_valid_r;
  logic [1:0] ram_we;
  logic [BADDR_W-1:0] ram_waddr [2];
  logic [WORD_W-1:0] ram_wdata [2];
  logic [1:0] ram_re;
  logic [BADDR_W-1:0] ram_raddr [2];
  logic [WORD_W-1:0] ram_rdata [2];

  // Column map and drain
  logic map_start;
  logic map_done;
  logic [CB_COLS-1:0] rx_map;
  logic blk_valid_r;
  logic blk_sent_r;
  logic drain_start;
  logic drain_done;
  logic [1:0] drain_re;
  logic [BADDR_W-1:0] drain_raddr [2];
  logic [CB_COLS-1:0] drain_map;
  logic [CB_COLS-1:0] kernel_map;

  // Segment lookup
  logic [E_W-1:0] e_in;
  logic [E_W-1:0] e_next0;
  logic is_first;
  logic is_cont0;
  logic is_new;
  logic [2:0] take_row;
  vpos_t take_pos;
  logic new_load;
  logic [NCB_W-1:0] step_eff;
  logic [POS_W-1:0] new_sum;
  logic [NCB_W-1:0] new_v;
  logic e_ge_len;
  logic need_rem;
  logic walker_free;
  logic take;

  // Walker step
  logic [NCB_W-1:0] run_room;
  logic [6:0] run_len;
  logic [NCB_W-1:0] run_p;
  vpos_t cut_pos;
  vpos_t end_pos;
  logic last_run;

  // Add stage inputs
  logic [WIDX_W-1:0] a_word;
  logic [WIDX_W-1:0] a_word_hi;
  logic [5:0] a_off;
  logic [7:0] a_end;
  logic [5:0] a_rot_amt;
  logic [BADDR_W-1:0] a_addr [2];
  logic [1:0] a_en;
  logic [1:0] a_fwd;
  logic [1:0] a_old_valid;
  logic [WORD_W-1:0] a_rot;
  logic [LANES-1:0] a_mask_lo;
  logic [LANES-1:0] a_mask_hi;
  logic a_two;
  logic fill_done;

  // Lane-wise 8-bit saturating add
  function automatic logic [LLR_W-1:0] sat_add(input logic [LLR_W-1:0] a, input logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > 9'sd127) return 8'sd127;
    if (sum < -9'sd127) return -8'sd127;
    return sum[LLR_W-1:0];
  endfunction

  ym_fifo #(
    .WIDTH($bits(ym_cb_ctx_t)),
    .DEPTH(2)
  ) u_ctx_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_cb_rrec_valid),
    .o_ready(o_cb_rrec_ready),
    .i_data(i_cb_rrec),
    .o_valid(ctx_valid),
    .i_ready(ctx_pop),
    .o_data(ctx),
    /* verilator lint_off PINCONNECTEMPTY */
    // The block sequencer only looks at the head
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ym_skid #(
    .WIDTH($bits(ym_seg_t))
  ) u_seg_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_seg_valid),
    .o_ready(o_seg_ready),
    .i_data(i_seg),
    .o_valid(head_valid),
    .i_ready(head_ready),
    .o_data(head)
  );

  function automatic vpos_t pos_of(input logic [NCB_W-1:0] v);
    vpos_t pos;
    pos.v = v;
    pos.to_fs = fs_r - v;
    pos.to_len = len_r - v;
    pos.lt_fs = (v < fs_r);
    return pos;
  endfunction

  // Block sequencer
  assign fill_done = last_taken_r && !w_active_r && !run_valid_r && !add_valid_r;
  assign drain_start = (state_r == ST_FILL) && fill_done && map_done && blk_sent_r;
  assign map_start = (state_r == ST_SETUP) && (setup_cnt_r == 3'(SETUP_CYCLES - 1));
  assign ctx_pop = (state_r == ST_CLEAR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      state_r <= ST_IDLE;
      setup_cnt_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          setup_cnt_r <= '0;
          if (ctx_valid) state_r <= ST_SETUP;
        end
        ST_SETUP: begin
          setup_cnt_r <= setup_cnt_r + 1'b1;
          if (map_start) state_r <= ST_FILL;
        end
        ST_FILL: if (drain_start) state_r <= ST_DRAIN;
        ST_DRAIN: if (drain_done) state_r <= ST_CLEAR;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Derive the block geometry over the setup cycles
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] v0_raw;
    logic [POS_W-1:0] v_end_all;
    logic [POS_W-1:0] range_a [2];
    logic [POS_W-1:0] range_b [2];
    logic [1:0] range_ok;

    fs_raw_r <= POS_W'(ctx.kprime) - POS_W'({ctx.zc, 1'b0});
    fe_raw_r <= ctx.bg2 ? POS_W'({ctx.zc, 3'b0}) : POS_W'({ctx.zc, 4'b0}) + POS_W'({ctx.zc, 2'b0});
    fs_r <= (fs_raw_r < POS_W'(ctx.ncb)) ? NCB_W'(fs_raw_r) : ctx.ncb;
    fe_r <= (fe_raw_r < POS_W'(ctx.ncb)) ? NCB_W'(fe_raw_r) : ctx.ncb;
    nf_r <= fe_r - fs_r;
    len_r <= ctx.ncb - (fe_r - fs_r);

    if (ctx.k0 < fs_r) v0_raw = POS_W'(ctx.k0);
    else if (ctx.k0 < fe_r) v0_raw = POS_W'(fs_r);
    else v0_raw = POS_W'(ctx.k0 - nf_r);
    v0_r <= (v0_raw == POS_W'(len_r)) ? '0 : NCB_W'(v0_raw);
    fs_is_len_r <= (fs_r == len_r);
    wrap_pos_r <= pos_of('0);
    kernel_final_r <= (ctx.k0 == '0) && (ctx.e <= E_W'(len_r));

    // Received virtual ranges: [v0, v0 + E) modulo the non-filler length
    v_end_all = POS_W'(v0_r) + POS_W'(ctx.e);
    if (ctx.e >= E_W'(len_r)) begin
      va_lo_r <= '0;
      va_hi_r <= POS_W'(len_r);
      vb_valid_r <= 1'b0;
      vb_hi_r <= '0;
    end else if (v_end_all <= POS_W'(len_r)) begin
      va_lo_r <= POS_W'(v0_r);
      va_hi_r <= v_end_all;
      vb_valid_r <= 1'b0;
      vb_hi_r <= '0;
    end else begin
      va_lo_r <= POS_W'(v0_r);
      va_hi_r <= POS_W'(len_r);
      vb_valid_r <= 1'b1;
      vb_hi_r <= v_end_all - POS_W'(len_r);
    end

    // Map each virtual range to the positions below and above the fillers
    range_a[0] = va_lo_r;
    range_b[0] = va_hi_r;
    range_a[1] = '0;
    range_b[1] = vb_hi_r;
    range_ok = {vb_valid_r, va_hi_r > va_lo_r};
    for (int k = 0; k < 2; k++) begin
      range_valid_r[2*k] <= range_ok[k] && (range_a[k] < POS_W'(fs_r));
      range_lo_r[2*k] <= range_a[k];
      range_hi_r[2*k] <= (range_b[k] < POS_W'(fs_r)) ? range_b[k] : POS_W'(fs_r);
      range_valid_r[2*k+1] <= range_ok[k] && (range_b[k] > POS_W'(fs_r));
      range_lo_r[2*k+1] <= ((range_a[k] > POS_W'(fs_r)) ? range_a[k] : POS_W'(fs_r)) +
                           POS_W'(nf_r);
      range_hi_r[2*k+1] <= range_b[k] + POS_W'(nf_r);
    end
  end

  ym_rrec_colmap #(
    .RANGES(RANGES)
  ) u_colmap (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(map_start),
    .i_zc(ctx.zc),
    .i_num_cols(ctx.bg2 ? COL_W'(BG2_COLS - 2) : COL_W'(BG1_COLS - 2)),
    .i_range_valid(range_valid_r),
    .i_range_lo(range_lo_r),
    .i_range_hi(range_hi_r),
    .o_done(map_done),
    .o_map(rx_map)
  );

  // Block header, sent once the map is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      blk_valid_r <= 1'b0;
      blk_sent_r <= 1'b0;
    end else begin
      if (map_start) blk_sent_r <= 1'b0;
      if (state_r == ST_FILL && map_done && !blk_valid_r && !blk_sent_r) blk_valid_r <= 1'b1;
      if (blk_valid_r && i_drain_blk_ready) begin
        blk_valid_r <= 1'b0;
        blk_sent_r <= 1'b1;
      end
    end
  end

  assign o_drain_blk_valid = blk_valid_r;
  assign o_drain_blk.ctx = ctx;
  assign o_drain_blk.rx_map = rx_map;
  assign o_drain_blk.kernel_final = kernel_final_r;

  // Look up the circular-buffer index of the head segment. A row continues at
  // the index where its previous segment ended; a new row of round 0 starts one
  // row step (E/Qm modulo the non-filler length) after the previous row. Every
  // index travels with its distances to the filler start and to the wrap, so
  // that the walker cuts runs without an adder in its loop.
  assign e_in = head.e_index;
  assign e_next0 = (w_active_r && w_row_r == '0) ? w_e_next_r : e_next_r[0];
  assign is_first = (rows_r == '0);
  assign is_cont0 = !is_first && in_round0_r && (e_in == e_next0);
  assign is_new = !is_first && in_round0_r && !is_cont0;
  assign e_ge_len = (e_in >= E_W'(len_r));
  assign need_rem = is_new && !step_valid_r && e_ge_len;
  assign step_eff = step_valid_r ? step_r : NCB_W'(e_in);
  assign new_sum = POS_W'(start_v_r) + POS_W'(step_eff);
  assign new_v = (new_sum >= POS_W'(len_r)) ? NCB_W'(new_sum - POS_W'(len_r)) : NCB_W'(new_sum);

  always_comb begin
    if (is_first) take_row = '0;
    else if (is_cont0) take_row = '0;
    else if (is_new) take_row = rows_r[2:0];
    else take_row = ptr_r;
  end

  always_comb begin
    if (is_first) take_pos = pos0_r;
    else if (is_new) take_pos = new_pos_r;
    else if (w_active_r && w_row_r == take_row) take_pos = end_pos;
    else take_pos = v_next_r[take_row];
  end

  // A new row waits one cycle while its start index is formed
  assign new_load = head_valid && (state_r == ST_FILL) && !last_taken_r && is_new && !new_ready_r &&
                    !need_rem && !rem_busy_r;

  assign walker_free = !w_active_r || last_run;
  assign take = head_valid && (state_r == ST_FILL) && !last_taken_r && walker_free &&
                !need_rem && !rem_busy_r && (!is_new || new_ready_r);
  assign head_ready = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      new_ready_r <= 1'b0;
    end else if (map_start || take) begin
      new_ready_r <= 1'b0;
    end else if (new_load) begin
      new_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_load) new_pos_r <= pos_of(new_v);
    pos0_r <= pos_of(v0_r);
  end

  // Row table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      rows_r <= '0;
      in_round0_r <= 1'b1;
      ptr_r <= '0;
      step_valid_r <= 1'b0;
      last_taken_r <= 1'b0;
    end else if (map_start) begin
      rows_r <= '0;
      in_round0_r <= 1'b1;
      ptr_r <= '0;
      step_valid_r <= 1'b0;
      last_taken_r <= (ctx.e == '0);
    end else begin
      if (rem_busy_r && rem_bit_r == '0) step_valid_r <= 1'b1;
      if (take) begin
        last_taken_r <= head.cb_last_seg;
        if (is_first || is_new) begin
          rows_r <= rows_r + 1'b1;
          start_v_r <= take_pos.v;
        end
        if (is_new && !step_valid_r) step_valid_r <= 1'b1;
        if (is_cont0) begin
          in_round0_r <= 1'b0;
          ptr_r <= (rows_r == 4'd1) ? '0 : 3'd1;
        end else if (!is_first && !is_new) begin
          ptr_r <= (4'(ptr_r) + 1'b1 == rows_r) ? '0 : ptr_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && is_new && !step_valid_r) step_r <= NCB_W'(e_in);
    if (rem_busy_r && rem_bit_r == '0) step_r <= NCB_W'(rem_next(rem_acc_r, e_in[0], len_r));
    if (w_active_r && last_run) begin
      v_next_r[w_row_r] <= end_pos;
      e_next_r[w_row_r] <= w_e_next_r;
    end
  end

  // Restoring remainder, one bit per cycle, only when the row step exceeds the
  // non-filler length (heavy repetition)
  function automatic logic [POS_W-1:0] rem_next(input logic [POS_W-1:0] acc, input logic bit_in,
                                               input logic [NCB_W-1:0] modulus);
    logic [POS_W:0] shifted;
    shifted = {acc, bit_in};
    if (shifted >= (POS_W + 1)'(modulus)) shifted = shifted - (POS_W + 1)'(modulus);
    return POS_W'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      rem_busy_r <= 1'b0;
      rem_bit_r <= '0;
      rem_acc_r <= '0;
    end else if (!rem_busy_r) begin
      if (head_valid && state_r == ST_FILL && need_rem) begin
        rem_busy_r <= 1'b1;
        rem_bit_r <= 5'(E_W - 1);
        rem_acc_r <= '0;
      end
    end else begin
      rem_acc_r <= rem_next(rem_acc_r, e_in[rem_bit_r], len_r);
      rem_bit_r <= rem_bit_r - 1'b1;
      if (rem_bit_r == '0) rem_busy_r <= 1'b0;
    end
  end

  // Walker: cut the segment at the filler start and at the wrap
  assign run_room = w_pos_r.lt_fs ? w_pos_r.to_fs : w_pos_r.to_len;
  assign last_run = (NCB_W'(w_rem_r) <= run_room);
  assign run_len = last_run ? w_rem_r : 7'(run_room);
  assign run_p = w_pos_r.lt_fs ? w_pos_r.v : (w_pos_r.v + nf_r);

  // Index after a cut that is not the last run: the filler start, or 0 at the wrap
  always_comb begin
    if (w_pos_r.lt_fs && !fs_is_len_r) begin
      cut_pos.v = fs_r;
      cut_pos.to_fs = '0;
      cut_pos.to_len = len_r - fs_r;
      cut_pos.lt_fs = 1'b0;
    end else begin
      cut_pos = wrap_pos_r;
    end
  end

  // Index after the last run of the segment
  always_comb begin
    if (w_pos_r.to_len == NCB_W'(w_rem_r)) begin
      end_pos = wrap_pos_r;
    end else begin
      end_pos.v = w_pos_r.v + NCB_W'(w_rem_r);
      end_pos.to_fs = w_pos_r.to_fs - NCB_W'(w_rem_r);
      end_pos.to_len = w_pos_r.to_len - NCB_W'(w_rem_r);
      end_pos.lt_fs = w_pos_r.lt_fs && (w_pos_r.to_fs != NCB_W'(w_rem_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      w_active_r <= 1'b0;
    end else if (take) begin
      w_active_r <= 1'b1;
    end else if (last_run) begin
      w_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      w_data_r <= head.llr;
      w_pos_r <= take_pos;
      w_rem_r <= head.count;
      w_lane_r <= '0;
      w_row_r <= take_row;
      w_e_next_r <= head.e_index + E_W'(head.count);
    end else if (w_active_r) begin
      w_pos_r <= cut_pos;
      w_rem_r <= w_rem_r - run_len;
      w_lane_r <= w_lane_r + run_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= w_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_active_r) begin
      run_p_r <= run_p;
      run_len_r <= run_len;
      run_lane_r <= 6'(w_lane_r);
      run_data_r <= w_data_r;
    end
  end

  // Place the run in its one or two soft-buffer words
  assign a_word = WIDX_W'(run_p_r >> 6);
  assign a_word_hi = a_word + 1'b1;
  assign a_off = run_p_r[5:0];
  assign a_end = 8'(a_off) + 8'(run_len_r);
  assign a_two = (a_end > 8'(LANES));
  assign a_rot_amt = a_off - run_lane_r;

  always_comb begin
    for (int x = 0; x < LANES; x++) begin
      a_rot[x*LLR_W+:LLR_W] = run_data_r[6'(6'(x) - a_rot_amt)*LLR_W+:LLR_W];
      a_mask_lo[x] = (6'(x) >= a_off) && (8'(x) < a_end);
      a_mask_hi[x] = (8'(x) + 8'(LANES) < a_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= run_valid_r;
    end
  end

  // Bank of each word of the run
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      a_en[b] = (a_word[0] == 1'(b)) || a_two;
      a_addr[b] = (a_word[0] == 1'(b)) ? BADDR_W'(a_word >> 1) : BADDR_W'(a_word_hi >> 1);
    end
  end

  // Decide the source of the old value one stage ahead. The write of this cycle
  // is not seen by this cycle's read, so it is forwarded, and it also makes its
  // word valid.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      a_fwd[b] = ram_we[b] && (ram_waddr[b] == a_addr[b]);
      a_old_valid[b] = a_fwd[b] || word_valid_r[{a_addr[b], 1'(b)}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_valid_r) begin
      add_rot_r <= a_rot;
      add_en_r <= a_en;
      add_addr_r <= a_addr;
      add_mask_r[a_word[0]] <= a_mask_lo;
      add_mask_r[a_word_hi[0]] <= a_mask_hi;
      add_fwd_r <= a_fwd;
      add_old_valid_r <= a_old_valid;
    end
  end

  // Read-modify-write with the previous cycle's write forwarded
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [WORD_W-1:0] old;
      ram_we[b] = add_valid_r && add_en_r[b];
      ram_waddr[b] = add_addr_r[b];
      if (add_fwd_r[b]) old = last_data_r[b];
      else if (add_old_valid_r[b]) old = ram_rdata[b];
      else old = '0;
      for (int l = 0; l < LANES; l++) begin
        ram_wdata[b][l*LLR_W+:LLR_W] = sat_add(old[l*LLR_W+:LLR_W],
            add_mask_r[b][l] ? add_rot_r[l*LLR_W+:LLR_W] : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (ram_we[b]) last_data_r[b] <= ram_wdata[b];
    end
  end

  // Word valid bits stand in for clearing the soft buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear || state_r == ST_CLEAR) begin
      word_valid_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ram_we[b]) word_valid_r[{ram_waddr[b], 1'(b)}] <= 1'b1;
      end
    end
  end

  // Soft-buffer read ports, shared with the drain
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (state_r == ST_DRAIN) begin
        ram_re[b] = drain_re[b];
        ram_raddr[b] = drain_raddr[b];
      end else begin
        ram_re[b] = 1'b0;
        ram_raddr[b] = '0;
      end
    end
    if (state_r != ST_DRAIN && run_valid_r) begin
      ram_re[a_word[0]] = 1'b1;
      ram_raddr[a_word[0]] = BADDR_W'(a_word >> 1);
      ram_re[a_word_hi[0]] = a_two;
      ram_raddr[a_word_hi[0]] = BADDR_W'(a_word_hi >> 1);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ym_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
    ) u_soft (
      .i_clk(i_clk),
      .i_we(ram_we[b]),
      .i_waddr(ram_waddr[b]),
      .i_wdata(ram_wdata[b]),
      .i_re(ram_re[b] && i_rst_n),
      .i_raddr(ram_raddr[b]),
      .o_rdata(ram_rdata[b])
    );
  end

  // Drain every kernel column and every received column
  assign kernel_map = ctx.bg2 ? CB_COLS'((1 << (BG2_INFO_COLS + 2)) - 1) :
                                CB_COLS'((1 << (BG1_INFO_COLS + 2)) - 1);
  assign drain_map = kernel_map | rx_map;

  ym_rrec_drain #(
    .NWORDS(NWORDS),
    .BANK_DEPTH(BANK_DEPTH)
  ) u_drain (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(drain_start),
    .i_zc(ctx.zc),
    .i_map(drain_map),
    .i_word_valid(word_valid_r),
    .o_done(drain_done),
    .o_re(drain_re),
    .o_raddr(drain_raddr),
    .i_rdata(ram_rdata),
    .o_word_valid(o_drain_word_valid),
    .i_word_ready(i_drain_word_ready),
    .o_word(o_drain_word)
  );

`ifndef SYNTHESIS
  a_blk_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_blk_valid && !i_drain_blk_ready && !i_srst_clear |=> o_drain_blk_valid && $stable(o_drain_blk));
  a_seg_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> head.cb_idx == ctx.cb_idx);
  a_seg_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> head.count != '0 && head.count <= 7'(LANES));
  a_row_continues: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !is_first && !is_new && !is_cont0 |-> e_in == e_next_r[ptr_r] ||
    (w_active_r && w_row_r == ptr_r && e_in == w_e_next_r));
  a_rows_limit: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && is_new |-> rows_r < 4'(MAX_ROWS));
  a_new_row_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && is_new |-> !e_ge_len || step_valid_r);
  a_walker_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_active_r |-> w_pos_r.v < len_r && run_len != '0);
  a_walker_distances: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_active_r |-> w_pos_r.to_len == len_r - w_pos_r.v && w_pos_r.lt_fs == (w_pos_r.v < fs_r) &&
    (!w_pos_r.lt_fs || w_pos_r.to_fs == fs_r - w_pos_r.v));
  a_run_in_buffer: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_valid_r |-> 32'(run_p_r) + 32'(run_len_r) <= 32'(ctx.ncb));
  a_no_fill_in_drain: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DRAIN |-> !run_valid_r && !add_valid_r && !w_active_r);
  logic [BADDR_W-1:0] check_waddr_r;
  always_ff @(posedge i_clk) check_waddr_r <= ram_waddr[0];
  a_valid_on_write: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we[0] && !i_srst_clear |=> word_valid_r[{check_waddr_r, 1'b0}]);
  a_clear_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_CLEAR |-> !ram_we[0] && !ram_we[1]);
  a_ctx_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != ST_IDLE |-> ctx_valid);
`endif

endmodule
