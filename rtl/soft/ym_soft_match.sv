// Export rate matcher

module ym_soft_match
  import ym_pkg::*;
#(
  parameter int unsigned BANK_DEPTH = 50,
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block geometry, held from i_setup to o_done
  input  logic i_setup,
  input  logic i_bg2,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [KP_W-1:0] i_kprime,
  input  logic [NCB_W-1:0] i_ncb,
  input  logic [NCB_W-1:0] i_k0,
  input  logic [E_W-1:0] i_e,
  input  logic [3:0] i_qm,
  input  logic i_tb_last,

  // Every drained word of the block is in the buffer
  input  logic i_go,

  // Bank reads
  output logic [SOFT_BANKS-1:0] o_bank_re,
  output logic [BANK_AW-1:0] o_bank_raddr [SOFT_BANKS],
  input  logic [WORD_W-1:0] i_bank_rdata [SOFT_BANKS],

  // Row segments in de-interleaver order
  output logic o_seg_valid,
  input  logic i_seg_ready,
  output logic [WORD_W-1:0] o_seg_data,
  output logic [6:0] o_seg_count,
  output logic [2:0] o_seg_row,
  output logic [3:0] o_seg_qm,
  output logic o_seg_round_end,
  output logic o_seg_blk_last,
  output logic o_seg_tb_last,

  // Last read of the block issued
  output logic o_done
);

  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned MAX_ROWS = 8;
  localparam int unsigned SETUP_CYCLES = 4;
  localparam int unsigned SEG_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(SEG_DEPTH + 1);

  // Non-filler index with its distances to the filler start and to the wrap
  typedef struct packed {
    logic [NCB_W-1:0] v;
    logic [NCB_W-1:0] to_fs;
    logic [NCB_W-1:0] to_len;
    logic lt_fs;
  } vpos_t;

  typedef enum logic [2:0] {
    SU_IDLE,
    SU_GEOM,
    SU_STEP,
    SU_DIVIDE,
    SU_ROWS,
    SU_READY
  } setup_e;

  setup_e setup_r;
  logic [2:0] geom_cnt_r;
  logic [3:0] row_cnt_r;

  // Block geometry
  logic [POS_W-1:0] fs_raw_r;
  logic [POS_W-1:0] fe_raw_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] fe_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic [NCB_W-1:0] v0_r;
  logic fs_is_len_r;
  logic [E_W-1:0] eq_r;
  logic [NCB_W-1:0] step_r;
  logic [NCB_W-1:0] acc_r;
  vpos_t wrap_pos_r;
  vpos_t row_tab_r [MAX_ROWS];

  logic div_start;
  logic div_busy;
  logic div_done;
  logic [E_W-1:0] div_quotient;
  logic [NCB_W-1:0] div_remainder;

  function automatic logic [E_W-1:0] per_row(input logic [E_W-1:0] e, input logic [3:0] qm);
    logic [E_W-2:0] third;
    third = e[E_W-1:1] * 23'h2A_AAAB;
    case (qm)
      4'd2: return e >> 1;
      4'd4: return e >> 2;
      4'd6: return {1'b0, third};
      4'd8: return e >> 3;
      default: return e;
    endcase
  endfunction

  function automatic vpos_t pos_of(input logic [NCB_W-1:0] v, input logic [NCB_W-1:0] fs,
                                   input logic [NCB_W-1:0] len);
    vpos_t pos;
    pos.v = v;
    pos.to_fs = fs - v;
    pos.to_len = len - v;
    pos.lt_fs = (v < fs);
    return pos;
  endfunction

  // Derive the geometry, the row step modulo the non-filler length and the row starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      setup_r <= SU_IDLE;
      geom_cnt_r <= '0;
      row_cnt_r <= '0;
    end else begin
      case (setup_r)
        SU_IDLE: begin
          geom_cnt_r <= '0;
          if (i_setup) setup_r <= SU_GEOM;
        end
        SU_GEOM: begin
          geom_cnt_r <= geom_cnt_r + 1'b1;
          if (geom_cnt_r == 3'(SETUP_CYCLES - 1)) setup_r <= SU_STEP;
        end
        SU_STEP: begin
          row_cnt_r <= '0;
          setup_r <= (eq_r >= E_W'(len_r)) ? SU_DIVIDE : SU_ROWS;
        end
        SU_DIVIDE: if (div_done) setup_r <= SU_ROWS;
        SU_ROWS: begin
          row_cnt_r <= row_cnt_r + 1'b1;
          if (row_cnt_r == i_qm - 1'b1) setup_r <= SU_READY;
        end
        SU_READY: if (o_done) setup_r <= SU_IDLE;
        default: setup_r <= SU_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] v0_raw;
    fs_raw_r <= POS_W'(i_kprime) - POS_W'({i_zc, 1'b0});
    fe_raw_r <= i_bg2 ? POS_W'({i_zc, 3'b0}) : POS_W'({i_zc, 4'b0}) + POS_W'({i_zc, 2'b0});
    fs_r <= (fs_raw_r < POS_W'(i_ncb)) ? NCB_W'(fs_raw_r) : i_ncb;
    fe_r <= (fe_raw_r < POS_W'(i_ncb)) ? NCB_W'(fe_raw_r) : i_ncb;
    nf_r <= fe_r - fs_r;
    len_r <= i_ncb - (fe_r - fs_r);
    if (i_k0 < fs_r) v0_raw = POS_W'(i_k0);
    else if (i_k0 < fe_r) v0_raw = POS_W'(fs_r);
    else v0_raw = POS_W'(i_k0 - nf_r);
    v0_r <= (v0_raw == POS_W'(len_r)) ? '0 : NCB_W'(v0_raw);
    fs_is_len_r <= (fs_r == len_r);
    eq_r <= per_row(i_e, i_qm);
    wrap_pos_r <= pos_of('0, fs_r, len_r);
  end

  // The row step E / Qm exceeds the non-filler length only under heavy repetition
  assign div_start = (setup_r == SU_STEP) && (eq_r >= E_W'(len_r));

  ym_divider #(
    .DIVIDEND_W(E_W),
    .DIVISOR_W(NCB_W)
  ) u_step_div (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_start(div_start),
    .i_dividend(eq_r),
    .i_bits(5'(E_W)),
    .i_divisor(len_r),
    .o_busy(div_busy),
    .o_done(div_done),
    .o_quotient(div_quotient),
    .o_remainder(div_remainder)
  );

  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] sum;
    if (setup_r == SU_STEP) begin
      step_r <= NCB_W'(eq_r);
      acc_r <= v0_r;
    end else if (setup_r == SU_DIVIDE && div_done) begin
      step_r <= div_remainder;
    end else if (setup_r == SU_ROWS) begin
      sum = POS_W'(acc_r) + POS_W'(step_r);
      acc_r <= (sum >= POS_W'(len_r)) ? NCB_W'(sum - POS_W'(len_r)) : NCB_W'(sum);
    end
  end

  // Walker state
  logic walk_active_r;
  logic walk_pending_r;
  vpos_t w_pos_r;
  logic [6:0] w_rem_r;
  logic [6:0] w_lane_r;
  logic [2:0] w_row_r;
  logic [E_W-1:0] round_left_r;
  logic [CREDIT_W-1:0] credit_r;

  logic issue;
  logic [NCB_W-1:0] run_room;
  logic last_run;
  logic [6:0] run_len;
  logic [NCB_W-1:0] run_p;
  logic row_end;
  logic blk_end;
  logic [E_W-1:0] next_left;
  vpos_t cut_pos;
  vpos_t end_pos;
  vpos_t next_pos;
  logic [6:0] first_count;
  logic [6:0] next_count;
  logic seg_pop;

  // Offsets of a row in one round, 64 except in the last round
  function automatic logic [6:0] round_count(input logic [E_W-1:0] left);
    return (left >= E_W'(WORD_POS)) ? 7'(WORD_POS) : 7'(left);
  endfunction

  always_ff @(posedge i_clk) begin
    if (setup_r == SU_ROWS) row_tab_r[row_cnt_r[2:0]] <= pos_of(acc_r, fs_r, len_r);
    if (issue && last_run) row_tab_r[w_row_r] <= end_pos;
  end

  // Cut the segment at the filler start and at the wrap
  assign run_room = w_pos_r.lt_fs ? w_pos_r.to_fs : w_pos_r.to_len;
  assign last_run = (NCB_W'(w_rem_r) <= run_room);
  assign run_len = last_run ? w_rem_r : 7'(run_room);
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
  assign row_end = (4'(w_row_r) == i_qm - 1'b1);
  assign next_left = round_left_r - E_W'(WORD_POS);
  assign blk_end = last_run && row_end && (round_left_r <= E_W'(WORD_POS));
  assign first_count = round_count(eq_r);
  assign next_count = row_end ? round_count(next_left) : round_count(round_left_r);

  always_comb begin
    if (i_qm == 4'd1) next_pos = end_pos;
    else if (row_end) next_pos = row_tab_r[0];
    else next_pos = row_tab_r[w_row_r+1'b1];
  end

  assign issue = walk_active_r && (credit_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      walk_active_r <= 1'b0;
      walk_pending_r <= 1'b0;
    end else begin
      if (i_go) walk_pending_r <= 1'b1;
      if (walk_pending_r && setup_r == SU_READY && !walk_active_r) begin
        walk_active_r <= 1'b1;
        walk_pending_r <= 1'b0;
      end else if (issue && blk_end) begin
        walk_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_pending_r && setup_r == SU_READY && !walk_active_r) begin
      w_pos_r <= row_tab_r[0];
      w_rem_r <= first_count;
      w_lane_r <= '0;
      w_row_r <= '0;
      round_left_r <= eq_r;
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

  // A segment end takes a slot of the segment FIFO until the interleaver takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      credit_r <= CREDIT_W'(SEG_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue && last_run) + CREDIT_W'(seg_pop);
    end
  end

  // Read pipeline metadata
  typedef struct packed {
    logic [5:0] offset;
    logic [6:0] len;
    logic [6:0] lane;
    logic [2:0] bank;
    logic [2:0] row;
    logic [3:0] qm;
    logic seg_end;
    logic round_end;
    logic blk_last;
    logic tb_last;
  } run_meta_t;

  // Register the run
  logic run_valid_r;
  logic [NCB_W-7:0] run_word_r;
  run_meta_t run_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      run_valid_r <= 1'b0;
    end else begin
      run_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      run_word_r <= run_p[NCB_W-1:6];
      run_meta_r.offset <= run_p[5:0];
      run_meta_r.len <= run_len;
      run_meta_r.lane <= w_lane_r;
      run_meta_r.bank <= run_p[8:6];
      run_meta_r.row <= w_row_r;
      run_meta_r.qm <= i_qm;
      run_meta_r.seg_end <= last_run;
      run_meta_r.round_end <= last_run && row_end;
      run_meta_r.blk_last <= blk_end;
      run_meta_r.tb_last <= blk_end && i_tb_last;
    end
  end

  // Read the word of the run start and, when the run crosses into it, the next word
  logic [SOFT_BANKS-1:0] re_r;
  logic [BANK_AW-1:0] raddr_r [SOFT_BANKS];
  logic rd_valid_r;
  run_meta_t rd_meta_r;
  logic [NCB_W-7:0] run_word;
  logic [NCB_W-7:0] run_word_next;
  logic run_two;

  assign run_word = run_word_r;
  assign run_word_next = run_word + 1'b1;
  assign run_two = (7'(run_meta_r.offset) + run_meta_r.len) > 7'(WORD_POS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      re_r <= '0;
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= run_valid_r;
      for (int b = 0; b < SOFT_BANKS; b++) begin
        re_r[b] <= run_valid_r && ((run_word[2:0] == 3'(b)) || (run_two && run_word_next[2:0] == 3'(b)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_valid_r) begin
      rd_meta_r <= run_meta_r;
      for (int b = 0; b < SOFT_BANKS; b++) begin
        raddr_r[b] <= (run_word[2:0] == 3'(b)) ? BANK_AW'(run_word >> 3) : BANK_AW'(run_word_next >> 3);
      end
    end
  end

  assign o_bank_re = re_r;
  assign o_bank_raddr = raddr_r;
  assign o_done = rd_valid_r && rd_meta_r.blk_last;

  // Pick the two words of the run from the read data
  logic data_valid_r;
  run_meta_t data_meta_r;
  logic pair_valid_r;
  run_meta_t pair_meta_r;
  logic [2*WORD_W-1:0] pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      data_valid_r <= 1'b0;
      pair_valid_r <= 1'b0;
    end else begin
      data_valid_r <= rd_valid_r;
      pair_valid_r <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) data_meta_r <= rd_meta_r;
    if (data_valid_r) begin
      pair_meta_r <= data_meta_r;
      pair_r <= {i_bank_rdata[data_meta_r.bank+1'b1], i_bank_rdata[data_meta_r.bank]};
    end
  end

  // Extract the run from the start offset
  logic ext_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */ // offset and bank are spent by the earlier stages
  run_meta_t ext_meta_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WORD_W-1:0] ext_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      ext_valid_r <= 1'b0;
    end else begin
      ext_valid_r <= pair_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      ext_meta_r <= pair_meta_r;
      ext_r <= WORD_W'(pair_r >> {pair_meta_r.offset, 3'b000});
    end
  end

  // Place the run at its lanes of the segment
  logic [WORD_W-1:0] seg_acc_r;
  logic [WORD_W-1:0] placed;
  logic [WORD_W-1:0] seg_word;
  logic [2*WORD_W-1:0] rotated;
  logic [6:0] run_hi;

  assign rotated = {ext_r, ext_r} << {ext_meta_r.lane[5:0], 3'b000};
  assign run_hi = ext_meta_r.lane + ext_meta_r.len;

  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      logic in_run;
      in_run = (7'(l) >= ext_meta_r.lane) && (7'(l) < run_hi);
      placed[l*LLR_W+:LLR_W] = rotated[WORD_W+l*LLR_W+:LLR_W];
      seg_word[l*LLR_W+:LLR_W] = in_run ? placed[l*LLR_W+:LLR_W] : seg_acc_r[l*LLR_W+:LLR_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      seg_acc_r <= '0;
    end else if (ext_valid_r) begin
      seg_acc_r <= ext_meta_r.seg_end ? '0 : seg_word;
    end
  end

  // Queue the segments toward the interleaver
  logic seg_fifo_ready;
  logic [CREDIT_W-1:0] seg_count;
  logic [WORD_W+7+3+4+3-1:0] seg_out;

  ym_fifo #(
    .WIDTH(WORD_W + 7 + 3 + 4 + 3),
    .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(ext_valid_r && ext_meta_r.seg_end),
    .o_ready(seg_fifo_ready),
    .i_data({seg_word, run_hi, ext_meta_r.row, ext_meta_r.qm, ext_meta_r.round_end,
             ext_meta_r.blk_last, ext_meta_r.tb_last}),
    .o_valid(o_seg_valid),
    .i_ready(i_seg_ready),
    .o_data(seg_out),
    .o_count(seg_count)
  );

  assign {o_seg_data, o_seg_count, o_seg_row, o_seg_qm, o_seg_round_end, o_seg_blk_last,
          o_seg_tb_last} = seg_out;
  assign seg_pop = o_seg_valid && i_seg_ready;

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_div;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_div = ^div_quotient ^ div_busy;

  a_run_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    issue |-> 32'(run_p) + 32'(run_len) <= 32'(i_ncb) && run_len != '0);
  a_run_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    issue |-> 32'(w_lane_r) + 32'(run_len) <= WORD_POS);
  a_walker_distances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    walk_active_r |-> w_pos_r.v < len_r && w_pos_r.to_len == len_r - w_pos_r.v
                      && w_pos_r.lt_fs == (w_pos_r.v < fs_r)
                      && (!w_pos_r.lt_fs || w_pos_r.to_fs == fs_r - w_pos_r.v));
  a_seg_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    ext_valid_r && ext_meta_r.seg_end |-> seg_fifo_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    32'(credit_r) + 32'(seg_count) <= SEG_DEPTH);
  a_qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    setup_r == SU_GEOM |-> i_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_setup |-> setup_r == SU_IDLE && !walk_active_r && !walk_pending_r);
  a_len_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    setup_r == SU_STEP |-> len_r != '0 && eq_r != '0);
`endif

endmodule
