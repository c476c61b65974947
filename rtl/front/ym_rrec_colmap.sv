// Received-column map of one block

module ym_rrec_colmap
  import ym_pkg::*;
#(
  parameter int unsigned RANGES = 4
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  input  logic i_start,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [COL_W-1:0] i_num_cols,
  input  logic [RANGES-1:0] i_range_valid,
  input  logic [NCB_W:0] i_range_lo [RANGES],
  input  logic [NCB_W:0] i_range_hi [RANGES],

  output logic o_done,
  output logic [CB_COLS-1:0] o_map
);

  logic busy_r;
  logic done_r;
  logic [COL_W-1:0] col_r;
  logic [NCB_W:0] base_r;
  logic [CB_COLS-1:0] map_r;
  logic hit;

  // Test the column's positions against every received range
  always_comb begin
    hit = 1'b0;
    for (int k = 0; k < RANGES; k++) begin
      if (i_range_valid[k] && base_r < i_range_hi[k] && base_r + (NCB_W + 1)'(i_zc) > i_range_lo[k]) begin
        hit = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      col_r <= '0;
      base_r <= '0;
      map_r <= '0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      done_r <= 1'b0;
      col_r <= '0;
      base_r <= '0;
      map_r <= '0;
    end else if (busy_r) begin
      map_r[col_r] <= hit;
      col_r <= col_r + 1'b1;
      base_r <= base_r + (NCB_W + 1)'(i_zc);
      if (col_r == i_num_cols - 1'b1) begin
        busy_r <= 1'b0;
        done_r <= 1'b1;
      end
    end
  end

  assign o_done = done_r;
  assign o_map = map_r;

`ifndef SYNTHESIS
  a_cols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> col_r < COL_W'(CB_COLS));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule
