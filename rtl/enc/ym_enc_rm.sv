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

  localparam int unsigned OFFSET_W = $clog2(LANES);
  localparam int unsigned SEG_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(SEG_DEPTH + 1);
  localparam int unsigned SEG_FIFO_W = LANES + COUNT_W + 3 + 4 + 3;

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

  // Walk the blocks' positions in interleaver row order
  logic walking;
  logic [3:0] qm;
  logic tb_last_r;
  logic side_r;
  logic [CREDIT_W-1:0] credit_r;
  logic seg_pop;

  logic issue;
  logic [NCB_W-1:0] run_p;
  logic [COUNT_W-1:0] run_len;
  logic [COUNT_W-1:0] run_lane;
  logic [2:0] run_row;
  logic seg_end;
  logic round_end;
  logic blk_end;

  ym_rm_select #(
    .LANES(LANES)
  ) u_select (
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
    .i_go(1'b1),
    .o_load(load),
    .o_walking(walking),
    .o_qm(qm),
    .i_issue_en(credit_r != '0),
    .o_issue(issue),
    .o_run_p(run_p),
    .o_run_len(run_len),
    .o_run_lane(run_lane),
    .o_run_row(run_row),
    .o_seg_end(seg_end),
    .o_round_end(round_end),
    .o_blk_end(blk_end)
  );

  // Keep the side and the transport-block end of the block walked
  always_ff @(posedge i_clk) begin
    if (load) begin
      tb_last_r <= next_last_r;
      side_r <= next_side_r;
    end
  end

  // A segment holds a slot of the segment FIFO from its last run until the interleaver takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      credit_r <= CREDIT_W'(SEG_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue && seg_end) + CREDIT_W'(seg_pop);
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
      run_meta_r.lane <= run_lane;
      run_meta_r.row <= run_row;
      run_meta_r.qm <= qm;
      run_meta_r.side <= side_r;
      run_meta_r.seg_end <= seg_end;
      run_meta_r.round_end <= round_end;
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

  logic [LANES-1:0] chunk_data;

  ym_rm_ilv #(
    .LANES(LANES),
    .ELEM_W(1)
  ) u_ilv (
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
    .o_chunk_data(chunk_data),
    .o_chunk_count(o_bits_count),
    .o_chunk_blk_last(o_bits_blk_last),
    .o_chunk_tb_last(o_bits_tb_last)
  );

  // Put the first bit of the chunk at the top
  assign o_bits_data = {<<{chunk_data}};

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_quiesce;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_quiesce = i_srst_quiesce;

  a_run_in_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    issue |-> 32'(run_p) + 32'(run_len) <= CB_COLS * Z_MAX);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) cw_take && walking |-> i_cw_side != side_r);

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
