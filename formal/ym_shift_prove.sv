// Shift network rotation proof

module ym_shift_prove
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16,
  parameter int unsigned WIDTH = 2
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_valid,
  input logic [Z_MAX*WIDTH-1:0] i_data,
  input logic [ZC_W-1:0]        i_zc,
  input logic [ZC_W-1:0]        i_shift
);

  localparam int unsigned DATA_W = Z_MAX * WIDTH;

  logic              out_valid;
  logic [DATA_W-1:0] out_data;

  ym_shift #(
    .Z_MAX(Z_MAX),
    .WIDTH(WIDTH)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_data(i_data),
    .i_zc(i_zc),
    .i_shift(i_shift),
    .i_up_shift(i_zc - i_shift),
    .o_valid(out_valid),
    .o_data(out_data)
  );

  // Legal lifting sizes up to Z_MAX
  function automatic logic legal_zc(input logic [ZC_W-1:0] zc);
    logic found;
    found = 1'b0;
    for (int unsigned index = 0; index < NUM_LIFT_SIZES; index++) begin
      if (ym_bg_pkg::LIFT_ZC[index] == zc && zc <= ZC_W'(Z_MAX)) found = 1'b1;
    end
    return found;
  endfunction

  // Rotation by repeated subtraction
  function automatic logic [DATA_W-1:0] rotation(input logic [DATA_W-1:0] data, input logic [ZC_W-1:0] zc,
                                                 input logic [ZC_W-1:0] shift);
    logic [DATA_W-1:0] value;
    logic [ZC_W:0] source;
    value = '0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      source = (ZC_W + 1)'(lane) + (ZC_W + 1)'(shift);
      if (source >= (ZC_W + 1)'(zc)) source = source - (ZC_W + 1)'(zc);
      if (ZC_W'(lane) < zc) value[lane*WIDTH+:WIDTH] = data[source[ZC_W-1:0]*WIDTH+:WIDTH];
    end
    return value;
  endfunction

  // Reset at the start
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_valid) assume (legal_zc(i_zc) && i_shift < i_zc);
  end

  // Shadow of the requests
  logic              valid_1_r;
  logic              valid_2_r;
  logic [DATA_W-1:0] expected_1_r;
  logic [DATA_W-1:0] expected_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
    end
    expected_1_r <= rotation(i_data, i_zc, i_shift);
    expected_2_r <= expected_1_r;
  end

  // Compare with the rotation two cycles later
  always_comb begin
    if (started_r) begin
      assert (out_valid == valid_2_r);
      if (out_valid) assert (out_data == expected_2_r);
    end
  end

endmodule
