// Transport-block CRC over output beats

module ym_crc_tb
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Beats in stream order, as accepted downstream
  input  logic i_beat_valid,
  input  logic [AXI_DATA_W-1:0] i_beat,
  input  logic i_last,
  input  logic i_crc24,

  // Check result, one per transport block
  output logic o_valid,
  output logic o_ok
);

  localparam int unsigned IN24_W = AXI_DATA_W + 24;
  localparam int unsigned IN16_W = AXI_DATA_W + 16;
  localparam logic [23:0] POLY24 = 24'h864CFB;
  localparam logic [15:0] POLY16 = 16'h1021;

  // Dependence of each register bit, after one beat, on the old register and
  // the beat, found by running the serial shift symbolically
  function automatic logic [24*IN24_W-1:0] crc24_masks();
    logic [IN24_W-1:0] dep [24];
    logic [IN24_W-1:0] fb;
    logic [24*IN24_W-1:0] out;
    for (int k = 0; k < 24; k++) dep[k] = IN24_W'(1) << (AXI_DATA_W + k);
    for (int i = 0; i < AXI_DATA_W; i++) begin
      fb = dep[23] ^ (IN24_W'(1) << i);
      for (int k = 23; k > 0; k--) dep[k] = dep[k-1];
      dep[0] = '0;
      for (int k = 0; k < 24; k++) if (POLY24[k]) dep[k] = dep[k] ^ fb;
    end
    for (int k = 0; k < 24; k++) out[k*IN24_W+:IN24_W] = dep[k];
    return out;
  endfunction

  function automatic logic [16*IN16_W-1:0] crc16_masks();
    logic [IN16_W-1:0] dep [16];
    logic [IN16_W-1:0] fb;
    logic [16*IN16_W-1:0] out;
    for (int k = 0; k < 16; k++) dep[k] = IN16_W'(1) << (AXI_DATA_W + k);
    for (int i = 0; i < AXI_DATA_W; i++) begin
      fb = dep[15] ^ (IN16_W'(1) << i);
      for (int k = 15; k > 0; k--) dep[k] = dep[k-1];
      dep[0] = '0;
      for (int k = 0; k < 16; k++) if (POLY16[k]) dep[k] = dep[k] ^ fb;
    end
    for (int k = 0; k < 16; k++) out[k*IN16_W+:IN16_W] = dep[k];
    return out;
  endfunction

  localparam logic [24*IN24_W-1:0] MASK24 = crc24_masks();
  localparam logic [16*IN16_W-1:0] MASK16 = crc16_masks();

  // Register the beat, then update both remainders
  logic in_valid_r;
  logic [AXI_DATA_W-1:0] in_beat_r;
  logic in_last_r;
  logic in_crc24_r;
  logic [23:0] crc24_r;
  logic [15:0] crc16_r;
  logic [23:0] crc24_next;
  logic [15:0] crc16_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      in_beat_r <= i_beat;
      in_last_r <= i_last;
      in_crc24_r <= i_crc24;
    end
  end

  always_comb begin
    for (int k = 0; k < 24; k++) begin
      crc24_next[k] = ^(MASK24[k*IN24_W+:IN24_W] &{crc24_r, in_beat_r});
    end
    for (int k = 0; k < 16; k++) begin
      crc16_next[k] = ^(MASK16[k*IN16_W+:IN16_W] &{crc16_r, in_beat_r});
    end
  end

  // A zero remainder of data, parity and zero padding means the block passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      crc24_r <= '0;
      crc16_r <= '0;
      o_valid <= 1'b0;
      o_ok <= 1'b0;
    end else begin
      o_valid <= in_valid_r && in_last_r;
      if (in_valid_r) begin
        crc24_r <= in_last_r ? '0 : crc24_next;
        crc16_r <= in_last_r ? '0 : crc16_next;
        if (in_last_r) o_ok <= in_crc24_r ? (crc24_next == '0) : (crc16_next == '0);
      end
    end
  end

`ifndef SYNTHESIS
  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n || i_clr |=> !o_valid && !o_ok);
`endif

endmodule
