// Payload reads and read buffer

module ym_enc_in_rd
  import ym_pkg::*;
  import ym_enc_in_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  // Transport blocks to read, legal jobs only
  input  logic i_tb_valid,
  output logic o_tb_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // the rate-matching fields serve other units
  input  ym_tb_ctx_t i_tb,
  /* verilator lint_on UNUSEDSIGNAL */

  // Payload reads toward the host read arbiter
  output logic o_arvalid,
  input  logic i_arready,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [AXI_LEN_W-1:0] o_arlen,
  input  logic i_rvalid,
  output logic o_rready,
  input  logic [AXI_DATA_W-1:0] i_rdata,
  input  logic [1:0] i_rresp,
  input  logic i_rlast,
  output logic o_axi_idle,

  // Transport blocks in read order
  output logic o_job_valid,
  input  logic i_job_ready,
  output ym_enc_in_tb_t o_job,

  // Payload beats in read order and transmission bit order, zero after an error response
  output logic o_beat_valid,
  input  logic i_beat_ready,
  output logic [AXI_DATA_W-1:0] o_beat,
  output logic o_beat_err
);

  localparam int unsigned RDB_DEPTH = 64;
  localparam int unsigned RDB_AW = $clog2(RDB_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(RDB_DEPTH + 1);
  localparam int unsigned MAX_OUT = ENC_PAYLOAD_BURSTS;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned REC_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned PF_DEPTH = 2;
  localparam int unsigned PF_W = $clog2(PF_DEPTH + 1);
  localparam int unsigned LEN_W = $clog2(AXI_MAX_BURST + 1);
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned KB_LSB = 10;

  logic clr;
  logic up;
  assign clr = i_srst_clear;
  assign up = i_rst_n && !clr;

  // Burst walk of the current transport block
  logic [AXI_ADDR_W-1:KB_LSB] addr_kb_r;
  logic [AXI_ADDR_W-1:KB_LSB] addr_kb_inc_r;
  logic kb_inc_ok_r;
  logic [KB_LSB-1:6] addr_beat_r;
  logic [BEATS_W-1:0] left_r;
  logic arvalid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [LEN_W-1:0] arlen_r;
  logic [OUT_W-1:0] out_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [REC_W-1:0] rec_held_r;

  logic job_fifo_ready;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic tb_take;
  ym_enc_in_tb_t job_new;
  logic [LEN_W-1:0] to_boundary;
  logic [LEN_W-1:0] burst_len;
  logic can_issue;
  logic ar_take;
  logic r_take;
  logic r_end;
  logic pf_issue;
  logic rec_pop;

  // Take the next transport block once the last burst of the current one is issued
  assign o_tb_ready = up && !i_srst_quiesce && (left_r == '0) && job_fifo_ready;
  assign tb_take = i_tb_valid && o_tb_ready;

  always_comb begin
    job_new.tag = i_tb.job.tag;
    job_new.tbs = i_tb.job.tbs;
    job_new.beats = BEATS_W'(((TBS_W + 1)'(i_tb.job.tbs) + (TBS_W + 1)'(AXI_DATA_W - 1)) >> 9);
    job_new.num_cb = i_tb.num_cb;
    job_new.seg_bits = i_tb.kprime - ((i_tb.num_cb > CB_IDX_W'(1)) ? KP_W'(CB_CRC_BITS) : '0);
    job_new.crc24 = i_tb.tb_crc24;
    job_new.zc = i_tb.zc;
    job_new.bg2 = i_tb.job.bg2;
  end

  ym_fifo #(
    .WIDTH($bits(ym_enc_in_tb_t)),
    .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(tb_take),
    .o_ready(job_fifo_ready),
    .i_data(job_new),
    .o_valid(o_job_valid),
    .i_ready(i_job_ready),
    .o_data(o_job),
    .o_count(job_count)
  );

  // Cut bursts at 1 KB boundaries and at the end of the run
  assign to_boundary = LEN_W'(AXI_MAX_BURST) - LEN_W'(addr_beat_r);
  assign burst_len = (left_r < BEATS_W'(to_boundary)) ? LEN_W'(left_r) : to_boundary;

  // Issue a burst only with buffer room for every beat of it
  assign can_issue = up && !i_srst_quiesce && (left_r != '0) && !arvalid_r && kb_inc_ok_r
                     && (out_r < OUT_W'(MAX_OUT)) && (credit_r >= CREDIT_W'(burst_len))
                     && (rec_held_r < REC_W'(REC_DEPTH));
  assign ar_take = arvalid_r && i_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      left_r <= '0;
      arvalid_r <= 1'b0;
      out_r <= '0;
    end else begin
      if (tb_take) begin
        left_r <= job_new.beats;
      end else if (can_issue) begin
        left_r <= left_r - BEATS_W'(burst_len);
      end

      if (can_issue) arvalid_r <= 1'b1;
      else if (ar_take) arvalid_r <= 1'b0;

      out_r <= out_r + OUT_W'(ar_take) - OUT_W'(r_end);
    end
  end

  // Step the address within its 1 KB block, and take the next block from a register incremented
  // a cycle ahead, because a 54-bit carry chain does not fit in the issue cycle. Requests are at
  // least two cycles apart, so only the first one after a new transport block waits for it.
  always_ff @(posedge i_clk) begin
    if (tb_take) begin
      addr_kb_r <= i_tb.job.harq_addr[AXI_ADDR_W-1:KB_LSB];
      addr_beat_r <= i_tb.job.harq_addr[KB_LSB-1:6];
    end else if (can_issue) begin
      addr_beat_r <= addr_beat_r + (KB_LSB - 6)'(burst_len);
      if (burst_len == to_boundary) addr_kb_r <= addr_kb_inc_r;
    end
    addr_kb_inc_r <= addr_kb_r + 1'b1;
    if (can_issue) begin
      araddr_r <= {addr_kb_r, addr_beat_r, 6'd0};
      arlen_r <= burst_len;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      kb_inc_ok_r <= 1'b0;
    end else begin
      kb_inc_ok_r <= !tb_take && !(can_issue && (burst_len == to_boundary));
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_araddr = araddr_r;
  assign o_arlen = AXI_LEN_W'(arlen_r - 1'b1);

  // A request shown but not yet taken may be withdrawn by the clear, so only taken bursts count
  assign o_axi_idle = (out_r == '0) && !ar_take;

  // Write every beat into the buffer in arrival order
  logic [RDB_AW-1:0] wptr_r;
  logic [RDB_AW-1:0] rptr_r;
  logic [LEN_W-2:0] r_beats_r;
  logic r_err_r;
  logic r_beat_err;

  assign o_rready = up;
  assign r_take = i_rvalid && o_rready;
  assign r_end = r_take && i_rlast;
  assign r_beat_err = (i_rresp != AXI_RESP_OKAY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      wptr_r <= '0;
      r_beats_r <= '0;
      r_err_r <= 1'b0;
    end else if (r_take) begin
      wptr_r <= wptr_r + 1'b1;
      r_beats_r <= i_rlast ? '0 : r_beats_r + 1'b1;
      r_err_r <= !i_rlast && (r_err_r || r_beat_err);
    end
  end

  // Completed bursts with their error flag
  logic [AXI_DATA_W-1:0] rdb_rdata;
  logic [LEN_W-2:0] rec_used_r;
  logic pf_inflight_r;
  logic pf_err_r;
  logic pf_ready;
  logic [PF_W-1:0] pf_count;
  logic rec_valid;
  logic rec_in_ready;
  logic [LEN_W-1:0] rec_data;
  logic [REC_W-1:0] rec_count;

  ym_fifo #(
    .WIDTH(LEN_W),
    .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(r_end),
    .o_ready(rec_in_ready),
    .i_data({r_err_r || r_beat_err, r_beats_r}),
    .o_valid(rec_valid),
    .i_ready(rec_pop),
    .o_data(rec_data),
    .o_count(rec_count)
  );

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(RDB_DEPTH)
  ) u_rdb (
    .i_clk(i_clk),
    .i_we(r_take),
    .i_waddr(wptr_r),
    .i_wdata(i_rdata),
    .i_re(pf_issue),
    .i_raddr(rptr_r),
    .o_rdata(rdb_rdata)
  );

  // Move the beats of completed bursts into the prefetch FIFO
  assign pf_issue = up && rec_valid && ((PF_W + 1)'(pf_count) + (PF_W + 1)'(pf_inflight_r) < (PF_W + 1)'(PF_DEPTH));
  assign rec_pop = pf_issue && (rec_used_r == rec_data[LEN_W-2:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      rptr_r <= '0;
      rec_used_r <= '0;
      pf_inflight_r <= 1'b0;
    end else begin
      pf_inflight_r <= pf_issue;
      if (pf_issue) begin
        rptr_r <= rptr_r + 1'b1;
        rec_used_r <= rec_pop ? '0 : rec_used_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_issue) pf_err_r <= rec_data[LEN_W-1];
  end

  ym_fifo #(
    .WIDTH(AXI_DATA_W + 1),
    .DEPTH(PF_DEPTH)
  ) u_prefetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(pf_inflight_r),
    .o_ready(pf_ready),
    .i_data({pf_err_r, pf_err_r ? '0 : stream_order(rdb_rdata)}),
    .o_valid(o_beat_valid),
    .i_ready(i_beat_ready),
    .o_data({o_beat_err, o_beat}),
    .o_count(pf_count)
  );

  // Reserve buffer room at the request and free it as beats leave the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      credit_r <= CREDIT_W'(RDB_DEPTH);
      rec_held_r <= '0;
    end else begin
      credit_r <= credit_r - (can_issue ? CREDIT_W'(burst_len) : '0) + CREDIT_W'(pf_issue);
      rec_held_r <= rec_held_r + REC_W'(can_issue) - REC_W'(rec_pop);
    end
  end

`ifndef SYNTHESIS
  // Beats in the buffer or on their way, counted from the requests
  logic [CREDIT_W:0] expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      expected_r <= '0;
    end else begin
      expected_r <= expected_r + (can_issue ? (CREDIT_W + 1)'(burst_len) : '0) - (CREDIT_W + 1)'(pf_issue);
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_arvalid && !i_arready && !clr |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ));
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_r <= OUT_W'(MAX_OUT));
  a_no_stray_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) i_rvalid |-> out_r != '0);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(RDB_DEPTH));
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    32'(credit_r) + 32'(expected_r) == RDB_DEPTH);
  a_burst_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    can_issue |-> (burst_len != '0) && (32'(addr_beat_r) + 32'(burst_len) <= AXI_MAX_BURST));
  a_kb_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    kb_inc_ok_r && (left_r != '0) |-> addr_kb_inc_r == addr_kb_r + 1'b1);
  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) tb_take |-> i_tb.job.harq_addr[5:0] == '0);
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) r_end |-> rec_in_ready);
  a_rec_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_count <= REC_W'(REC_DEPTH));
  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) pf_inflight_r |-> pf_ready);
  a_job_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOB_DEPTH);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_arvalid && !o_beat_valid && !o_job_valid);
`endif

endmodule
