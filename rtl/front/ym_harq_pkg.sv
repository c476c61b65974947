// HARQ constants and address helpers

package ym_harq_pkg;
  import ym_pkg::*;

  localparam int unsigned BADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned PEND_W = 16;

  // Progress of one header write
  localparam logic [1:0] STEP_NONE = 2'd0;
  localparam logic [1:0] STEP_OUT = 2'd1;
  localparam logic [1:0] STEP_OK = 2'd2;
  localparam logic [1:0] STEP_ERR = 2'd3;

  // Kind of an outstanding write burst
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_UPD = 2'd1;
  localparam logic [1:0] KIND_FINAL = 2'd2;

  // Beat address at a 16-bit offset from a buffer; the upper part comes
  // precomputed, so no wide carry chain is in the path
  function automatic logic [BADDR_W-1:0] beat_at(
      input logic [BADDR_W-1:0] base, input logic [BADDR_W-17:0] base_inc, input logic [15:0] offset);
    logic [16:0] low;
    low = {1'b0, base[15:0]} + {1'b0, offset};
    return {low[16] ? base_inc : base[BADDR_W-1:16], low[15:0]};
  endfunction

  // Split a run of beats at 16-beat address boundaries
  function automatic logic [4:0] burst_len(input logic [5:0] left, input logic [3:0] position);
    logic [4:0] to_boundary;
    to_boundary = 5'd16 - {1'b0, position};
    return (left < 6'(to_boundary)) ? 5'(left) : to_boundary;
  endfunction

endpackage
