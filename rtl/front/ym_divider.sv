// Sequential restoring divider

module ym_divider
  import ym_pkg::*;
#(
  parameter int unsigned DIVIDEND_W = 34,
  parameter int unsigned DIVISOR_W = 15,
  localparam int unsigned COUNT_W = $clog2(DIVIDEND_W + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,
  input  logic i_start,
  input  logic [DIVIDEND_W-1:0] i_dividend,
  input  logic [COUNT_W-1:0] i_bits,
  input  logic [DIVISOR_W-1:0] i_divisor,
  output logic o_busy,
  output logic o_done,
  output logic [DIVIDEND_W-1:0] o_quotient,
  output logic [DIVISOR_W-1:0] o_remainder
);

  // The dividend arrives left-aligned in DIVIDEND_W bits, and i_bits steps are run. After
  // the last step the low i_bits of the shift register hold the quotient and the bits
  // above them are the alignment zeros, so no final shift is needed.

  logic [DIVIDEND_W-1:0] shift_r;
  logic [DIVISOR_W-1:0] remainder_r;
  logic [DIVISOR_W-1:0] divisor_r;
  logic [COUNT_W-1:0] count_r;
  logic busy_r;
  logic done_r;

  logic [DIVISOR_W:0] partial;
  logic [DIVISOR_W+1:0] trial;
  logic fits;

  // Trial subtraction of one step
  assign partial = {remainder_r, shift_r[DIVIDEND_W-1]};
  assign trial = {1'b0, partial} - {2'b00, divisor_r};
  assign fits = !trial[DIVISOR_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
        count_r <= i_bits;
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == COUNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // Shift register and partial remainder
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      shift_r <= i_dividend;
      remainder_r <= '0;
      divisor_r <= i_divisor;
    end else if (busy_r) begin
      shift_r <= {shift_r[DIVIDEND_W-2:0], fits};
      remainder_r <= fits ? trial[DIVISOR_W-1:0] : partial[DIVISOR_W-1:0];
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quotient = shift_r;
  assign o_remainder = remainder_r;

`ifndef SYNTHESIS
  a_divisor_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !busy_r |-> i_divisor != '0);
  a_bits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !busy_r |-> i_bits != '0 && 32'(i_bits) <= DIVIDEND_W);
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r && !i_start |=> $stable(
      o_quotient
  ) && $stable(
      o_remainder
  ));
`endif

endmodule
