// Encoder core reset in its first cycle

module ym_enc_core_reset_first
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,
  input  logic i_info_we,
  input  logic i_info_side,
  input  logic [4:0] i_info_col,
  input  logic [Z_MAX-1:0] i_info_data,
  input  logic i_blk_valid,
  output logic o_blk_ready,
  input  ym_enc_cb_t i_blk,
  input  logic i_blk_side,
  output logic o_info_release,
  output logic o_info_release_side,
  output logic o_cw_valid,
  input  logic i_cw_ready,
  output ym_enc_cb_t o_cw,
  output logic o_cw_side,
  input  logic i_cw_release,
  input  logic i_cw_release_side,
  input  logic i_cw_rd_en,
  input  logic i_cw_rd_side,
  input  logic [7:0] i_cw_rd_word,
  output logic [2*ENC_SEG_BITS-1:0] o_cw_rd_data
);

  // Hold the core in reset in the first cycle. The proof keeps this initial value and starts
  // every other register of the original design unknown.
  logic first_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  assign rst_n = i_rst_n && !first_r;

  ym_enc_core #(
    .Z_MAX(Z_MAX)
  ) u_core (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_srst_clear(i_srst_clear),
    .i_info_we(i_info_we),
    .i_info_side(i_info_side),
    .i_info_col(i_info_col),
    .i_info_data(i_info_data),
    .i_blk_valid(i_blk_valid),
    .o_blk_ready(o_blk_ready),
    .i_blk(i_blk),
    .i_blk_side(i_blk_side),
    .o_info_release(o_info_release),
    .o_info_release_side(o_info_release_side),
    .o_cw_valid(o_cw_valid),
    .i_cw_ready(i_cw_ready),
    .o_cw(o_cw),
    .o_cw_side(o_cw_side),
    .i_cw_release(i_cw_release),
    .i_cw_release_side(i_cw_release_side),
    .i_cw_rd_en(i_cw_rd_en),
    .i_cw_rd_side(i_cw_rd_side),
    .i_cw_rd_word(i_cw_rd_word),
    .o_cw_rd_data(o_cw_rd_data)
  );

endmodule
