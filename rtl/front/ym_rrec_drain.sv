// Column-order drain of the soft buffer

module ym_rrec_drain
  import ym_pkg::*;
#(
  parameter int unsigned NWORDS = 396,
  parameter int unsigned BANK_DEPTH = 198
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  input  logic i_start,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [CB_COLS-1:0] i_map,
  input  logic [NWORDS-1:0] i_word_valid,
  input  logic [COL_W-1:0] i_ext_base,
  input  logic i_ext_en,
  output logic o_done,

  // Soft-buffer read ports, one per bank, yielding to the banks the fill reads
  input  logic [1:0] i_bank_busy,
  output logic [1:0] o_re,
  output logic [$clog2(BANK_DEPTH)-1:0] o_raddr [2],
  input  logic [WORD_W-1:0] i_rdata [2],

  // Drained words
  output logic o_word_valid,
  input  logic i_word_ready,
  output ym_word_t o_word
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned BADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WIDX_W = $clog2(NWORDS + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned WIDX_SPAN = 1 << WIDX_W;

  // Column iterator
  logic act_r;
  logic [COL_W-1:0] col_r;
  logic [POS_W-1:0] base_r;
  logic [WSEL_W-1:0] word_r;
  logic [WSEL_W:0] nw;

  // Read stage
  logic d1_valid_r;
  logic [5:0] d1_offset_r;
  logic d1_swap_r;
  logic d1_lo_valid_r;
  logic d1_hi_valid_r;
  logic signed [ZC_W:0] d1_limit_r;
  logic [COL_W-1:0] d1_col_r;
  logic [WSEL_W-1:0] d1_word_r;
  logic d1_col_last_r;
  logic d1_blk_last_r;

  logic [CB_COLS-1:0] above;
  logic has_next;
  logic [COL_W-1:0] col_next;
  logic [POS_W-1:0] base_next;
  logic [$clog2(OUT_DEPTH+1)-1:0] fifo_count;
  logic fifo_ready;
  logic issue;
  logic col_open;
  logic [1:0] bank_need;
  logic col_end;
  logic [POS_W-1:0] pos;
  logic [WIDX_W-1:0] word_lo;
  logic [WIDX_W-1:0] word_hi;
  logic hi_in_range;
  logic hi_need;
  logic [WIDX_SPAN-1:0] word_valid_pad;
  logic [WORD_W-1:0] lo_data;
  logic [WORD_W-1:0] hi_data;
  logic [2*WORD_W-1:0] pair;
  logic [WORD_W-1:0] aligned;
  ym_word_t out_word;

  assign nw = words_per_col(i_zc);

  // Find the next column to drain
  always_comb begin
    for (int c = 0; c < CB_COLS; c++) above[c] = i_map[c] && (COL_W'(c) > col_r);
    has_next = |above;
    col_next = col_r;
    for (int c = CB_COLS - 1; c >= 0; c--) begin
      if (above[c]) col_next = COL_W'(c);
    end
  end

  assign base_next = POS_W'(col_next) * POS_W'(i_zc);

  // Issue one word while the output buffer has room for every word in flight.
  // Extension columns wait for i_ext_en, and a word waits while the fill reads
  // one of its banks.
  assign col_open = i_ext_en || (col_r < i_ext_base);
  assign issue = act_r && ((32'(fifo_count) + 32'(d1_valid_r)) < OUT_DEPTH) && col_open &&
                 ((bank_need & i_bank_busy) == '0);
  assign col_end = ({1'b0, word_r} == nw - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      act_r <= 1'b0;
      col_r <= '0;
      base_r <= '0;
      word_r <= '0;
    end else if (i_start) begin
      act_r <= 1'b1;
      col_r <= '0;
      base_r <= '0;
      word_r <= '0;
    end else if (issue) begin
      if (col_end) begin
        word_r <= '0;
        col_r <= col_next;
        base_r <= base_next;
        act_r <= has_next;
      end else begin
        word_r <= word_r + 1'b1;
      end
    end
  end

  assign o_done = issue && col_end && !has_next;

  // Read the two soft-buffer words under the column word
  assign pos = base_r + POS_W'({word_r, 6'b0});
  assign word_lo = WIDX_W'(pos >> 6);
  assign word_hi = word_lo + 1'b1;
  assign hi_in_range = (word_hi < WIDX_W'(NWORDS));
  assign hi_need = hi_in_range && (pos[5:0] != '0);

  // Pad the valid bits to every word index, so that a read past the last word gives 0
  assign word_valid_pad = WIDX_SPAN'(i_word_valid);

  // Banks of the words under the column word; an aligned one needs only its own
  always_comb begin
    bank_need = '0;
    bank_need[word_lo[0]] = 1'b1;
    bank_need[word_hi[0]] = bank_need[word_hi[0]] || hi_need;
  end

  always_comb begin
    o_re = '0;
    o_raddr[0] = '0;
    o_raddr[1] = '0;
    if (issue) begin
      o_re[word_lo[0]] = 1'b1;
      o_raddr[word_lo[0]] = BADDR_W'(word_lo >> 1);
      o_re[word_hi[0]] = hi_need;
      o_raddr[word_hi[0]] = BADDR_W'(word_hi >> 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      d1_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      d1_offset_r <= pos[5:0];
      d1_swap_r <= word_lo[0];
      d1_lo_valid_r <= word_valid_pad[word_lo];
      d1_hi_valid_r <= hi_need && word_valid_pad[word_hi];
      d1_limit_r <= $signed({1'b0, i_zc}) - $signed((ZC_W + 1)'({word_r, 6'b0}));
      d1_col_r <= col_r;
      d1_word_r <= word_r;
      d1_col_last_r <= col_end;
      d1_blk_last_r <= col_end && !has_next;
    end
  end

  // Re-align the column word and clear lanes past Zc
  assign lo_data = !d1_lo_valid_r ? '0 : (d1_swap_r ? i_rdata[1] : i_rdata[0]);
  assign hi_data = !d1_hi_valid_r ? '0 : (d1_swap_r ? i_rdata[0] : i_rdata[1]);
  assign pair = {hi_data, lo_data} >> {d1_offset_r, 3'b0};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      aligned[l*LLR_W+:LLR_W] = ($signed((ZC_W + 1)'(l)) < d1_limit_r) ? pair[l*LLR_W+:LLR_W] : '0;
    end
    out_word.data = aligned;
    out_word.col = d1_col_r;
    out_word.word = d1_word_r;
    out_word.col_last = d1_col_last_r;
    out_word.blk_last = d1_blk_last_r;
  end

  ym_fifo #(
    .WIDTH($bits(ym_word_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(d1_valid_r),
    .o_ready(fifo_ready),
    .i_data(out_word),
    .o_valid(o_word_valid),
    .i_ready(i_word_ready),
    .o_data(o_word),
    .o_count(fifo_count)
  );

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d1_valid_r |-> fifo_ready);
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> word_lo < WIDX_W'(NWORDS));
  a_kernel_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_map[0] && !act_r);
  a_no_bank_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_re & i_bank_busy) == '0);
  a_ext_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_ext_en || col_r < i_ext_base);
`endif

endmodule
