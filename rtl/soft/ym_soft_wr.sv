// Soft-stream staging and host writes

module ym_soft_wr
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_clr,
  output logic o_axi_idle,

  // Run of one transport block: first beat address, beat count, bytes of the last beat
  input  logic i_rec_valid,
  output logic o_rec_ready,
  input  logic [TAG_W-1:0] i_rec_tag,
  input  logic [AXI_ADDR_W-7:0] i_rec_beat,
  input  logic [G_W-7:0] i_rec_beats,
  input  logic [5:0] i_rec_tail,

  // Chunks in packet order
  input  logic i_chunk_valid,
  output logic o_chunk_ready,
  input  logic [WORD_W-1:0] i_chunk_data,
  input  logic [6:0] i_chunk_count,
  input  logic i_chunk_tb_last,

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

  // Transport-block outcome
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done
);

  localparam int unsigned BADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned BEATS_W = G_W - 6;
  localparam int unsigned STAGE = SOFT_STAGE_BEATS;
  localparam int unsigned STAGE_AW = $clog2(2 * STAGE);
  localparam int unsigned STAGE_CNT_W = $clog2(STAGE + 1);
  localparam int unsigned REC_DEPTH = 2;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);

  // Pack chunks into beats, so that a block starts in mid-beat where the previous one ended
  logic [WORD_W-1:0] partial_r;
  logic [5:0] fill_r;
  logic flush_r;
  logic [STAGE_CNT_W-1:0] stage_count_r;
  logic stage_room;
  logic chunk_take;
  logic [WORD_W-1:0] rotated;
  logic [WORD_W-1:0] merged;
  logic [6:0] total;
  logic beat_we;
  logic [WORD_W-1:0] beat_data;
  logic stage_re;

  // A beat read out in this cycle frees its entry for a beat written in the same cycle
  assign stage_room = (stage_count_r != STAGE_CNT_W'(STAGE)) || stage_re;
  assign chunk_take = i_chunk_valid && !flush_r && stage_room && !i_clr;
  assign o_chunk_ready = chunk_take;

  // Rotate left by the fill, as a right shift of the doubled chunk
  assign rotated = WORD_W'({i_chunk_data, i_chunk_data} >> {7'(WORD_POS) - 7'(fill_r), 3'b000});
  assign total = 7'(fill_r) + i_chunk_count;

  always_comb begin
    for (int l = 0; l < WORD_POS; l++) begin
      merged[l*LLR_W+:LLR_W] = (6'(l) < fill_r) ? partial_r[l*LLR_W+:LLR_W] : rotated[l*LLR_W+:LLR_W];
    end
  end

  // A full beat, the last beat of a run, or the rest of a chunk after the run's full beat
  assign beat_we = (chunk_take && (total >= 7'(WORD_POS) || i_chunk_tb_last))
                   || (flush_r && stage_room && !i_clr);
  assign beat_data = flush_r ? partial_r : merged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      fill_r <= '0;
      flush_r <= 1'b0;
    end else if (flush_r) begin
      if (stage_room) begin
        flush_r <= 1'b0;
        fill_r <= '0;
      end
    end else if (chunk_take) begin
      if (i_chunk_tb_last) begin
        flush_r <= (total > 7'(WORD_POS));
        fill_r <= (total > 7'(WORD_POS)) ? 6'(total) : '0;
      end else begin
        fill_r <= 6'(total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (chunk_take) partial_r <= (total >= 7'(WORD_POS)) ? rotated : merged;
  end

  // Stage 16 beats. The pointers run over twice as many entries, so that a beat
  // written into a full stage never lands on the entry read in the same cycle.
  logic [STAGE_AW-1:0] stage_wptr_r;
  logic [STAGE_AW-1:0] stage_rptr_r;
  logic [AXI_DATA_W-1:0] stage_rdata;
  logic [STAGE_CNT_W-1:0] avail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      stage_wptr_r <= '0;
      stage_rptr_r <= '0;
      stage_count_r <= '0;
    end else begin
      if (beat_we) stage_wptr_r <= stage_wptr_r + 1'b1;
      if (stage_re) stage_rptr_r <= stage_rptr_r + 1'b1;
      stage_count_r <= stage_count_r + STAGE_CNT_W'(beat_we) - STAGE_CNT_W'(stage_re);
    end
  end

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(2 * STAGE)
  ) u_stage (
    .i_clk(i_clk),
    .i_we(beat_we),
    .i_waddr(stage_wptr_r),
    .i_wdata(beat_data),
    .i_re(stage_re),
    .i_raddr(stage_rptr_r),
    .o_rdata(stage_rdata)
  );

  // Queue the run records
  logic rec_valid;
  logic rec_pop;
  logic [TAG_W-1:0] rec_tag;
  logic [BADDR_W-1:0] rec_beat;
  logic [BEATS_W-1:0] rec_beats;
  logic [5:0] rec_tail;
  logic rec_fifo_ready;

  ym_fifo #(
    .WIDTH(TAG_W + BADDR_W + BEATS_W + 6),
    .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(i_rec_valid && o_rec_ready),
    .o_ready(rec_fifo_ready),
    .i_data({i_rec_tag, i_rec_beat, i_rec_beats, i_rec_tail}),
    .o_valid(rec_valid),
    .i_ready(rec_pop),
    .o_data({rec_tag, rec_beat, rec_beats, rec_tail}),
    /* verilator lint_off PINCONNECTEMPTY */
    // Only the head is read
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_rec_ready = rec_fifo_ready && i_rst_n && !i_clr;

  // Cut the next burst at a 16-beat address boundary or at the run's end, a cycle ahead
  logic rec_started_r;
  logic [BEATS_W-1:0] iss_index_r;
  logic [15:0] iss_lo_r;
  logic [BADDR_W-17:0] iss_hi_r;
  logic [BADDR_W-17:0] iss_hi_inc_r;
  logic next_valid_r;
  logic [4:0] next_len_r;
  logic next_tail_r;
  logic [4:0] to_boundary;
  logic [BEATS_W-1:0] beats_left;
  logic aw_valid_r;
  logic [BADDR_W-1:0] aw_beat_r;
  logic [4:0] aw_len_r;
  logic aw_free;
  logic aw_grant;
  logic wq_ready;
  logic b_order_ready;
  logic done_rec_ready;
  logic [OUT_W-1:0] outstanding_r;
  logic [16:0] lo_sum;

  assign to_boundary = 5'd16 - {1'b0, iss_lo_r[3:0]};
  assign beats_left = rec_beats - iss_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= rec_valid && rec_started_r && !aw_grant && !rec_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beats_left < BEATS_W'(to_boundary)) begin
      next_len_r <= 5'(beats_left);
      next_tail_r <= 1'b1;
    end else begin
      next_len_r <= to_boundary;
      next_tail_r <= (beats_left == BEATS_W'(to_boundary));
    end
  end

  assign aw_free = !aw_valid_r || i_awready;
  // The beat written in this cycle counts, because the address leaves a cycle later
  assign aw_grant = next_valid_r && (avail_r + STAGE_CNT_W'(beat_we) >= STAGE_CNT_W'(next_len_r))
                    && aw_free && wq_ready
                    && b_order_ready && done_rec_ready && !i_srst_quiesce && !i_clr
                    && (outstanding_r < OUT_W'(MAX_OUT));
  assign rec_pop = aw_grant && next_tail_r;
  assign lo_sum = {1'b0, iss_lo_r} + 17'(next_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rec_started_r <= 1'b0;
      iss_index_r <= '0;
      aw_valid_r <= 1'b0;
    end else begin
      if (rec_valid && !rec_started_r) begin
        rec_started_r <= 1'b1;
        iss_index_r <= '0;
      end else if (rec_pop) begin
        rec_started_r <= 1'b0;
      end else if (aw_grant) begin
        iss_index_r <= iss_index_r + BEATS_W'(next_len_r);
      end
      if (aw_grant) aw_valid_r <= 1'b1;
      else if (i_awready) aw_valid_r <= 1'b0;
    end
  end

  // Beat address in two parts, so that no wide adder sits in the issue loop
  always_ff @(posedge i_clk) begin
    if (rec_valid && !rec_started_r) begin
      iss_lo_r <= rec_beat[15:0];
      iss_hi_r <= rec_beat[BADDR_W-1:16];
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

  // Beats staged and not yet claimed by an issued burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      avail_r <= '0;
    end else begin
      avail_r <= avail_r + STAGE_CNT_W'(beat_we) - (aw_grant ? STAGE_CNT_W'(next_len_r) : '0);
    end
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
    .i_data({next_len_r, next_tail_r ? rec_tail : 6'd0}),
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
    .WIDTH(TAG_W),
    .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(rec_pop),
    .o_ready(done_rec_ready),
    .i_data(rec_tag),
    .o_valid(done_fifo_valid),
    .i_ready(done_fifo_pop),
    .o_data(done_fifo_tag),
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
    .i_ready(done_fifo_pop),
    .o_data(resp_err),
    .o_count(resp_count)
  );

  assign done_free = !done_valid_r || i_done_ready;
  assign done_fifo_pop = done_fifo_valid && done_free && resp_valid;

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
      done_r.err <= resp_err;
      done_r.tb_crc_ok <= 1'b0;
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
  a_stage_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) stage_count_r <= STAGE_CNT_W'(STAGE));
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) beat_we |-> stage_room);
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) stage_re |-> stage_count_r != '0);
  a_avail_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) avail_r <= stage_count_r);
  a_burst_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> avail_r + STAGE_CNT_W'(beat_we) >= STAGE_CNT_W'(next_len_r) && next_len_r != '0
                 && next_len_r <= 5'd16);
  a_burst_in_1k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> 32'(iss_lo_r[3:0]) + 32'(next_len_r) <= 16);
  a_burst_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant |-> 32'(iss_index_r) + 32'(next_len_r) <= 32'(rec_beats));
  a_rec_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_rec_valid && o_rec_ready |-> i_rec_beats != '0);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) rd_inflight_r |-> out_ready);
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
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) b_take |-> b_order_valid);
  a_resp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) b_take && b_order_last |-> resp_ready);
  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(MAX_OUT));
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_done_valid && !i_done_ready && !i_clr |=> o_done_valid && $stable(
      o_done
  ));
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_order_count <= $bits(
      b_order_count
  )'(MAX_OUT) && wq_count <= $bits(
      wq_count
  )'(WQ_DEPTH) && done_count <= $bits(
      done_count
  )'(DONE_DEPTH) && resp_count <= $bits(
      resp_count
  )'(DONE_DEPTH));
`endif

endmodule
