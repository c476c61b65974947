// Rate-recovery segment walker

module ym_rrec_walk
  import ym_pkg::*;
  import ym_rm_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block geometry, held from i_start to the end of the fill
  input  logic i_start,
  input  logic i_fill,
  input  logic i_empty,
  input  logic [NCB_W-1:0] i_fs,
  input  logic [NCB_W-1:0] i_nf,
  input  logic [NCB_W-1:0] i_len,
  input  logic [NCB_W-1:0] i_v0,
  input  logic i_fs_is_len,
  input  logic i_kernel_final,
  input  logic [NCB_W-1:0] i_kernel_end,
  input  logic [NCB_W-1:0] i_kernel_count,

  // Row segments of the block
  input  logic i_seg_valid,
  output logic o_seg_ready,
  input  logic [WORD_W-1:0] i_seg_llr,
  input  logic [6:0] i_seg_count,
  input  logic [E_W-1:0] i_seg_e_index,
  input  logic i_seg_last,

  // Runs toward the read-modify-write
  output logic o_run_valid,
  output logic [NCB_W-1:0] o_run_p,
  output logic [6:0] o_run_len,
  output logic [5:0] o_run_lane,
  output logic [WORD_W-1:0] o_run_data,
  output logic o_run_kernel_last,

  output logic o_last_taken,
  output logic o_busy
);

  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned SUM_W = NCB_W + 2;
  localparam int unsigned MAX_ROWS = 8;

  ym_rm_pos_t pos0_r;

  // Row table
  logic [3:0] rows_r;
  logic in_round0_r;
  logic [2:0] ptr_r;
  ym_rm_pos_t new_pos_r;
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

  // Kernel indices not yet taken
  logic [NCB_W-1:0] kernel_left_r;

  // Walker
  logic w_active_r;
  logic [WORD_W-1:0] w_data_r;
  logic [E_W-1:0] w_e_next_r;
  logic w_kernel_last_r;

  // Run register
  logic run_valid_r;
  logic [NCB_W-1:0] run_p_r;
  logic [6:0] run_len_r;
  logic [5:0] run_lane_r;
  logic [WORD_W-1:0] run_data_r;
  logic run_kernel_last_r;

  // Segment lookup
  logic [E_W-1:0] e_in;
  logic [E_W-1:0] e_next0;
  logic is_first;
  logic is_cont0;
  logic is_new;
  logic [2:0] take_row;
  ym_rm_pos_t start_pos;
  logic new_load;
  logic [NCB_W-1:0] step_eff;
  (* keep *) logic [NCB_W-1:0] new_plain;
  (* keep *) logic [SUM_W-1:0] new_wrapped;
  (* keep *) logic [NCB_W-1:0] len_plain;
  (* keep *) logic [NCB_W-1:0] len_wrapped;
  (* keep *) logic [SUM_W-1:0] fs_plain;
  (* keep *) logic [SUM_W-1:0] fs_wrapped;
  logic new_wrap;
  ym_rm_pos_t new_pos;
  logic e_ge_len;
  logic need_rem;
  logic walker_free;
  logic take;
  logic [E_W-1:0] kernel_room;
  logic [NCB_W-1:0] kernel_take;
  logic kernel_last;

  // Walker step
  logic [6:0] run_len;
  /* verilator lint_off UNUSEDSIGNAL */ // no run starts at lane 64
  logic [6:0] w_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] w_row;
  logic [NCB_W-1:0] run_p;
  logic last_run;

  always_ff @(posedge i_clk) begin
    pos0_r <= rm_pos_of(i_v0, i_fs, i_len);
  end

  // Look up the circular-buffer index of the head segment. A row continues at
  // the index where its previous segment ended; a new row of round 0 starts one
  // row step (E/Qm modulo the non-filler length) after the previous row. Every
  // index travels with its distances to the filler start and to the wrap, so
  // that the walker cuts runs without an adder in its loop.
  assign e_in = i_seg_e_index;
  assign e_next0 = (w_active_r && w_row == '0) ? w_e_next_r : e_next_r[0];
  assign is_first = (rows_r == '0);
  assign is_cont0 = !is_first && in_round0_r && (e_in == e_next0);
  assign is_new = !is_first && in_round0_r && !is_cont0;
  assign e_ge_len = (e_in >= E_W'(i_len));
  assign need_rem = is_new && !step_valid_r && e_ge_len;
  assign step_eff = step_valid_r ? step_r : NCB_W'(e_in);

  // Form the next row start and its distances as parallel sums
  // Every field is summed from the registered operands both with and without the
  // wrap, and the wrap selects at the end, to keep one carry chain between
  // step_eff and new_pos_r. The sums are declared keep because synthesis would
  // otherwise share one adder behind a choice of operands, which puts the wrap
  // compare in front of the second carry chain.
  assign new_plain = start_v_r + step_eff;
  assign new_wrapped = SUM_W'(start_v_r) + SUM_W'(step_eff) - SUM_W'(i_len);
  assign len_plain = i_len - start_v_r - step_eff;
  assign len_wrapped = (i_len << 1) - start_v_r - step_eff;
  assign fs_plain = SUM_W'(i_fs) - SUM_W'(start_v_r) - SUM_W'(step_eff);
  assign fs_wrapped = SUM_W'(i_fs) + SUM_W'(i_len) - SUM_W'(start_v_r) - SUM_W'(step_eff);
  assign new_wrap = !new_wrapped[SUM_W-1];

  // Select the sums by the wrap
  always_comb begin
    if (new_wrap) begin
      new_pos.v = NCB_W'(new_wrapped);
      new_pos.to_fs = NCB_W'(fs_wrapped);
      new_pos.to_len = len_wrapped;
      new_pos.lt_fs = !fs_wrapped[SUM_W-1] && (fs_wrapped != '0);
    end else begin
      new_pos.v = new_plain;
      new_pos.to_fs = NCB_W'(fs_plain);
      new_pos.to_len = len_plain;
      new_pos.lt_fs = !fs_plain[SUM_W-1] && (fs_plain != '0);
    end
  end

  always_comb begin
    if (is_first) take_row = '0;
    else if (is_cont0) take_row = '0;
    else if (is_new) take_row = rows_r[2:0];
    else take_row = ptr_r;
  end

  assign start_pos = is_first ? pos0_r : new_pos_r;

  // A new row waits one cycle while its start index is formed
  assign new_load = i_seg_valid && i_fill && !last_taken_r && is_new && !new_ready_r &&
                    !need_rem && !rem_busy_r;

  assign walker_free = !w_active_r || last_run;
  assign take = i_seg_valid && i_fill && !last_taken_r && walker_free &&
                !need_rem && !rem_busy_r && (!is_new || new_ready_r);
  assign o_seg_ready = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      new_ready_r <= 1'b0;
    end else if (i_start || take) begin
      new_ready_r <= 1'b0;
    end else if (new_load) begin
      new_ready_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_load) new_pos_r <= new_pos;
  end

  // Row table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rows_r <= '0;
      in_round0_r <= 1'b1;
      ptr_r <= '0;
      step_valid_r <= 1'b0;
      last_taken_r <= 1'b0;
    end else if (i_start) begin
      rows_r <= '0;
      in_round0_r <= 1'b1;
      ptr_r <= '0;
      step_valid_r <= 1'b0;
      last_taken_r <= i_empty;
    end else begin
      if (rem_busy_r && rem_bit_r == '0) step_valid_r <= 1'b1;
      if (take) begin
        last_taken_r <= i_seg_last;
        if (is_first || is_new) begin
          rows_r <= rows_r + 1'b1;
          start_v_r <= start_pos.v;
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
    if (rem_busy_r && rem_bit_r == '0) step_r <= NCB_W'(rem_next(rem_acc_r, e_in[0], i_len));
    if (w_active_r && last_run) e_next_r[w_row] <= w_e_next_r;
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
    if (!i_rst_n || i_clr) begin
      rem_busy_r <= 1'b0;
      rem_bit_r <= '0;
      rem_acc_r <= '0;
    end else if (!rem_busy_r) begin
      if (i_seg_valid && i_fill && need_rem) begin
        rem_busy_r <= 1'b1;
        rem_bit_r <= 5'(E_W - 1);
        rem_acc_r <= '0;
      end
    end else begin
      rem_acc_r <= rem_next(rem_acc_r, (rem_bit_r < 5'(E_W)) && e_in[rem_bit_r], i_len);
      rem_bit_r <= rem_bit_r - 1'b1;
      if (rem_bit_r == '0) rem_busy_r <= 1'b0;
    end
  end

  // Count the kernel indices of each segment taken. Without a repetition wrap
  // index e is virtual index e, so the segment that takes the last index below
  // the kernel end carries the mark to its last run.
  assign kernel_room = E_W'(i_kernel_end) - e_in;
  always_comb begin
    if (e_in >= E_W'(i_kernel_end)) kernel_take = '0;
    else if (kernel_room < E_W'(i_seg_count)) kernel_take = NCB_W'(kernel_room);
    else kernel_take = NCB_W'(i_seg_count);
  end
  assign kernel_last = i_kernel_final && (kernel_left_r != '0) && (kernel_left_r == kernel_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      kernel_left_r <= '0;
    end else if (i_start) begin
      kernel_left_r <= i_kernel_count;
    end else if (take) begin
      kernel_left_r <= kernel_left_r - kernel_take;
    end
  end

  // Walk the segment from the row's start or from where the row stopped, and
  // cut it at the filler start and at the wrap
  ym_rm_walk #(
    .LANES(WORD_POS)
  ) u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_fs(i_fs),
    .i_nf(i_nf),
    .i_len(i_len),
    .i_fs_is_len(i_fs_is_len),
    .i_rows_load(1'b0),
    .i_rows_start('0),
    .i_load(take),
    .i_load_row(take_row),
    .i_load_count(i_seg_count),
    .i_load_direct(is_first || is_new),
    .i_load_pos(start_pos),
    .i_step(w_active_r),
    .o_run_last(last_run),
    .o_run_p(run_p),
    .o_run_len(run_len),
    .o_run_lane(w_lane),
    .o_run_row(w_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      w_active_r <= 1'b0;
    end else if (take) begin
      w_active_r <= 1'b1;
    end else if (last_run) begin
      w_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      w_data_r <= i_seg_llr;
      w_e_next_r <= i_seg_e_index + E_W'(i_seg_count);
      w_kernel_last_r <= kernel_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= w_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_active_r) begin
      run_p_r <= run_p;
      run_len_r <= run_len;
      run_lane_r <= 6'(w_lane);
      run_data_r <= w_data_r;
      run_kernel_last_r <= w_kernel_last_r && last_run;
    end
  end

  assign o_run_valid = run_valid_r;
  assign o_run_p = run_p_r;
  assign o_run_len = run_len_r;
  assign o_run_lane = run_lane_r;
  assign o_run_data = run_data_r;
  assign o_run_kernel_last = run_valid_r && run_kernel_last_r;
  assign o_last_taken = last_taken_r;
  assign o_busy = w_active_r || run_valid_r;

`ifndef SYNTHESIS
  logic [POS_W-1:0] new_sum;
  logic [NCB_W-1:0] new_v;
  ym_rm_pos_t new_v_pos;
  assign new_sum = POS_W'(start_v_r) + POS_W'(step_eff);
  assign new_v = (new_sum >= POS_W'(i_len)) ? NCB_W'(new_sum - POS_W'(i_len)) : NCB_W'(new_sum);
  assign new_v_pos = rm_pos_of(new_v, i_fs, i_len);

  a_seg_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_seg_count != '0 && i_seg_count <= 7'(WORD_POS));
  a_row_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !is_first && !is_new && !is_cont0 |-> e_in == e_next_r[ptr_r] ||
    (w_active_r && w_row == ptr_r && e_in == w_e_next_r));
  a_rows_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && is_new |-> rows_r < 4'(MAX_ROWS));
  a_rem_bit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rem_busy_r |-> rem_bit_r < 5'(E_W));
  a_new_row_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && is_new |-> !e_ge_len || step_valid_r);
  a_new_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_load |-> new_pos == new_v_pos);
  a_kernel_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_kernel_final |-> kernel_take <= kernel_left_r);
  a_kernel_all_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_kernel_final && i_seg_last |-> kernel_left_r == kernel_take);
`endif

endmodule
