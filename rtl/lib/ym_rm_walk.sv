// Rate-matching position walk

module ym_rm_walk
  import ym_pkg::*;
  import ym_rm_pkg::*;
#(
  parameter int unsigned LANES = WORD_POS,
  localparam int unsigned COUNT_W = $clog2(LANES + 1),
  localparam int unsigned ROWS = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block geometry, held over the walk
  input  logic [NCB_W-1:0] i_fs,
  input  logic [NCB_W-1:0] i_nf,
  input  logic [NCB_W-1:0] i_len,
  input  logic i_fs_is_len,

  // Row starts of a new block, all rows at once
  input  logic i_rows_load,
  input  ym_rm_pos_t [ROWS-1:0] i_rows_start,

  // Next segment, from a given index or where its row stopped
  input  logic i_load,
  input  logic [2:0] i_load_row,
  input  logic [COUNT_W-1:0] i_load_count,
  input  logic i_load_direct,
  input  ym_rm_pos_t i_load_pos,

  // Walk the present run
  input  logic i_step,

  // Present run of the segment
  output logic o_run_last,
  output logic [NCB_W-1:0] o_run_p,
  output logic [COUNT_W-1:0] o_run_len,
  output logic [COUNT_W-1:0] o_run_lane,
  output logic [2:0] o_run_row
);

  ym_rm_pos_t rows_r [ROWS];
  ym_rm_pos_t pos_r;
  logic [COUNT_W-1:0] rem_r;
  logic [COUNT_W-1:0] lane_r;
  logic [2:0] row_r;

  ym_rm_pos_t wrap_pos;
  ym_rm_pos_t cut_pos;
  ym_rm_pos_t end_pos;
  ym_rm_pos_t load_pos;
  logic [NCB_W-1:0] run_room;

  // Index 0 after the wrap
  assign wrap_pos.v = '0;
  assign wrap_pos.to_fs = i_fs;
  assign wrap_pos.to_len = i_len;
  assign wrap_pos.lt_fs = (i_fs != '0);

  // Cut the segment at the filler start and at the wrap
  assign run_room = pos_r.lt_fs ? pos_r.to_fs : pos_r.to_len;
  assign o_run_last = (NCB_W'(rem_r) <= run_room);
  assign o_run_len = o_run_last ? rem_r : COUNT_W'(run_room);
  assign o_run_p = pos_r.lt_fs ? pos_r.v : (pos_r.v + i_nf);
  assign o_run_lane = lane_r;
  assign o_run_row = row_r;

  // Continue after a cut at the filler start, or at index 0 after the wrap
  always_comb begin
    if (pos_r.lt_fs && !i_fs_is_len) begin
      cut_pos.v = i_fs;
      cut_pos.to_fs = '0;
      cut_pos.to_len = i_len - i_fs;
      cut_pos.lt_fs = 1'b0;
    end else begin
      cut_pos = wrap_pos;
    end
  end

  // Find the index after the last run of the segment
  always_comb begin
    if (pos_r.to_len == NCB_W'(rem_r)) begin
      end_pos = wrap_pos;
    end else begin
      end_pos.v = pos_r.v + NCB_W'(rem_r);
      end_pos.to_fs = pos_r.to_fs - NCB_W'(rem_r);
      end_pos.to_len = pos_r.to_len - NCB_W'(rem_r);
      end_pos.lt_fs = pos_r.lt_fs && (pos_r.to_fs != NCB_W'(rem_r));
    end
  end

  // Take the row's index from the run that ends it in the same cycle
  always_comb begin
    if (i_load_direct) load_pos = i_load_pos;
    else if (i_step && row_r == i_load_row) load_pos = end_pos;
    else load_pos = rows_r[i_load_row];
  end

  // Keep where each row stopped
  always_ff @(posedge i_clk) begin
    if (i_rows_load) begin
      for (int j = 0; j < ROWS; j++) rows_r[j] <= i_rows_start[j];
    end else if (i_step && o_run_last) begin
      rows_r[row_r] <= end_pos;
    end
  end

  // Load a segment or step to its next run
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      pos_r <= load_pos;
      rem_r <= i_load_count;
      lane_r <= '0;
      row_r <= i_load_row;
    end else if (i_step) begin
      pos_r <= cut_pos;
      rem_r <= rem_r - o_run_len;
      lane_r <= lane_r + o_run_len;
    end
  end

`ifndef SYNTHESIS
  a_load_on_last_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_load && i_step |-> o_run_last);
  a_run_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_step |-> o_run_len != '0);
  a_run_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_step |-> 32'(lane_r) + 32'(o_run_len) <= LANES);
  a_walker_distances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_step |-> pos_r.v < i_len && pos_r.to_len == i_len - pos_r.v && pos_r.lt_fs == (pos_r.v < i_fs)
               && (!pos_r.lt_fs || pos_r.to_fs == i_fs - pos_r.v));
`endif

endmodule
