// Encoder information buffer

module ym_enc_ibuf
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,

  // Column write
  input  logic i_wr_en,
  input  logic i_wr_side,
  input  logic [4:0] i_wr_col,
  input  logic [Z_MAX-1:0] i_wr_data,

  // Circulant read port
  input  logic i_rd_a_en,
  input  logic i_rd_a_side,
  input  logic [4:0] i_rd_a_col,
  output logic [Z_MAX-1:0] o_rd_a_data,

  // Copy read port
  input  logic i_rd_b_en,
  input  logic i_rd_b_side,
  input  logic [4:0] i_rd_b_col,
  output logic [Z_MAX-1:0] o_rd_b_data
);

  localparam int unsigned DEPTH = 64;

  // Two copies give the two read ports; both take every write
  ym_ram_1r1w #(
    .WIDTH(Z_MAX),
    .DEPTH(DEPTH)
  ) u_ram_a (
    .i_clk(i_clk),
    .i_we(i_wr_en),
    .i_waddr({i_wr_side, i_wr_col}),
    .i_wdata(i_wr_data),
    .i_re(i_rd_a_en),
    .i_raddr({i_rd_a_side, i_rd_a_col}),
    .o_rdata(o_rd_a_data)
  );

  ym_ram_1r1w #(
    .WIDTH(Z_MAX),
    .DEPTH(DEPTH)
  ) u_ram_b (
    .i_clk(i_clk),
    .i_we(i_wr_en),
    .i_waddr({i_wr_side, i_wr_col}),
    .i_wdata(i_wr_data),
    .i_re(i_rd_b_en),
    .i_raddr({i_rd_b_side, i_rd_b_col}),
    .o_rdata(o_rd_b_data)
  );

endmodule
