// Encoder codeword buffer

module ym_enc_cwbuf
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  localparam int unsigned POS_W = NCB_W
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Column write in ascending position order
  input  logic i_col_valid,
  input  logic i_col_side,
  input  logic [POS_W-1:0] i_col_position,
  input  logic [ZC_W-1:0] i_col_zc,
  input  logic [Z_MAX-1:0] i_col_data,
  input  logic i_col_last,
  output logic o_done,
  output logic o_done_side,

  // Read of two adjacent words
  input  logic i_rd_en,
  input  logic i_rd_side,
  input  logic [7:0] i_rd_word,
  output logic [2*ENC_SEG_BITS-1:0] o_rd_data
);

  localparam int unsigned WORD_BITS = ENC_SEG_BITS;
  localparam int unsigned BANKS = ENC_CW_BANKS;
  localparam int unsigned LINE_W = BANKS * WORD_BITS;
  localparam int unsigned OFFSET_W = $clog2(WORD_BITS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned WORD_IDX_W = POS_W - OFFSET_W;
  localparam int unsigned WORDS = (CB_COLS * Z_MAX + WORD_BITS - 1) / WORD_BITS;
  localparam int unsigned BANK_ROWS = (WORDS + BANKS) / BANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned DEPTH = 2 << BANK_ROW_W;

  logic rst;

  assign rst = !i_rst_n || i_clr;

  // Stage 1: place the column at its bit offset
  logic align_valid_r;
  logic align_side_r;
  logic align_last_r;
  logic align_partial_r;
  logic [WORD_IDX_W-1:0] align_word_r;
  logic [BANK_W:0] align_complete_r;
  logic [LINE_W-1:0] align_line_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      align_valid_r <= 1'b0;
    end else begin
      align_valid_r <= i_col_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_col_valid) begin
      logic [POS_W:0] column_end;
      column_end = (POS_W + 1)'(i_col_position) + (POS_W + 1)'(i_col_zc);
      align_side_r <= i_col_side;
      align_last_r <= i_col_last;
      align_partial_r <= (column_end[OFFSET_W-1:0] != '0);
      align_word_r <= i_col_position[POS_W-1:OFFSET_W];
      align_complete_r <= (BANK_W + 1)'(column_end[POS_W:OFFSET_W] - (WORD_IDX_W + 1)'(i_col_position[POS_W-1:OFFSET_W]));
      align_line_r <= LINE_W'(i_col_data) << i_col_position[OFFSET_W-1:0];
    end
  end

  // Stage 2: merge the carried word and route the words to their banks. The word that the
  // column leaves unfinished is carried in flops and written whole with the next column,
  // because the macros have no write mask. The block's last column writes it as it is.
  logic [WORD_BITS-1:0] carry_r;
  logic [LINE_W-1:0] line;
  logic [WORD_BITS-1:0] line_word [BANKS];

  always_comb begin
    line = align_line_r;
    line[WORD_BITS-1:0] = line[WORD_BITS-1:0] | carry_r;
    for (int k = 0; k < int'(BANKS); k++) line_word[k] = line[k*WORD_BITS+:WORD_BITS];
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      carry_r <= '0;
    end else if (align_valid_r) begin
      carry_r <= align_last_r ? '0 : line_word[align_complete_r[BANK_W-1:0]];
    end
  end

  logic [BANKS-1:0] bank_we_r;
  logic [BANK_ROW_W:0] bank_waddr_r [BANKS];
  logic [WORD_BITS-1:0] bank_wdata_r [BANKS];

  always_ff @(posedge i_clk) begin
    if (rst) begin
      bank_we_r <= '0;
      o_done <= 1'b0;
    end else begin
      for (int b = 0; b < int'(BANKS); b++) begin
        logic [BANK_W-1:0] k;
        k = BANK_W'(b) - align_word_r[BANK_W-1:0];
        bank_we_r[b] <= align_valid_r &&
                        (((BANK_W + 1)'(k) < align_complete_r) ||
                         (align_last_r && align_partial_r && ((BANK_W + 1)'(k) == align_complete_r)));
      end
      o_done <= align_valid_r && align_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < int'(BANKS); b++) begin
      logic [BANK_W-1:0] k;
      logic [BANK_ROW_W-1:0] row;
      k = BANK_W'(b) - align_word_r[BANK_W-1:0];
      row = BANK_ROW_W'(align_word_r >> BANK_W) + BANK_ROW_W'(BANK_W'(b) < align_word_r[BANK_W-1:0]);
      bank_waddr_r[b] <= {align_side_r, row};
      bank_wdata_r[b] <= line_word[k];
    end
    o_done_side <= align_side_r;
  end

  // Read both words from their banks
  logic [BANK_W-1:0] read_bank;
  logic [BANK_ROW_W-1:0] read_row;
  logic [BANK_W-1:0] read_bank_r;
  logic read_valid_r;
  logic [WORD_BITS-1:0] bank_rdata [BANKS];

  assign read_bank = i_rd_word[BANK_W-1:0];
  assign read_row = BANK_ROW_W'(i_rd_word >> BANK_W);

  for (genvar b = 0; b < int'(BANKS); b++) begin : g_bank
    logic read_en;
    logic [BANK_ROW_W-1:0] row;

    assign read_en = i_rd_en && ((read_bank == BANK_W'(b)) || (read_bank + 1'b1 == BANK_W'(b)));
    assign row = read_row + BANK_ROW_W'((b == 0) && (read_bank == BANK_W'(BANKS - 1)));

    ym_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(DEPTH)
    ) u_ram (
      .i_clk(i_clk),
      .i_we(bank_we_r[b]),
      .i_waddr(bank_waddr_r[b]),
      .i_wdata(bank_wdata_r[b]),
      .i_re(read_en),
      .i_raddr({i_rd_side, row}),
      .o_rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_rd_en;
    end
    read_bank_r <= read_bank;
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) o_rd_data <= {bank_rdata[read_bank_r+1'b1], bank_rdata[read_bank_r]};
  end

`ifndef SYNTHESIS
  a_column_words :
  assert property (@(posedge i_clk) disable iff (rst) align_valid_r |-> (align_complete_r < (BANK_W + 1)'(BANKS)));

  a_read_range :
  assert property (@(posedge i_clk) disable iff (rst) i_rd_en |-> (32'(i_rd_word) < WORDS));

  a_write_range :
  assert property (@(posedge i_clk) disable iff (rst)
    align_valid_r |-> (32'(align_word_r) + 32'(align_complete_r) <= WORDS));
`endif

endmodule
