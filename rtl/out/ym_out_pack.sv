// Output bit gearbox

module ym_out_pack
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Column bits in stream order, lanes at or above i_count zero
  input  logic i_valid,
  output logic o_ready,
  input  logic [Z_MAX-1:0] i_data,
  input  logic [ZC_W-1:0] i_count,
  input  logic i_flush,

  // 512-bit beats in stream order; the flush beat ends the transport block
  output logic o_valid,
  input  logic i_ready,
  output logic [AXI_DATA_W-1:0] o_beat,
  output logic o_last
);

  localparam int unsigned WIN_W = AXI_DATA_W + Z_MAX;
  localparam int unsigned POS_W = $clog2(AXI_DATA_W);

  logic advance;
  logic skid_ready;

  // Stage 1: place the chunk in the stream
  logic [POS_W-1:0] fill_r;
  logic s1_valid_r;
  logic [Z_MAX-1:0] s1_data_r;
  logic [POS_W-1:0] s1_pos_r;
  logic s1_emit_r;
  logic s1_flush_r;
  logic [POS_W:0] fill_sum;

  assign advance = skid_ready;
  assign o_ready = advance;
  assign fill_sum = {1'b0, fill_r} + (POS_W + 1)'(i_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      fill_r <= '0;
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= i_valid;
      if (i_valid) fill_r <= i_flush ? '0 : fill_sum[POS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && i_valid) begin
      s1_data_r <= i_data;
      s1_pos_r <= fill_r;
      s1_emit_r <= fill_sum[POS_W] || i_flush;
      s1_flush_r <= i_flush;
    end
  end

  // Stage 2: coarse shift by multiples of 64 bits
  logic s2_valid_r;
  logic [WIN_W-1:0] s2_data_r;
  logic [5:0] s2_fine_r;
  logic s2_emit_r;
  logic s2_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && s1_valid_r) begin
      s2_data_r <= WIN_W'(s1_data_r) << {s1_pos_r[POS_W-1:6], 6'b0};
      s2_fine_r <= s1_pos_r[5:0];
      s2_emit_r <= s1_emit_r;
      s2_flush_r <= s1_flush_r;
    end
  end

  // Stage 3: fine shift, merge into the held bits and emit full beats
  logic [WIN_W-1:0] acc_r;
  logic [WIN_W-1:0] merged;

  assign merged = acc_r | (s2_data_r << s2_fine_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      acc_r <= '0;
    end else if (advance && s2_valid_r) begin
      if (s2_flush_r) acc_r <= '0;
      else if (s2_emit_r) acc_r <= merged >> AXI_DATA_W;
      else acc_r <= merged;
    end
  end

  ym_skid #(
    .WIDTH(AXI_DATA_W + 1)
  ) u_out_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(advance && s2_valid_r && s2_emit_r),
    .o_ready(skid_ready),
    .i_data({s2_flush_r, merged[AXI_DATA_W-1:0]}),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_data({o_last, o_beat})
  );

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_valid && o_ready && !i_clr |-> (32'(i_count) <= Z_MAX) && (i_flush -> (i_count == '0)));
  a_lanes_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_valid && o_ready && !i_clr |-> ((i_data >> i_count) == '0));
`endif

endmodule
