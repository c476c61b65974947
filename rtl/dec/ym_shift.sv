// Circulant shift network

module ym_shift
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned WIDTH = 8
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_valid,
  input  logic [Z_MAX*WIDTH-1:0] i_data,
  input  logic [ZC_W-1:0]        i_zc,
  input  logic [ZC_W-1:0]        i_shift,
  input  logic [ZC_W-1:0]        i_up_shift,
  output logic                   o_valid,
  output logic [Z_MAX*WIDTH-1:0] o_data
);

  localparam int unsigned DATA_W = Z_MAX * WIDTH;
  localparam int unsigned AMOUNT_W = $clog2(Z_MAX + 1);
  localparam int unsigned FIRST_LEVELS = (AMOUNT_W + 1) / 2;

  // Lane l of the result is lane l + shift of the input below zc - shift and
  // lane l - (zc - shift) above it. A down shifter and an up shifter produce
  // the two halves, and a lane mask merges them. The low amount bits are
  // applied in the first stage, the high bits in the second. The caller
  // supplies zc - shift from a register of its own, because a subtraction in
  // front of the wide first-stage select was the tightest path of the core.

  function automatic logic [DATA_W-1:0] shift_down(input logic [DATA_W-1:0] data,
                                                   input logic [AMOUNT_W-1:0] amount,
                                                   input int unsigned first, input int unsigned last);
    logic [DATA_W-1:0] value;
    value = data;
    for (int unsigned level = first; level < last; level++) begin
      if (amount[level]) value = value >> ((1 << level) * WIDTH);
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] shift_up(input logic [DATA_W-1:0] data,
                                                 input logic [AMOUNT_W-1:0] amount, input int unsigned first,
                                                 input int unsigned last);
    logic [DATA_W-1:0] value;
    value = data;
    for (int unsigned level = first; level < last; level++) begin
      if (amount[level]) value = value << ((1 << level) * WIDTH);
    end
    return value;
  endfunction

  // Shift amounts
  logic [AMOUNT_W-1:0] zc;
  logic [AMOUNT_W-1:0] down_amount;
  logic [AMOUNT_W-1:0] up_amount;

  assign zc          = AMOUNT_W'(i_zc);
  assign down_amount = AMOUNT_W'(i_shift);
  assign up_amount   = AMOUNT_W'(i_up_shift);

  // Stage 1: low levels
  logic                valid_1_r;
  logic [AMOUNT_W-1:0] zc_1_r;
  logic [AMOUNT_W-1:0] down_amount_1_r;
  logic [AMOUNT_W-1:0] up_amount_1_r;
  logic [DATA_W-1:0]   down_1_r;
  logic [DATA_W-1:0]   up_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r       <= 1'b0;
      zc_1_r          <= '0;
      down_amount_1_r <= '0;
      up_amount_1_r   <= '0;
    end else begin
      valid_1_r <= i_valid;
      if (i_valid) begin
        zc_1_r          <= zc;
        down_amount_1_r <= down_amount;
        up_amount_1_r   <= up_amount;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      down_1_r <= shift_down(i_data, down_amount, 0, FIRST_LEVELS);
      up_1_r   <= shift_up(i_data, up_amount, 0, FIRST_LEVELS);
    end
  end

  // Stage 2: high levels and lane merge
  logic [DATA_W-1:0] down_2;
  logic [DATA_W-1:0] up_2;
  logic [DATA_W-1:0] merged;

  assign down_2 = shift_down(down_1_r, down_amount_1_r, FIRST_LEVELS, AMOUNT_W);
  assign up_2   = shift_up(up_1_r, up_amount_1_r, FIRST_LEVELS, AMOUNT_W);

  for (genvar lane = 0; lane < Z_MAX; lane++) begin : g_merge
    localparam logic [AMOUNT_W-1:0] LANE = AMOUNT_W'(lane);
    always_comb begin
      if (LANE < up_amount_1_r) begin
        merged[lane*WIDTH+:WIDTH] = down_2[lane*WIDTH+:WIDTH];
      end else if (LANE < zc_1_r) begin
        merged[lane*WIDTH+:WIDTH] = up_2[lane*WIDTH+:WIDTH];
      end else begin
        merged[lane*WIDTH+:WIDTH] = '0;
      end
    end
  end

  logic              valid_2_r;
  logic [DATA_W-1:0] data_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_1_r) begin
      data_2_r <= merged;
    end
  end

  assign o_valid = valid_2_r;
  assign o_data  = data_2_r;

`ifndef SYNTHESIS
  // Reference rotation for the assertions
  function automatic logic [DATA_W-1:0] rotation(input logic [DATA_W-1:0] data, input logic [ZC_W-1:0] size,
                                                 input logic [ZC_W-1:0] shift);
    logic [DATA_W-1:0] value;
    int unsigned source;
    value = '0;
    for (int unsigned lane = 0; lane < Z_MAX; lane++) begin
      if (lane < size) begin
        source = lane + int'(shift);
        if (source >= int'(size)) source -= int'(size);
        value[lane*WIDTH+:WIDTH] = data[source*WIDTH+:WIDTH];
      end
    end
    return value;
  endfunction

  a_legal_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_zc != '0) && (i_zc <= ZC_W'(Z_MAX)) && (i_shift < i_zc));

  a_up_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_up_shift == i_zc - i_shift));

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 o_valid);

  a_no_spurious_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##2 !o_valid);

  a_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##2 (o_data == rotation(
      $past(i_data, 2), $past(i_zc, 2), $past(i_shift, 2)
  )));
`endif

endmodule
