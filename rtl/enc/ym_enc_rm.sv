// Encoder bit selection and interleaving

module ym_enc_rm
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  localparam int unsigned LANES = ENC_SEG_BITS,
  localparam int unsigned COUNT_W = $clog2(LANES + 1),
  localparam int unsigned CW_WORD_W = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  // Complete codeword sides from the core
  input  logic i_cw_valid,
  output logic o_cw_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // only the geometry fields of the record are used
  input  ym_enc_cb_t i_cw,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic i_cw_side,
  output logic o_cw_release,
  output logic o_cw_release_side,

  // Codeword buffer read port
  output logic o_cw_rd_en,
  output logic o_cw_rd_side,
  output logic [CW_WORD_W-1:0] o_cw_rd_word,
  input  logic [2*LANES-1:0] i_cw_rd_data,

  // Selected bits in transmission order, first bit at the top
  output logic o_bits_valid,
  input  logic i_bits_ready,
  output logic [LANES-1:0] o_bits_data,
  output logic [COUNT_W-1:0] o_bits_count,
  output logic o_bits_blk_last,
  output logic o_bits_tb_last,

  output logic o_perf_block
);

  localparam int unsigned MAX_ROWS = 8;
  localparam int unsigned VPOS_W = 3 * NCB_W + 1;
  localparam int unsigned OFFSET_W = $clog2(LANES);
  localparam int unsigned SEG_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned SEG_FIFO_W = LANES + COUNT_W + 3 + 4 + 3;

  // Non-filler index with its distances to the filler start and to the wrap
  typedef struct packed {
    logic [NCB_W-1:0] v;
    logic [NCB_W-1:0] to_fs;
    logic [NCB_W-1:0] to_len;
    logic lt_fs;
  } vpos_t;

  logic clr;
  assign clr = i_srst_clear;

  // Take the next block while the current one is walked
  logic next_bg2_r;
  logic [ZC_W-1:0] next_zc_r;
  logic [KP_W-1:0] next_kprime_r;
  logic [NCB_W-1:0] next_ncb_r;
  logic [NCB_W-1:0] next_k0_r;
  logic [E_W-1:0] next_e_r;
  logic [3:0] next_qm_r;
  logic next_last_r;
  logic next_side_r;
  logic setup_idle;
  logic setup_ready;
  logic cw_take;
  logic load;

  assign o_cw_ready = setup_idle && i_rst_n && !clr;
  assign cw_take = i_cw_valid && o_cw_ready;

  always_ff @(posedge i_clk) begin
    if (cw_take) begin
      next_bg2_r <= i_cw.bg2;
      next_zc_r <= i_cw.zc;
      next_kprime_r <= i_cw.kprime;
      next_ncb_r <= i_cw.ncb;
      next_k0_r <= i_cw.k0;
      next_e_r <= i_cw.e;
      next_qm_r <= i_cw.qm;
      next_last_r <= i_cw.cb_last;
      next_side_r <= i_cw_side;
    end
  end

  // Derive the walk of the next block
  logic [NCB_W-1:0] setup_fs;
  logic [NCB_W-1:0] setup_nf;
  logic [NCB_W-1:0] setup_len;
  logic setup_fs_is_len;
  logic [E_W-1:0] setup_row_len;
  logic [VPOS_W-1:0] setup_row_start [MAX_ROWS];

  ym_enc_rm_setup u_setup (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_start(cw_take),
    .i_bg2(next_bg2_r),
    .i_zc(next_zc_r),
    .i_kprime(next_kprime_r),
    .i_ncb(next_ncb_r),
    .i_k0(next_k0_r),
    .i_e(next_e_r),
    .i_qm(next_qm_r),
    .o_idle(setup_idle),
    .o_ready(setup_ready),
    .i_take(load),
    .o_fs(setup_fs),
    .o_nf(setup_nf),
    .o_len(setup_len),
    .o_fs_is_len(setup_fs_is_len),
    .o_row_len(setup_row_len),
    .o_row_start(setup_row_start)
  );

  // Walker state and the geometry of the block it walks
  logic walk_active_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic [NCB_W-1:0] ncb_r;
  logic fs_is_len_r;
  logic [3:0] qm_r;
  logic tb_last_r;
  logic side_r;
  vpos_t wrap_pos_r;
  vpos_t row_tab_r [MAX_ROWS];
  vpos_t w_pos_r;
  logic [COUNT_W-1:0] w_rem_r;
  logic [COUNT_W-1:0] w_lane_r;
  logic [2:0] w_row_r;
  logic [E_W-1:0] round_left_r;
  logic [CREDIT_W-1:0] credit_r;

  logic issue;
  logic [NCB_W-1:0] run_room;
  logic last_run;
  logic [COUNT_W-1:0] run_len;
  logic [NCB_W-1:0] run_p;
  logic row_end;
  logic blk_end;
  logic [E_W-1:0] next_left;
  vpos_t cut_pos;
  vpos_t end_pos;
  vpos_t next_pos;
  logic [COUNT_W-1:0] first_count;
  logic [COUNT_W-1:0] next_count;
  logic seg_pop;

  // Bits of a row in one round, 128 except in the last round
  function automatic logic [COUNT_W-1:0] round_count(input logic [E_W-1:0] left);
    return (left >= E_W'(LANES)) ? COUNT_W'(LANES) : COUNT_W'(left);
  endfunction

  assign load = setup_ready && !walk_active_r && !clr;
  assign first_count = round_count(setup_row_len);

  // Load the geometry of the next block
  always_ff @(posedge i_clk) begin
    if (load) begin
      fs_r <= setup_fs;
      nf_r <= setup_nf;
      len_r <= setup_len;
      ncb_r <= next_ncb_r;
      fs_is_len_r <= setup_fs_is_len;
      qm_r <= next_qm_r;
      tb_last_r <= next_last_r;
      side_r <= next_side_r;
      wrap_pos_r.v <= '0;
      wrap_pos_r.to_fs <= setup_fs;
      wrap_pos_r.to_len <= setup_len;
      wrap_pos_r.lt_fs <= (setup_fs != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int j = 0; j < MAX_ROWS; j++) row_tab_r[j] <= vpos_t'(setup_row_start[j]);
    end else if (issue && last_run) begin
      row_tab_r[w_row_r] <= end_pos;
    end
  end

  // Cut the segment at the filler start and at the wrap
  assign run_room = w_pos_r.lt_fs ? w_pos_r.to_fs : w_pos_r.to_len;
  assign last_run = (NCB_W'(w_rem_r) <= run_room);
  assign run_len = last_run ? w_rem_r : COUNT_W'(run_room);
  assign run_p = w_pos_r.lt_fs ? w_pos_r.v : (w_pos_r.v + nf_r);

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

  // Move to the next row of the round, or to row 0 of the next round
  assign row_end = (4'(w_row_r) == qm_r - 1'b1);
  assign next_left = round_left_r - E_W'(LANES);
  assign blk_end = last_run && row_end && (round_left_r <= E_W'(LANES));
  assign next_count = row_end ? round_count(next_left) : round_count(round_left_r);

  always_comb begin
    if (qm_r == 4'd1) next_pos = end_pos;
    else if (row_end) next_pos = row_tab_r[0];
    else next_pos = row_tab_r[w_row_r+1'b1];
  end

  assign issue = walk_active_r && (credit_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      walk_active_r <= 1'b0;
    end else if (load) begin
      walk_active_r <= 1'b1;
    end else if (issue && blk_end) begin
      walk_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      w_pos_r <= vpos_t'(setup_row_start[0]);
      w_rem_r <= first_count;
      w_lane_r <= '0;
      w_row_r <= '0;
      round_left_r <= setup_row_len;
    end else if (issue) begin
      if (!last_run) begin
        w_pos_r <= cut_pos;
        w_rem_r <= w_rem_r - run_len;
        w_lane_r <= w_lane_r + run_len;
      end else begin
        w_pos_r <= next_pos;
        w_rem_r <= next_count;
        w_lane_r <= '0;
        w_row_r <= row_end ? '0 : w_row_r + 1'b1;
        if (row_end) round_left_r <= next_left;
      end
    end
  end

  // A segment holds a slot of the segment FIFO from its last run until the interleaver takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      credit_r <= CREDIT_W'(SEG_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue && last_run) + CREDIT_W'(seg_pop);
    end
  end

  // Carry the run metadata through the read
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [COUNT_W-1:0] len;
    logic [COUNT_W-1:0] lane;
    logic [2:0] row;
    logic [3:0] qm;
    logic side;
    logic seg_end;
    logic round_end;
    logic blk_last;
    logic tb_last;
  } run_meta_t;

  logic run_valid_r;
  logic [CW_WORD_W-1:0] run_word_r;
  run_meta_t run_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      run_word_r <= CW_WORD_W'(run_p >> OFFSET_W);
      run_meta_r.offset <= run_p[OFFSET_W-1:0];
      run_meta_r.len <= run_len;
      run_meta_r.lane <= w_lane_r;
      run_meta_r.row <= w_row_r;
      run_meta_r.qm <= qm_r;
      run_meta_r.side <= side_r;
      run_meta_r.seg_end <= last_run;
      run_meta_r.round_end <= last_run && row_end;
      run_meta_r.blk_last <= blk_end;
      run_meta_r.tb_last <= blk_end && tb_last_r;
    end
  end

  assign o_cw_rd_en = run_valid_r;
  assign o_cw_rd_side = run_meta_r.side;
  assign o_cw_rd_word = run_word_r;

  // Carry the metadata until the read data returns
  logic [ENC_CW_RD_LAT-1:0] lat_valid_r;
  run_meta_t lat_meta_r [ENC_CW_RD_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      lat_valid_r <= '0;
    end else begin
      lat_valid_r <= {lat_valid_r[ENC_CW_RD_LAT-2:0], run_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    lat_meta_r[0] <= run_meta_r;
    for (int k = 1; k < ENC_CW_RD_LAT; k++) lat_meta_r[k] <= lat_meta_r[k-1];
  end

  // Register the returned pair of words
  logic data_valid;
  run_meta_t data_meta;
  logic pair_valid_r;
  run_meta_t pair_meta_r;
  logic [2*LANES-1:0] pair_r;

  assign data_valid = lat_valid_r[ENC_CW_RD_LAT-1];
  assign data_meta = lat_meta_r[ENC_CW_RD_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid) begin
      pair_meta_r <= data_meta;
      pair_r <= i_cw_rd_data;
    end
  end

  // Free the side once the data of its last run is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      o_cw_release <= 1'b0;
      o_perf_block <= 1'b0;
    end else begin
      o_cw_release <= data_valid && data_meta.blk_last;
      o_perf_block <= data_valid && data_meta.blk_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid && data_meta.blk_last) o_cw_release_side <= data_meta.side;
  end

  // Extract the run from its start offset
  logic ext_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */ // the offset and side are spent by the earlier stages
  run_meta_t ext_meta_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] ext_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      ext_valid_r <= 1'b0;
    end else begin
      ext_valid_r <= pair_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      ext_meta_r <= pair_meta_r;
      ext_r <= LANES'(pair_r >> pair_meta_r.offset);
    end
  end

  // Place the run at its lanes of the segment
  logic [LANES-1:0] seg_acc_r;
  logic [LANES-1:0] seg_word;
  logic [2*LANES-1:0] rotated;
  logic [COUNT_W-1:0] run_hi;

  assign rotated = {ext_r, ext_r} << ext_meta_r.lane[OFFSET_W-1:0];
  assign run_hi = ext_meta_r.lane + ext_meta_r.len;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic in_run;
      in_run = (COUNT_W'(l) >= ext_meta_r.lane) && (COUNT_W'(l) < run_hi);
      seg_word[l] = in_run ? rotated[LANES+l] : seg_acc_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      seg_acc_r <= '0;
    end else if (ext_valid_r) begin
      seg_acc_r <= ext_meta_r.seg_end ? '0 : seg_word;
    end
  end

  // Queue the segments toward the interleaver
  logic seg_push;
  logic seg_fifo_ready;
  logic [CREDIT_W-1:0] seg_count;
  logic [SEG_FIFO_W-1:0] seg_out;
  logic seg_valid;
  logic seg_ready;
  logic [LANES-1:0] seg_data;
  logic [COUNT_W-1:0] seg_bits;
  logic [2:0] seg_row;
  logic [3:0] seg_qm;
  logic seg_round_end;
  logic seg_blk_last;
  logic seg_tb_last;

  assign seg_push = ext_valid_r && ext_meta_r.seg_end;

  ym_fifo #(
    .WIDTH(SEG_FIFO_W),
    .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(seg_push),
    .o_ready(seg_fifo_ready),
    .i_data({seg_word, run_hi, ext_meta_r.row, ext_meta_r.qm, ext_meta_r.round_end,
             ext_meta_r.blk_last, ext_meta_r.tb_last}),
    .o_valid(seg_valid),
    .i_ready(seg_ready),
    .o_data(seg_out),
    .o_count(seg_count)
  );

  assign {seg_data, seg_bits, seg_row, seg_qm, seg_round_end, seg_blk_last, seg_tb_last} = seg_out;
  assign seg_pop = seg_valid && seg_ready;

  ym_enc_ilv u_ilv (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_seg_valid(seg_valid),
    .o_seg_ready(seg_ready),
    .i_seg_data(seg_data),
    .i_seg_count(seg_bits),
    .i_seg_row(seg_row),
    .i_seg_qm(seg_qm),
    .i_seg_round_end(seg_round_end),
    .i_seg_blk_last(seg_blk_last),
    .i_seg_tb_last(seg_tb_last),
    .o_chunk_valid(o_bits_valid),
    .i_chunk_ready(i_bits_ready),
    .o_chunk_data(o_bits_data),
    .o_chunk_count(o_bits_count),
    .o_chunk_blk_last(o_bits_blk_last),
    .o_chunk_tb_last(o_bits_tb_last)
  );

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_quiesce;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_quiesce = i_srst_quiesce;

  a_run_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    issue |-> 32'(run_p) + 32'(run_len) <= 32'(ncb_r) && run_len != '0);
  a_run_in_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    issue |-> 32'(run_p) + 32'(run_len) <= CB_COLS * Z_MAX);
  a_run_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    issue |-> 32'(w_lane_r) + 32'(run_len) <= LANES);
  a_walker_distances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    walk_active_r |-> w_pos_r.v < len_r && w_pos_r.to_len == len_r - w_pos_r.v
                      && w_pos_r.lt_fs == (w_pos_r.v < fs_r)
                      && (!w_pos_r.lt_fs || w_pos_r.to_fs == fs_r - w_pos_r.v));
  a_seg_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) seg_push |-> seg_fifo_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    32'(credit_r) + 32'(seg_count) <= SEG_DEPTH);
  a_cw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_cw_valid && !o_cw_ready && !clr |=> i_cw_valid && $stable(
      i_cw
  ) && $stable(
      i_cw_side
  ));
  a_load_other_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    cw_take && walk_active_r |-> i_cw_side != side_r);

  // Follow the blocks held, oldest first, and count those whose last read is issued
  logic held_sides[$];
  int unsigned read_blocks;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      held_sides.delete();
      read_blocks <= 0;
    end else begin
      if (cw_take) held_sides.push_back(i_cw_side);
      read_blocks <= read_blocks + int'(o_cw_rd_en && run_meta_r.blk_last) - int'(o_cw_release);
      if (o_cw_release && held_sides.size() != 0) void'(held_sides.pop_front());
    end
  end

  // Read each block after the older ones, and release it once, in order, after its last read
  a_read_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_cw_rd_en |-> held_sides.size() > read_blocks && o_cw_rd_side == held_sides[read_blocks]);
  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_cw_release |-> read_blocks != 0 && held_sides.size() != 0 && o_cw_release_side == held_sides[0]);
  a_bits_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_bits_valid && !i_bits_ready && !clr |=> o_bits_valid && $stable(
      o_bits_data
  ) && $stable(
      o_bits_count
  ));
`endif

endmodule
