// Drained columns to export-buffer words

module ym_soft_pack
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned BANK_DEPTH = 50,
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Lifting size of the granted block, held through the drain
  input  logic [ZC_W-1:0] i_zc,

  // Columns in ascending order
  input  logic i_col_valid,
  input  logic [Z_MAX*LLR_W-1:0] i_col_data,
  input  logic [COL_W-1:0] i_col_index,
  input  logic i_col_last,

  // Bank writes
  output logic [SOFT_BANKS-1:0] o_bank_we,
  output logic [BANK_AW-1:0] o_bank_addr [SOFT_BANKS],
  output logic [WORD_W-1:0] o_bank_wdata [SOFT_BANKS],

  // Last word of the drain written
  output logic o_done,
  output logic o_busy
);

  // Words a column can touch: its own plus one shared with a neighbour
  localparam int unsigned SPAN = (Z_MAX + WORD_POS - 1) / WORD_POS + 1;
  localparam int unsigned WIDX_W = NCB_W - 6;
  localparam int unsigned SHIFT_W = SPAN * WORD_W;

  // Place the column at its lane offset within its words. The column arrives registered,
  // so the base multiply and the shift share one stage.
  logic valid2_r;
  logic last2_r;
  logic [SHIFT_W-1:0] words2_r;
  logic [WIDX_W-1:0] first2_r;
  logic [WIDX_W-1:0] final2_r;
  logic [5:0] offset2_r;
  logic [NCB_W-1:0] base;
  logic [NCB_W-1:0] base_end;

  assign base = NCB_W'(i_col_index - COL_W'(2)) * NCB_W'(i_zc);
  assign base_end = base + NCB_W'(i_zc) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      valid2_r <= 1'b0;
      last2_r <= 1'b0;
    end else begin
      valid2_r <= i_col_valid;
      last2_r <= i_col_valid && i_col_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_col_valid) begin
      words2_r <= SHIFT_W'(i_col_data) << {base[5:0], 3'b000};
      first2_r <= WIDX_W'(base >> 6);
      final2_r <= WIDX_W'(base_end >> 6);
      offset2_r <= base[5:0];
    end
  end

  // Hold each column for one more column, so that the word it shares with the next one is
  // written whole. The macros have no write mask.
  logic hold_valid_r;
  logic hold_last_r;
  logic [SHIFT_W-1:0] hold_words_r;
  logic [WIDX_W-1:0] hold_first_r;
  logic [WIDX_W-1:0] hold_final_r;
  logic shared;
  logic [WORD_W-1:0] hold_tail;
  logic [WORD_W-1:0] merged;
  logic [WIDX_W-1:0] hold_count;
  logic flush;

  assign shared = hold_valid_r && valid2_r && (first2_r == hold_final_r);
  assign hold_count = hold_final_r - hold_first_r;

  // Select the last word of the held column
  always_comb begin
    hold_tail = '0;
    for (int k = 0; k < SPAN; k++) begin
      if (hold_count == WIDX_W'(k)) hold_tail = hold_words_r[k*WORD_W+:WORD_W];
    end
  end

  assign flush = hold_valid_r && hold_last_r;

  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      merged[l*LLR_W+:LLR_W] = (6'(l) < offset2_r) ? hold_tail[l*LLR_W+:LLR_W] : words2_r[l*LLR_W+:LLR_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      hold_valid_r <= 1'b0;
      hold_last_r <= 1'b0;
    end else if (valid2_r) begin
      hold_valid_r <= 1'b1;
      hold_last_r <= last2_r;
    end else if (flush) begin
      hold_valid_r <= 1'b0;
      hold_last_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      hold_words_r <= words2_r;
      if (shared) hold_words_r[WORD_W-1:0] <= merged;
      hold_first_r <= first2_r;
      hold_final_r <= final2_r;
    end
  end

  // Write the held column, less its last word when the next column continues it, spread
  // over the banks by word index modulo 8
  logic [SOFT_BANKS-1:0] we_r;
  logic [BANK_AW-1:0] addr_r [SOFT_BANKS];
  logic [WORD_W-1:0] wdata_r [SOFT_BANKS];
  logic done_r;
  logic write;
  logic [WIDX_W-1:0] write_count;

  assign write = hold_valid_r && (valid2_r || flush);
  assign write_count = hold_count + WIDX_W'(!shared);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      we_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= flush;
      for (int b = 0; b < SOFT_BANKS; b++) begin
        logic [2:0] k;
        k = 3'(b) - hold_first_r[2:0];
        we_r[b] <= write && (WIDX_W'(k) < write_count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < SOFT_BANKS; b++) begin
      logic [2:0] k;
      logic [WIDX_W-1:0] word;
      k = 3'(b) - hold_first_r[2:0];
      word = hold_first_r + WIDX_W'(k);
      addr_r[b] <= BANK_AW'(word >> 3);
      wdata_r[b] <= '0;
      for (int w = 0; w < SPAN; w++) begin
        if (k == 3'(w)) wdata_r[b] <= hold_words_r[w*WORD_W+:WORD_W];
      end
    end
  end

  assign o_bank_we = we_r;
  assign o_bank_addr = addr_r;
  assign o_bank_wdata = wdata_r;
  assign o_done = done_r;
  assign o_busy = valid2_r || hold_valid_r || (we_r != '0);

`ifndef SYNTHESIS
  a_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    valid2_r |-> 32'(final2_r - first2_r) < SPAN);
  a_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    valid2_r && hold_valid_r |-> first2_r >= hold_final_r && !hold_last_r);
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    write |-> 32'(write_count) <= SOFT_BANKS && 32'(write_count) <= SPAN);
  a_zc_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_col_valid |-> i_zc != '0);
`endif

endmodule
