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

  localparam int unsigned SEG_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(SEG_DEPTH + 1);

  // Walk the block's positions in de-interleaver row order
  logic walk_pending_r;
  logic walk_load;
  logic walking;
  logic [CREDIT_W-1:0] credit_r;
  logic seg_pop;

  logic issue;
  logic [NCB_W-1:0] run_p;
  logic [6:0] run_len;
  logic [6:0] run_lane;
  logic [2:0] run_row;
  logic seg_end;
  logic round_end;
  logic blk_end;

  ym_rm_select #(
    .LANES(WORD_POS)
  ) u_select (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_start(i_setup),
    .i_bg2(i_bg2),
    .i_zc(i_zc),
    .i_kprime(i_kprime),
    .i_ncb(i_ncb),
    .i_k0(i_k0),
    .i_e(i_e),
    .i_qm(i_qm),
    /* verilator lint_off PINCONNECTEMPTY */
    // The next setup waits for the last read of the block anyway
    .o_idle(),
    /* verilator lint_on PINCONNECTEMPTY */
    .i_go(walk_pending_r),
    .o_load(walk_load),
    .o_walking(walking),
    /* verilator lint_off PINCONNECTEMPTY */
    // Qm is held at the input for the whole block
    .o_qm(),
    /* verilator lint_on PINCONNECTEMPTY */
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

  // Start the walk once every drained word is in the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      walk_pending_r <= 1'b0;
    end else begin
      if (i_go) walk_pending_r <= 1'b1;
      if (walk_load) walk_pending_r <= 1'b0;
    end
  end

  // A segment end takes a slot of the segment FIFO until the interleaver takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      credit_r <= CREDIT_W'(SEG_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(issue && seg_end) + CREDIT_W'(seg_pop);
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
      run_meta_r.lane <= run_lane;
      run_meta_r.bank <= run_p[8:6];
      run_meta_r.row <= run_row;
      run_meta_r.qm <= i_qm;
      run_meta_r.seg_end <= seg_end;
      run_meta_r.round_end <= round_end;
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
  a_run_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    issue |-> 32'(run_p) + 32'(run_len) <= 32'(i_ncb));
  a_seg_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    ext_valid_r && ext_meta_r.seg_end |-> seg_fifo_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    32'(credit_r) + 32'(seg_count) <= SEG_DEPTH);
  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_setup |-> !walking && !walk_pending_r);
`endif

endmodule
