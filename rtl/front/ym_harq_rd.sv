// HARQ stored-column reads

module ym_harq_rd
  import ym_pkg::*;
#(
  parameter int unsigned RDB_DEPTH = 128,
  parameter int unsigned REC_DEPTH = 16,
  parameter int unsigned MAP_RAM_DEPTH = 128
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Transport block to read
  input  logic i_start,
  input  logic i_slot,
  input  logic i_flush,
  input  logic i_bg2,
  input  logic [3:0] i_base_lo,
  input  logic [15:0] i_first_off,
  input  logic [CB_IDX_W-1:0] i_num_cb,
  input  logic [2:0] i_col_beats,
  input  logic [8:0] i_blk_beats,
  output logic o_done,

  // Stored-map RAM read port
  output logic o_map_re,
  output logic [$clog2(MAP_RAM_DEPTH)-1:0] o_map_raddr,
  input  logic [4*CB_COLS-1:0] i_map_rdata,

  // Block maps toward the combine
  output logic o_map_valid,
  input  logic i_map_ready,
  output logic [CB_COLS-1:0] o_map,

  // Read request toward the AR arbiter
  output logic o_ar_req,
  input  logic i_ar_grant,
  output logic [15:0] o_ar_off,
  output logic [4:0] o_ar_len,

  // Read data of data bursts
  input  logic i_r_valid,
  input  logic [AXI_DATA_W-1:0] i_r_data,
  input  logic [1:0] i_r_resp,
  input  logic i_r_last,
  output logic o_r_err,

  // Stored beats toward the combine
  output logic o_beat_valid,
  input  logic i_beat_ready,
  output logic [AXI_DATA_W-1:0] o_beat
);

  localparam int unsigned RDB_AW = $clog2(RDB_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(RDB_DEPTH + 1);
  localparam int unsigned REC_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);
  localparam int unsigned PF_DEPTH = 4;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_MAP_READ,
    RD_MAP_WAIT,
    RD_MAP_PUSH,
    RD_FIND,
    RD_RUN,
    RD_BURST
  } rd_state_e;

  rd_state_e state_r;
  logic slot_r;
  logic flush_r;
  logic [CB_IDX_W-1:0] num_cb_r;
  logic [2:0] col_beats_r;
  logic [8:0] blk_beats_r;
  logic [CB_IDX_W-1:0] blk_r;
  logic [3:0] base_lo_r;
  logic [15:0] blk_off_r;
  logic [CB_COLS-1:0] col_mask_r;
  logic [CB_COLS-1:0] map_r;
  logic [CB_COLS-1:0] rem_r;
  logic [COL_W-1:0] run_start_r;
  logic [15:0] off_r;
  logic [9:0] left_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [REC_W-1:0] rec_held_r;

  logic [COL_W-1:0] first_set;
  logic any_set;
  logic [COL_W-1:0] first_clear;
  logic [CB_COLS-1:0] above_start;
  logic [CB_COLS-1:0] above_end;
  logic [4:0] burst_len;
  logic [4:0] to_boundary;
  logic map_push;
  logic blk_last;
  logic issue_ok;
  logic granted;

  // Lowest stored column still to read
  always_comb begin
    any_set = |rem_r;
    first_set = '0;
    for (int c = CB_COLS - 1; c >= 0; c--) begin
      if (rem_r[c]) first_set = COL_W'(c);
    end
  end

  // End of the run that starts at run_start_r
  always_comb begin
    for (int c = 0; c < CB_COLS; c++) above_start[c] = (COL_W'(c) > run_start_r);
    first_clear = COL_W'(CB_COLS);
    for (int c = CB_COLS - 1; c >= 0; c--) begin
      if (above_start[c] && !rem_r[c]) first_clear = COL_W'(c);
    end
    for (int c = 0; c < CB_COLS; c++) above_end[c] = (COL_W'(c) >= first_clear);
  end

  // Bursts end at 16-beat address boundaries, so they are as long as the run allows
  // and never cross 4 KB
  logic [3:0] addr_lo;
  assign addr_lo = base_lo_r + off_r[3:0];
  assign to_boundary = 5'd16 - {1'b0, addr_lo};
  assign burst_len = (left_r < 10'(to_boundary)) ? 5'(left_r) : to_boundary;

  assign issue_ok = (credit_r >= CREDIT_W'(burst_len)) && (rec_held_r < REC_W'(REC_DEPTH));
  assign o_ar_req = (state_r == RD_BURST) && issue_ok;
  assign o_ar_off = off_r;
  assign o_ar_len = burst_len;
  assign granted = o_ar_req && i_ar_grant;
  assign blk_last = (blk_r == num_cb_r - 1'b1);

  // Walk blocks, runs of stored columns and bursts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      state_r <= RD_IDLE;
      blk_r <= '0;
      rem_r <= '0;
      left_r <= '0;
    end else begin
      case (state_r)
        RD_IDLE: begin
          if (i_start) begin
            blk_r <= '0;
            state_r <= i_flush ? RD_MAP_PUSH : RD_MAP_READ;
          end
        end
        RD_MAP_READ: state_r <= RD_MAP_WAIT;
        RD_MAP_WAIT: state_r <= RD_MAP_PUSH;
        RD_MAP_PUSH: begin
          if (map_push) begin
            rem_r <= map_r;
            state_r <= RD_FIND;
          end
        end
        RD_FIND: begin
          if (!any_set) begin
            blk_r <= blk_r + 1'b1;
            if (blk_last) state_r <= RD_IDLE;
            else state_r <= flush_r ? RD_MAP_PUSH : RD_MAP_READ;
          end else begin
            state_r <= RD_RUN;
          end
        end
        RD_RUN: begin
          rem_r <= rem_r & above_end;
          left_r <= 10'(first_clear - run_start_r) * 10'(col_beats_r);
          state_r <= RD_BURST;
        end
        RD_BURST: begin
          if (granted) begin
            left_r <= left_r - 10'(burst_len);
            if (left_r == 10'(burst_len)) state_r <= RD_FIND;
          end
        end
        default: state_r <= RD_IDLE;
      endcase
    end
  end

  assign o_done = (state_r == RD_FIND) && !any_set && blk_last;

  // Transport-block parameters, block base and burst address
  always_ff @(posedge i_clk) begin
    if (state_r == RD_IDLE && i_start) begin
      slot_r <= i_slot;
      flush_r <= i_flush;
      num_cb_r <= i_num_cb;
      col_beats_r <= i_col_beats;
      blk_beats_r <= i_blk_beats;
      base_lo_r <= i_base_lo;
      blk_off_r <= i_first_off;
      col_mask_r <= graph_cols(i_bg2);
    end
    if (state_r == RD_FIND && !any_set) begin
      blk_off_r <= blk_off_r + 16'(blk_beats_r);
    end
    if (state_r == RD_FIND) begin
      run_start_r <= first_set;
    end
    if (state_r == RD_RUN) begin
      off_r <= blk_off_r + 16'(10'(run_start_r) * 10'(col_beats_r));
    end
    if (granted) begin
      off_r <= off_r + 16'(burst_len);
    end
  end

  // Columns of the graph
  function automatic logic [CB_COLS-1:0] graph_cols(input logic bg2);
    logic [CB_COLS-1:0] mask;
    for (int c = 0; c < CB_COLS; c++) mask[c] = bg2 ? (c < BG2_COLS - 2) : 1'b1;
    return mask;
  endfunction

  // Stored map of the block, or none after a flush
  assign o_map_re = (state_r == RD_MAP_READ);
  assign o_map_raddr = MAP_AW'({slot_r, blk_r[CB_IDX_W-1:2]});

  always_ff @(posedge i_clk) begin
    if (state_r == RD_IDLE && i_start && i_flush) begin
      map_r <= '0;
    end else if (state_r == RD_MAP_WAIT) begin
      // Clear stored bits outside the graph, because a header may hold any value and a
      // stray column would be read from beyond the buffer and written back.
      map_r <= i_map_rdata[blk_r[1:0]*CB_COLS+:CB_COLS] & col_mask_r;
    end
  end

  logic map_fifo_ready;
  logic [2:0] map_fifo_count;

  assign map_push = (state_r == RD_MAP_PUSH) && map_fifo_ready;

  ym_fifo #(
    .WIDTH(CB_COLS),
    .DEPTH(4)
  ) u_map_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(state_r == RD_MAP_PUSH),
    .o_ready(map_fifo_ready),
    .i_data(map_r),
    .o_valid(o_map_valid),
    .i_ready(i_map_ready),
    .o_data(o_map),
    .o_count(map_fifo_count)
  );

  // Read data buffer, filled in arrival order
  logic [RDB_AW-1:0] rdb_wptr_r;
  logic [RDB_AW-1:0] rdb_rptr_r;
  logic [4:0] r_beats_r;
  logic r_err_r;
  logic r_beat_err;

  assign r_beat_err = (i_r_resp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rdb_wptr_r <= '0;
      r_beats_r <= '0;
      r_err_r <= 1'b0;
    end else if (i_r_valid) begin
      rdb_wptr_r <= rdb_wptr_r + 1'b1;
      r_beats_r <= i_r_last ? '0 : r_beats_r + 1'b1;
      r_err_r <= i_r_last ? 1'b0 : (r_err_r || r_beat_err);
    end
  end

  assign o_r_err = i_r_valid && i_r_last && (r_err_r || r_beat_err);

  // Completed bursts: the whole burst counts as zero after any error beat
  logic rec_valid;
  logic rec_pop;
  logic [5:0] rec_data;
  logic [REC_W-1:0] rec_count;
  logic rec_in_ready;

  ym_fifo #(
    .WIDTH(6),
    .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(i_r_valid && i_r_last),
    .o_ready(rec_in_ready),
    .i_data({r_err_r || r_beat_err, r_beats_r}),
    .o_valid(rec_valid),
    .i_ready(rec_pop),
    .o_data(rec_data),
    .o_count(rec_count)
  );

  // Move beats of completed bursts into the prefetch FIFO
  logic [4:0] rec_used_r;
  logic pf_inflight_r;
  logic pf_err_r;
  logic [$clog2(PF_DEPTH+1)-1:0] pf_count;
  logic pf_ready;
  logic pf_issue;
  logic [AXI_DATA_W-1:0] rdb_rdata;

  assign pf_issue = rec_valid
                    && ((32'(pf_count) + 32'(pf_inflight_r)) < PF_DEPTH);
  assign rec_pop = pf_issue && (rec_used_r == rec_data[4:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rdb_rptr_r <= '0;
      rec_used_r <= '0;
      pf_inflight_r <= 1'b0;
    end else begin
      pf_inflight_r <= pf_issue;
      if (pf_issue) begin
        rdb_rptr_r <= rdb_rptr_r + 1'b1;
        rec_used_r <= rec_pop ? '0 : rec_used_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_issue) pf_err_r <= rec_data[5];
  end

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(RDB_DEPTH)
  ) u_rdb (
    .i_clk(i_clk),
    .i_we(i_r_valid),
    .i_waddr(rdb_wptr_r),
    .i_wdata(i_r_data),
    .i_re(pf_issue),
    .i_raddr(rdb_rptr_r),
    .o_rdata(rdb_rdata)
  );

  ym_fifo #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(PF_DEPTH)
  ) u_prefetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(pf_inflight_r),
    .o_ready(pf_ready),
    .i_data(pf_err_r ? '0 : rdb_rdata),
    .o_valid(o_beat_valid),
    .i_ready(i_beat_ready),
    .o_data(o_beat),
    .o_count(pf_count)
  );

  // Credit of the data buffer and hold on completed-burst records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      credit_r <= CREDIT_W'(RDB_DEPTH);
      rec_held_r <= '0;
    end else begin
      credit_r <= credit_r - (granted ? CREDIT_W'(burst_len) : '0) + CREDIT_W'(pf_issue);
      rec_held_r <= rec_held_r + REC_W'(granted) - REC_W'(rec_pop);
    end
  end

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(RDB_DEPTH));
  a_rec_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_r_valid && i_r_last && !i_clr |-> rec_in_ready);
  a_pf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) pf_inflight_r && !i_clr |-> pf_ready);
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_req |-> (burst_len != '0) && (burst_len <= 5'd16));
  a_map_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_fifo_count <= 3'd4);
  a_rec_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_count <= REC_W'(REC_DEPTH));
`endif

endmodule
