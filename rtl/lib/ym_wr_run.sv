// Staged host write of one run per record

module ym_wr_run
  import ym_pkg::*;
#(
  parameter int unsigned STAGE_DEPTH = 32,
  parameter int unsigned BEATS_W = 26,
  parameter bit HAS_CHECK = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_clr,
  output logic o_axi_idle,

  // Run record: first beat address, beat count, bytes of the last beat (0 for 64), no writes
  input  logic i_rec_valid,
  output logic o_rec_ready,
  input  logic [TAG_W-1:0] i_rec_tag,
  input  logic [AXI_ADDR_W-7:0] i_rec_beat,
  input  logic [BEATS_W-1:0] i_rec_beats,
  input  logic [5:0] i_rec_tail,
  input  logic i_rec_skip,

  // Beats of the run in address order, the last one marked
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat_data,
  input  logic i_beat_last,

  // Check result of each run that writes, after its last beat
  input  logic i_check_valid,
  input  logic i_check_ok,

  // Write request toward the arbiter
  output logic o_awvalid,
  input  logic i_awready,
  output logic [AXI_ADDR_W-1:0] o_awaddr,
  output logic [AXI_LEN_W-1:0] o_awlen,
  output logic o_wvalid,
  input  logic i_wready,
  output logic [AXI_DATA_W-1:0] o_wdata,
  output logic [AXI_STRB_W-1:0] o_wstrb,
  output logic o_wlast,
  input  logic i_bvalid,
  output logic o_bready,
  input  logic [1:0] i_bresp,

  // Run outcome after its last write response
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done
);

  localparam int unsigned BADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned STAGE_AW = (STAGE_DEPTH > 1) ? $clog2(STAGE_DEPTH) : 1;
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);

  // Records of up to two runs, shared by the input and issue sides
  logic [1:0] rec_valid_r;
  logic [TAG_W-1:0] rec_tag_r[2];
  logic [BADDR_W-1:0] rec_beat_r[2];
  logic [BEATS_W-1:0] rec_beats_r[2];
  logic [BEATS_W-1:0] rec_last_r[2];
  logic [5:0] rec_tail_r[2];
  logic [1:0] rec_skip_r;
  logic rec_wr_ptr_r;
  logic in_ptr_r;
  logic iss_ptr_r;
  logic [1:0] in_done_r;
  logic rec_take;
  logic in_finish;
  logic iss_finish;

  assign o_rec_ready = !rec_valid_r[rec_wr_ptr_r] && i_rst_n && !i_clr;
  assign rec_take = i_rec_valid && o_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rec_valid_r <= '0;
      rec_wr_ptr_r <= 1'b0;
      in_done_r <= '0;
    end else begin
      if (rec_take) begin
        rec_valid_r[rec_wr_ptr_r] <= 1'b1;
        in_done_r[rec_wr_ptr_r] <= 1'b0;
        rec_wr_ptr_r <= !rec_wr_ptr_r;
      end
      if (in_finish) in_done_r[in_ptr_r] <= 1'b1;
      if (iss_finish) rec_valid_r[iss_ptr_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_take) begin
      rec_tag_r[rec_wr_ptr_r] <= i_rec_tag;
      rec_beat_r[rec_wr_ptr_r] <= i_rec_beat;
      rec_beats_r[rec_wr_ptr_r] <= i_rec_beats;
      rec_last_r[rec_wr_ptr_r] <= i_rec_beats - 1'b1;
      rec_tail_r[rec_wr_ptr_r] <= i_rec_tail;
      rec_skip_r[rec_wr_ptr_r] <= i_rec_skip;
    end
  end

  // Input side: stage the beats inside the run and drop any that follow up to the marked last.
  // Room and the keep flag are registered, so that the ready seen by the packer in front comes
  // from flops and not from the stage count.
  logic [BEATS_W-1:0] in_index_r;
  logic keep_r;
  logic room_r;
  logic [STAGE_CNT_W-1:0] stage_count_r;
  logic in_active;
  logic beat_take;
  logic stage_we;
  logic stage_re;

  assign in_active = rec_valid_r[in_ptr_r] && !in_done_r[in_ptr_r] && !rec_skip_r[in_ptr_r];
  assign o_beat_ready = in_active && (room_r || !keep_r) && !i_clr;
  assign beat_take = i_beat_valid && o_beat_ready;
  assign stage_we = beat_take && keep_r;
  assign in_finish = (beat_take && i_beat_last)
                     || (rec_valid_r[in_ptr_r] && !in_done_r[in_ptr_r] && rec_skip_r[in_ptr_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      in_ptr_r <= 1'b0;
      in_index_r <= '0;
      keep_r <= 1'b1;
    end else if (in_finish) begin
      in_ptr_r <= !in_ptr_r;
      in_index_r <= '0;
      keep_r <= 1'b1;
    end else if (beat_take) begin
      in_index_r <= in_index_r + 1'b1;
      if (in_index_r == rec_last_r[in_ptr_r]) keep_r <= 1'b0;
    end
  end

  // Stage count and room for the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      stage_count_r <= '0;
      room_r <= 1'b1;
    end else begin
      stage_count_r <= stage_count_r + STAGE_CNT_W'(stage_we) - STAGE_CNT_W'(stage_re);
      if (stage_we && !stage_re) room_r <= (stage_count_r < STAGE_CNT_W'(STAGE_DEPTH - 1));
      else if (stage_re && !stage_we) room_r <= 1'b1;
    end
  end

  // Stage RAM. A beat is written only into a free entry, so it never meets the read.
  logic [STAGE_AW-1:0] stage_wptr_r;
  logic [STAGE_AW-1:0] stage_rptr_r;
  logic [AXI_DATA_W-1:0] stage_rdata;

  function automatic logic [STAGE_AW-1:0] stage_next(input logic [STAGE_AW-1:0] ptr);
    if (ptr == STAGE_AW'(STAGE_DEPTH - 1)) return '0;
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      stage_wptr_r <= '0;
      stage_rptr_r <= '0;
    end else begin
      if (stage_we) stage_wptr_r <= stage_next(stage_wptr_r);
      if (stage_re) stage_rptr_r <= stage_next(stage_rptr_r);
    end
  end

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(STAGE_DEPTH)
  ) u_stage (
    .i_clk(i_clk),
    .i_we(stage_we),
    .i_waddr(stage_wptr_r),
    .i_wdata(i_beat_data),
    .i_re(stage_re),
    .i_raddr(stage_rptr_r),
    .o_rdata(stage_rdata)
  );

  // Issue side: cut the next burst at a 16-beat address boundary or at the run's end, a cycle
  // ahead. A grant drops it for a cycle.
  logic iss_started_r;
  logic [BEATS_W-1:0] iss_left_r;
  logic [15:0] iss_lo_r;
  logic [BADDR_W-17:0] iss_hi_r;
  logic [BADDR_W-17:0] iss_hi_inc_r;
  logic [STAGE_CNT_W-1:0] avail_r;
  logic next_valid_r;
  logic [4:0] next_len_r;
  logic next_tail_r;
  logic [4:0] to_boundary;
  logic iss_active;
  logic iss_start;
  logic iss_all_buffered;
  logic iss_issued;
  logic aw_valid_r;
  logic [BADDR_W-1:0] aw_beat_r;
  logic [4:0] aw_len_r;
  logic aw_free;
  logic aw_grant;
  logic wq_ready;
  logic b_order_ready;
  logic done_rec_ready;
  logic check_valid;
  logic check_ok;
  logic [OUT_W-1:0] outstanding_r;
  logic [16:0] lo_sum;

  assign iss_active = rec_valid_r[iss_ptr_r];
  assign iss_start = iss_active && !iss_started_r && !rec_skip_r[iss_ptr_r];
  assign iss_all_buffered = (in_ptr_r != iss_ptr_r) || in_done_r[iss_ptr_r];
  assign iss_issued = rec_skip_r[iss_ptr_r] || (iss_started_r && (iss_left_r == '0));
  assign to_boundary = 5'd16 - {1'b0, iss_lo_r[3:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= iss_started_r && (iss_left_r != '0) && !aw_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (iss_left_r < BEATS_W'(to_boundary)) begin
      next_len_r <= 5'(iss_left_r);
      next_tail_r <= 1'b1;
    end else begin
      next_len_r <= to_boundary;
      next_tail_r <= (iss_left_r == BEATS_W'(to_boundary));
    end
  end

  // Grant only a burst whose every beat is staged and unclaimed
  assign aw_free = !aw_valid_r || i_awready;
  assign aw_grant = next_valid_r && (avail_r >= STAGE_CNT_W'(next_len_r)) && aw_free && wq_ready
                    && b_order_ready && (outstanding_r < OUT_W'(MAX_OUT)) && !i_srst_quiesce && !i_clr;

  // The record leaves once its last burst is issued, its last beat taken and its check known
  assign iss_finish = iss_active && iss_issued && iss_all_buffered && done_rec_ready
                      && (rec_skip_r[iss_ptr_r] || check_valid);
  assign lo_sum = {1'b0, iss_lo_r} + 17'(next_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      iss_ptr_r <= 1'b0;
      iss_started_r <= 1'b0;
      iss_left_r <= '0;
      aw_valid_r <= 1'b0;
    end else begin
      if (iss_finish) begin
        iss_ptr_r <= !iss_ptr_r;
        iss_started_r <= 1'b0;
      end else if (iss_start) begin
        iss_started_r <= 1'b1;
        iss_left_r <= rec_beats_r[iss_ptr_r];
      end else if (aw_grant) begin
        iss_left_r <= iss_left_r - BEATS_W'(next_len_r);
      end
      if (aw_grant) aw_valid_r <= 1'b1;
      else if (i_awready) aw_valid_r <= 1'b0;
    end
  end

  // Beat address in two parts, so that no wide adder sits in the issue loop
  always_ff @(posedge i_clk) begin
    if (iss_start) begin
      iss_lo_r <= rec_beat_r[iss_ptr_r][15:0];
      iss_hi_r <= rec_beat_r[iss_ptr_r][BADDR_W-1:16];
    end else if (aw_grant) begin
      iss_lo_r <= lo_sum[15:0];
      if (lo_sum[16]) iss_hi_r <= iss_hi_inc_r;
    end
    iss_hi_inc_r <= iss_hi_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (aw_grant) begin
      aw_beat_r <= {iss_hi_r, iss_lo_r};
      aw_len_r <= next_len_r;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awaddr = {aw_beat_r, 6'b0};
  assign o_awlen = AXI_LEN_W'(aw_len_r - 1'b1);

  // Count staged beats not yet claimed by a granted burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + STAGE_CNT_W'(stage_we) - (aw_grant ? STAGE_CNT_W'(next_len_r) : '0);
    end
  end

  // Check results wait here for their record
  logic [1:0] check_count;

  if (HAS_CHECK) begin : g_check
    logic check_fifo_ready;

    ym_fifo #(
      .WIDTH(1),
      .DEPTH(2)
    ) u_check_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clr(i_clr),
      .i_valid(i_check_valid),
      .o_ready(check_fifo_ready),
      .i_data(i_check_ok),
      .o_valid(check_valid),
      .i_ready(iss_finish && !rec_skip_r[iss_ptr_r]),
      .o_data(check_ok),
      .o_count(check_count)
    );

`ifndef SYNTHESIS
    a_check_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
      i_check_valid && !i_clr |-> check_fifo_ready);
`endif
  end else begin : g_no_check
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_check;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_check = i_check_valid ^ i_check_ok;
    assign check_valid = 1'b1;
    assign check_ok = 1'b0;
    assign check_count = '0;
  end

  // Queue the burst length and the byte count of a final partial beat for the data side
  logic wq_valid;
  logic wq_pop;
  logic [4:0] wq_len;
  logic [5:0] wq_tail;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  ym_fifo #(
    .WIDTH(11),
    .DEPTH(WQ_DEPTH)
  ) u_wq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(aw_grant),
    .o_ready(wq_ready),
    .i_data({next_len_r, next_tail_r ? rec_tail_r[iss_ptr_r] : 6'd0}),
    .o_valid(wq_valid),
    .i_ready(wq_pop),
    .o_data({wq_len, wq_tail}),
    .o_count(wq_count)
  );

  // Read staged beats into the W register file
  logic [4:0] w_beat_r;
  logic rd_inflight_r;
  logic rd_last_r;
  logic [5:0] rd_tail_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_ready;
  logic w_last_beat;
  logic [AXI_STRB_W-1:0] rd_strb;
  logic [AXI_DATA_W+AXI_STRB_W:0] out_data;

  assign stage_re = wq_valid && ((32'(out_count) + 32'(rd_inflight_r)) < OUT_DEPTH);
  assign w_last_beat = (w_beat_r == wq_len - 1'b1);
  assign wq_pop = stage_re && w_last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      w_beat_r <= '0;
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= stage_re;
      if (stage_re) w_beat_r <= w_last_beat ? '0 : w_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_re) begin
      rd_last_r <= w_last_beat;
      rd_tail_r <= w_last_beat ? wq_tail : 6'd0;
    end
  end

  // Strobes: a nonzero tail count enables that many bytes of the final beat
  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      rd_strb[b] = (rd_tail_r == '0) || (6'(b) < rd_tail_r);
    end
  end

  ym_fifo #(
    .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
    .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(rd_inflight_r),
    .o_ready(out_ready),
    .i_data({rd_last_r, rd_strb, stage_rdata}),
    .o_valid(o_wvalid),
    .i_ready(i_wready),
    .o_data(out_data),
    .o_count(out_count)
  );

  assign {o_wlast, o_wstrb, o_wdata} = out_data;

  // Hold each outcome until every write response of its run
  logic done_fifo_valid;
  logic done_fifo_pop;
  logic [TAG_W-1:0] done_fifo_tag;
  logic done_fifo_check;
  logic done_fifo_writes;
  logic [$clog2(DONE_DEPTH+1)-1:0] done_count;
  logic b_take;
  logic b_err;
  logic b_order_valid;
  logic b_order_last;
  logic [$clog2(MAX_OUT+1)-1:0] b_order_count;
  logic b_err_r;
  logic resp_valid;
  logic resp_err;
  logic resp_ready;
  logic [$clog2(DONE_DEPTH+1)-1:0] resp_count;
  logic done_free;
  logic done_valid_r;
  ym_tb_done_t done_r;

  ym_fifo #(
    .WIDTH(TAG_W + 2),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(iss_finish),
    .o_ready(done_rec_ready),
    .i_data({rec_tag_r[iss_ptr_r], !rec_skip_r[iss_ptr_r] && check_ok, !rec_skip_r[iss_ptr_r]}),
    .o_valid(done_fifo_valid),
    .i_ready(done_fifo_pop),
    .o_data({done_fifo_tag, done_fifo_check, done_fifo_writes}),
    .o_count(done_count)
  );

  // Mark the last burst of each run, one entry per burst
  ym_fifo #(
    .WIDTH(1),
    .DEPTH(MAX_OUT)
  ) u_b_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(aw_grant),
    .o_ready(b_order_ready),
    .i_data(next_tail_r),
    .o_valid(b_order_valid),
    .i_ready(b_take),
    .o_data(b_order_last),
    .o_count(b_order_count)
  );

  assign o_bready = i_rst_n && !i_clr;
  assign b_take = i_bvalid && o_bready;
  assign b_err = (i_bresp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      b_err_r <= 1'b0;
    end else if (b_take) begin
      b_err_r <= b_order_last ? 1'b0 : (b_err_r || b_err);
    end
  end

  ym_fifo #(
    .WIDTH(1),
    .DEPTH(DONE_DEPTH)
  ) u_resp_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(b_take && b_order_last),
    .o_ready(resp_ready),
    .i_data(b_err_r || b_err),
    .o_valid(resp_valid),
    .i_ready(done_fifo_pop && done_fifo_writes),
    .o_data(resp_err),
    .o_count(resp_count)
  );

  assign done_free = !done_valid_r || i_done_ready;
  assign done_fifo_pop = done_fifo_valid && done_free && (!done_fifo_writes || resp_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      done_valid_r <= 1'b0;
    end else if (done_fifo_pop) begin
      done_valid_r <= 1'b1;
    end else if (i_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_fifo_pop) begin
      done_r.tag <= done_fifo_tag;
      done_r.err <= done_fifo_writes && resp_err;
      done_r.tb_crc_ok <= done_fifo_check;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  // Count outstanding bursts for the limit and the soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(aw_grant) - OUT_W'(b_take);
    end
  end

  // A burst that the arbiter has not taken when the soft reset starts is never issued, so
  // only the others hold the quiesce phase
  assign o_axi_idle = (outstanding_r == OUT_W'(i_srst_quiesce && aw_valid_r));

`ifndef SYNTHESIS
  // A burst of 16 beats must fit the stage, or it is never granted
  initial begin
    if (STAGE_DEPTH < 16) $error("STAGE_DEPTH %0d holds no full burst", STAGE_DEPTH);
  end

  logic [AXI_DATA_W:0] beat_in;

  assign beat_in = {i_beat_data, i_beat_last};

  // Handshakes
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_rec_valid && !o_rec_ready && !i_clr |=> i_rec_valid && $stable(
      i_rec_tag
  ) && $stable(
      i_rec_beat
  ) && $stable(
      i_rec_beats
  ));
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_beat_valid && !o_beat_ready && !i_clr |=> i_beat_valid && $stable(
      beat_in
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_awvalid && !i_awready && !i_clr |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_wvalid && !i_wready && !i_clr |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_done_valid && !i_done_ready && !i_clr |=> o_done_valid && $stable(
      o_done
  ));

  // Outstanding bursts and responses
  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(MAX_OUT));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    b_take |-> b_order_valid && (outstanding_r != '0));
  a_resp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) b_take && b_order_last |-> resp_ready);

  // Runs, stage and bursts
  a_rec_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    rec_take && !i_rec_skip |-> i_rec_beats != '0);
  a_run_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    beat_take && i_beat_last |-> !keep_r || (in_index_r == rec_last_r[in_ptr_r]));
  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    stage_count_r <= STAGE_CNT_W'(STAGE_DEPTH) && room_r == (stage_count_r != STAGE_CNT_W'(STAGE_DEPTH)));
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) stage_re |-> stage_count_r != '0);
  a_avail_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) avail_r <= stage_count_r);
  a_burst_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> avail_r >= STAGE_CNT_W'(next_len_r) && next_len_r != '0 && next_len_r <= 5'd16);
  a_burst_in_1k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> 32'(iss_lo_r[3:0]) + 32'(next_len_r) <= 16);
  a_burst_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> 32'(next_len_r) <= 32'(iss_left_r));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) rd_inflight_r |-> out_ready);
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_order_count <= $bits(
      b_order_count
  )'(MAX_OUT) && wq_count <= $bits(
      wq_count
  )'(WQ_DEPTH) && done_count <= $bits(
      done_count
  )'(DONE_DEPTH) && resp_count <= $bits(
      resp_count
  )'(DONE_DEPTH) && check_count <= 2'd2);
`endif

endmodule
