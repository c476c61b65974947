// Encoder core column writer

module ym_enc_core_wr
  import ym_pkg::*;
  import ym_enc_core_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Blocks waiting for their columns, by side, taken in side order
  input  logic [1:0] i_pending,
  output logic o_take,
  output logic o_take_tag,
  input  logic [ZC_W-1:0] i_zc [2],
  input  logic [1:0] i_bg2,
  input  logic [1:0] i_info_side,
  input  logic [1:0] i_no_ext,

  // Information buffer, copy port
  output logic o_info_rd_en,
  output logic o_info_rd_side,
  output logic [4:0] o_info_rd_col,
  input  logic [Z_MAX-1:0] i_info_rd_data,
  output logic o_info_done,
  output logic o_info_done_tag,

  // Core parity columns
  input  logic [PARITY_COLS-1:0][Z_MAX-1:0] i_parity,
  input  logic i_parity_valid,
  input  logic i_parity_tag,
  output logic o_parity_free,

  // Extension parity columns
  input  logic i_ext_valid,
  input  logic i_ext_last,
  input  logic [Z_MAX-1:0] i_ext_data,
  output logic o_ext_pop,

  // Circular-buffer column to the codeword buffer
  output logic o_col_valid,
  output logic o_col_side,
  output logic [POS_W-1:0] o_col_position,
  output logic [ZC_W-1:0] o_col_zc,
  output logic [Z_MAX-1:0] o_col_data,
  output logic o_col_last
);

  typedef enum logic [1:0] {
    SRC_INFO,
    SRC_PARITY,
    SRC_EXT
  } source_e;

  logic rst;

  assign rst = !i_rst_n || i_clr;

  // Next column of the block
  logic active_r;
  logic tag_r;
  logic next_tag_r;
  logic [COL_W-1:0] column_r;
  logic [POS_W-1:0] position_r;

  // Column ranges of the block's graph
  logic [COL_W-1:0] info_end;
  logic [COL_W-1:0] parity_end;
  logic [COL_W-1:0] parity_column;
  logic in_info;
  logic in_parity;

  assign info_end = COL_W'(info_columns(i_bg2[tag_r]) - 2);
  assign parity_end = COL_W'(info_columns(i_bg2[tag_r]) + 2);
  assign parity_column = column_r - info_end;
  assign in_info = column_r < info_end;
  assign in_parity = !in_info && (column_r < parity_end);

  // Write a column when its data is there. An extension column follows another only after a
  // cycle, so that the head of the result queue is the one the next stage takes.
  logic col_valid_r;
  source_e col_source_r;
  logic ready;
  logic go;
  logic last;
  logic take;

  always_comb begin
    if (in_info) ready = 1'b1;
    else if (in_parity) ready = i_parity_valid && (i_parity_tag == tag_r);
    else ready = i_ext_valid && !(col_valid_r && (col_source_r == SRC_EXT));
  end

  assign go = active_r && ready;
  assign last = in_parity ? ((parity_column == COL_W'(PARITY_COLS - 1)) && i_no_ext[tag_r]) :
                (!in_info && i_ext_last);
  assign take = i_pending[next_tag_r] && (!active_r || (go && last));

  always_ff @(posedge i_clk) begin
    if (rst) begin
      active_r <= 1'b0;
      tag_r <= 1'b0;
      next_tag_r <= 1'b0;
      column_r <= '0;
      position_r <= '0;
    end else if (take) begin
      active_r <= 1'b1;
      tag_r <= next_tag_r;
      next_tag_r <= !next_tag_r;
      column_r <= '0;
      position_r <= '0;
    end else if (go) begin
      if (last) active_r <= 1'b0;
      column_r <= column_r + 1'b1;
      position_r <= position_r + POS_W'(i_zc[tag_r]);
    end
  end

  assign o_take = take;
  assign o_take_tag = next_tag_r;

  // Copy systematic columns through the second read port
  assign o_info_rd_en = go && in_info;
  assign o_info_rd_side = i_info_side[tag_r];
  assign o_info_rd_col = 5'(column_r + COL_W'(2));

  always_ff @(posedge i_clk) begin
    if (rst) begin
      o_info_done <= 1'b0;
    end else begin
      o_info_done <= go && in_info && (column_r == info_end - 1'b1);
    end
    o_info_done_tag <= tag_r;
  end

  // Data stage
  logic [PARITY_IDX_W-1:0] col_parity_idx_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      col_valid_r <= 1'b0;
    end else begin
      col_valid_r <= go;
    end
    if (go) begin
      if (in_info) col_source_r <= SRC_INFO;
      else if (in_parity) col_source_r <= SRC_PARITY;
      else col_source_r <= SRC_EXT;
      col_parity_idx_r <= PARITY_IDX_W'(parity_column);
      o_col_side <= tag_r;
      o_col_position <= position_r;
      o_col_zc <= i_zc[tag_r];
      o_col_last <= last;
    end
  end

  always_comb begin
    case (col_source_r)
      SRC_PARITY: o_col_data = i_parity[col_parity_idx_r];
      SRC_EXT: o_col_data = i_ext_data;
      default: o_col_data = i_info_rd_data;
    endcase
  end

  assign o_col_valid = col_valid_r;
  assign o_ext_pop = col_valid_r && (col_source_r == SRC_EXT);
  assign o_parity_free = col_valid_r && (col_source_r == SRC_PARITY) &&
                         (col_parity_idx_r == PARITY_IDX_W'(PARITY_COLS - 1));

`ifndef SYNTHESIS
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (rst) take |-> i_pending[next_tag_r]);

  // The parity columns stay until their last one is read
  a_parity_stable :
  assert property (@(posedge i_clk) disable iff (rst)
    col_valid_r && (col_source_r == SRC_PARITY) |-> i_parity_valid && (i_parity_tag == o_col_side));

  a_ext_present :
  assert property (@(posedge i_clk) disable iff (rst) o_ext_pop |-> i_ext_valid);

  a_column_range :
  assert property (@(posedge i_clk) disable iff (rst) active_r |-> (column_r < COL_W'(CB_COLS)));
`endif

endmodule
