// Beat-wide CRC with a byte-granular end

module ym_enc_in_crc
  import ym_pkg::*;
  import ym_enc_in_pkg::*;
#(
  parameter int unsigned WIDTH = 24,
  parameter logic [CRC_MAX_W-1:0] POLY = CRC24A_POLY
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Beats of one message in transmission order, bit 0 first
  input  logic i_valid,
  input  logic i_first,
  input  logic i_last,
  input  logic [AXI_DATA_W-1:0] i_data,
  input  logic [5:0] i_pad,

  // Parity, bit k the coefficient of x^k, two cycles after the last beat
  output logic o_valid,
  output logic [WIDTH-1:0] o_crc
);

  localparam int unsigned PROD_W = 2 * WIDTH - 1;
  localparam int unsigned PADS = BEAT_BYTES;
  localparam logic [CRC_MAX_W-1:0][FEED_W-1:0] BEAT_MASK = crc_feed_masks(POLY, WIDTH, AXI_DATA_W);

  // Divide by x modulo the generator, whose constant term is 1
  function automatic logic [WIDTH-1:0] times_x_inverse(input logic [WIDTH-1:0] value);
    logic [WIDTH:0] full;
    full = {1'b1, POLY[WIDTH-1:0]};
    if (value[0]) return WIDTH'(({1'b0, value} ^ full) >> 1);
    return value >> 1;
  endfunction

  // x^(-8 p) for every pad of p bytes
  function automatic logic [PADS-1:0][WIDTH-1:0] pad_powers();
    logic [PADS-1:0][WIDTH-1:0] table_out;
    logic [WIDTH-1:0] power;
    power = WIDTH'(1);
    for (int p = 0; p < int'(PADS); p++) begin
      table_out[p] = power;
      for (int i = 0; i < 8; i++) power = times_x_inverse(power);
    end
    return table_out;
  endfunction

  // Bit j of x^k modulo the generator for every product term k
  function automatic logic [WIDTH-1:0][PROD_W-1:0] reduce_masks();
    logic [WIDTH-1:0][PROD_W-1:0] mask;
    logic [WIDTH-1:0] power;
    power = WIDTH'(1);
    for (int k = 0; k < int'(PROD_W); k++) begin
      for (int j = 0; j < int'(WIDTH); j++) mask[j][k] = power[j];
      power = {power[WIDTH-2:0], 1'b0} ^ (power[WIDTH-1] ? POLY[WIDTH-1:0] : '0);
    end
    return mask;
  endfunction

  localparam logic [PADS-1:0][WIDTH-1:0] PAD_POWER = pad_powers();
  localparam logic [WIDTH-1:0][PROD_W-1:0] REDUCE = reduce_masks();

  // Carry-less product of two residues
  function automatic logic [PROD_W-1:0] clmul(input logic [WIDTH-1:0] a, input logic [WIDTH-1:0] b);
    logic [PROD_W-1:0] prod;
    for (int k = 0; k < int'(PROD_W); k++) begin
      logic [WIDTH-1:0] terms;
      terms = '0;
      for (int i = 0; i < int'(WIDTH); i++) begin
        if ((k >= i) && (k - i < int'(WIDTH))) terms[i] = a[i] && b[k-i];
      end
      prod[k] = ^terms;
    end
    return prod;
  endfunction

  logic [WIDTH-1:0] state_r;
  logic [WIDTH-1:0] raw_r;
  logic [WIDTH-1:0] pad_power_r;
  logic raw_valid_r;
  logic [WIDTH-1:0] next_state;
  logic [FEED_W-1:0] feed;
  logic [PROD_W-1:0] product;

  // Update the register by a whole beat
  assign feed = {i_data, CRC_MAX_W'(i_first ? '0 : state_r)};

  always_comb begin
    for (int k = 0; k < int'(WIDTH); k++) next_state[k] = ^(BEAT_MASK[k] & feed);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      state_r <= '0;
      raw_valid_r <= 1'b0;
    end else begin
      raw_valid_r <= i_valid && i_last;
      if (i_valid) state_r <= next_state;
    end
  end

  // The message was fed with pad zero bytes after it, so divide the remainder by x^(8 pad)
  always_ff @(posedge i_clk) begin
    if (i_valid && i_last) begin
      raw_r <= next_state;
      pad_power_r <= PAD_POWER[i_pad];
    end
  end

  assign product = clmul(raw_r, pad_power_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= raw_valid_r;
    end
    if (raw_valid_r) begin
      for (int j = 0; j < int'(WIDTH); j++) o_crc[j] <= ^(REDUCE[j] & product);
    end
  end

`ifndef SYNTHESIS
  a_reset_idle :
  assert property (@(posedge i_clk) !i_rst_n || i_clr |=> !o_valid);
`endif

endmodule
