// Output buffer and host writes

module ym_out_wr
  import ym_pkg::*;
#(
  parameter int unsigned BUF_DEPTH = 64
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_clr,
  output logic o_axi_idle,

  // Transport block record at its start
  input  logic i_rec_valid,
  output logic o_rec_ready,
  input  logic [TAG_W-1:0] i_rec_tag,
  input  logic [AXI_ADDR_W-7:0] i_rec_beat,
  input  logic [15:0] i_rec_beats,
  input  logic [5:0] i_rec_tail,
  input  logic i_rec_skip,

  // Beats in wire order, the last one marked
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat,
  input  logic i_beat_last,

  // Transport-block CRC check
  input  logic i_crc_valid,
  input  logic i_crc_ok,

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
  localparam int unsigned BUF_AW = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned OUT_W = $clog2(MAX_OUT + 1);

  // Records of up to two transport blocks, shared by the input and issue sides
  logic [1:0] rec_valid_r;
  logic [TAG_W-1:0] rec_tag_r [2];
  logic [BADDR_W-1:0] rec_beat_r [2];
  logic [BADDR_W-17:0] rec_inc_r [2];
  logic [15:0] rec_beats_r [2];
  logic [5:0] rec_tail_r [2];
  logic [1:0] rec_skip_r;
  logic rec_wr_ptr_r;
  logic in_ptr_r;
  logic iss_ptr_r;
  logic [1:0] in_done_r;

  logic in_finish;
  logic iss_finish;

  assign o_rec_ready = !rec_valid_r[rec_wr_ptr_r] && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      rec_valid_r <= '0;
      rec_wr_ptr_r <= 1'b0;
      in_done_r <= '0;
    end else begin
      if (i_rec_valid && o_rec_ready) begin
        rec_valid_r[rec_wr_ptr_r] <= 1'b1;
        in_done_r[rec_wr_ptr_r] <= 1'b0;
        rec_wr_ptr_r <= !rec_wr_ptr_r;
      end
      if (in_finish) in_done_r[in_ptr_r] <= 1'b1;
      if (iss_finish) rec_valid_r[iss_ptr_r] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rec_valid && o_rec_ready) begin
      rec_tag_r[rec_wr_ptr_r] <= i_rec_tag;
      rec_beat_r[rec_wr_ptr_r] <= i_rec_beat;
      rec_beats_r[rec_wr_ptr_r] <= i_rec_beats;
      rec_tail_r[rec_wr_ptr_r] <= i_rec_tail;
      rec_skip_r[rec_wr_ptr_r] <= i_rec_skip;
      rec_inc_r[rec_wr_ptr_r] <= i_rec_beat[BADDR_W-1:16] + 1'b1;
    end
  end

  // Input side: buffer the beats that fall inside the transport block
  logic [15:0] in_index_r;
  logic [BUF_AW-1:0] buf_wptr_r;
  logic [BUF_CNT_W-1:0] buf_count_r;
  logic in_active;
  logic in_keep;
  logic buf_we;
  logic buf_re;
  logic port_for_read;
  logic beat_take;

  assign in_active = rec_valid_r[in_ptr_r] && !in_done_r[in_ptr_r] && !rec_skip_r[in_ptr_r];
  assign in_keep = (in_index_r < rec_beats_r[in_ptr_r]);
  assign o_beat_ready = in_active && !port_for_read
                        && (!in_keep || (buf_count_r != BUF_CNT_W'(BUF_DEPTH)));
  assign beat_take = i_beat_valid && o_beat_ready;
  assign buf_we = beat_take && in_keep;
  assign in_finish = (beat_take && i_beat_last)
                     || (rec_valid_r[in_ptr_r] && !in_done_r[in_ptr_r] && rec_skip_r[in_ptr_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      in_ptr_r <= 1'b0;
      in_index_r <= '0;
      buf_wptr_r <= '0;
    end else begin
      if (buf_we) buf_wptr_r <= buf_wptr_r + 1'b1;
      if (in_finish) begin
        in_ptr_r <= !in_ptr_r;
        in_index_r <= '0;
      end else if (beat_take) begin
        in_index_r <= in_index_r + 1'b1;
      end
    end
  end

  // Issue side: a burst ends at a 16-beat address boundary or at the block's end.
  // The next burst is computed a cycle ahead, and a grant drops it for a cycle.
  logic [15:0] iss_index_r;
  logic [15:0] iss_end;
  logic [4:0] to_boundary;
  logic [3:0] iss_lo;
  logic [16:0] iss_low;
  logic [BADDR_W-1:0] iss_addr;
  logic iss_all_buffered;
  logic iss_active;
  logic iss_empty_tb;
  logic next_valid_r;
  logic [15:0] next_end_r;
  logic [4:0] next_len_r;
  logic next_tail_r;
  logic [BADDR_W-1:0] next_beat_r;
  logic burst_ready;
  logic aw_valid_r;
  logic [BADDR_W-1:0] aw_beat_r;
  logic [4:0] aw_len_r;
  logic aw_free;
  logic wq_ready;
  logic aw_grant;
  logic done_rec_ready;
  logic crc_fifo_valid;
  logic crc_fifo_ok;
  logic [OUT_W-1:0] outstanding_r;
  logic b_order_ready;

  assign iss_active = rec_valid_r[iss_ptr_r];
  assign iss_lo = rec_beat_r[iss_ptr_r][3:0] + iss_index_r[3:0];
  assign to_boundary = 5'd16 - {1'b0, iss_lo};
  assign iss_end = ((rec_beats_r[iss_ptr_r] - iss_index_r) < 16'(to_boundary))
                   ? rec_beats_r[iss_ptr_r] : iss_index_r + 16'(to_boundary);
  assign iss_low = {1'b0, rec_beat_r[iss_ptr_r][15:0]} + {1'b0, iss_index_r};
  assign iss_addr = {iss_low[16] ? rec_inc_r[iss_ptr_r] : rec_beat_r[iss_ptr_r][BADDR_W-1:16],
                     iss_low[15:0]};
  assign iss_all_buffered = (in_ptr_r != iss_ptr_r) || in_done_r[iss_ptr_r];
  assign iss_empty_tb = (iss_index_r == rec_beats_r[iss_ptr_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= iss_active && !iss_empty_tb && !rec_skip_r[iss_ptr_r] && !aw_grant && !iss_finish;
    end
  end

  always_ff @(posedge i_clk) begin
    next_end_r <= iss_end;
    next_len_r <= 5'(iss_end - iss_index_r);
    next_tail_r <= (iss_end == rec_beats_r[iss_ptr_r]);
    next_beat_r <= iss_addr;
  end

  assign burst_ready = iss_all_buffered || (in_index_r >= next_end_r);
  assign aw_free = !aw_valid_r || i_awready;
  assign aw_grant = next_valid_r && burst_ready && aw_free && wq_ready && !i_srst_quiesce
                    && (outstanding_r < OUT_W'(MAX_OUT)) && b_order_ready;

  // The record leaves once its last burst is issued and its CRC result is known
  assign iss_finish = iss_active && iss_all_buffered && done_rec_ready
                      && (rec_skip_r[iss_ptr_r] || (iss_empty_tb && crc_fifo_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      iss_ptr_r <= 1'b0;
      iss_index_r <= '0;
      aw_valid_r <= 1'b0;
    end else begin
      if (aw_grant) begin
        aw_valid_r <= 1'b1;
        iss_index_r <= next_end_r;
      end else if (i_awready) begin
        aw_valid_r <= 1'b0;
      end
      if (iss_finish) begin
        iss_ptr_r <= !iss_ptr_r;
        iss_index_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_grant) begin
      aw_beat_r <= next_beat_r;
      aw_len_r <= next_len_r;
    end
  end

  assign o_awvalid = aw_valid_r;
  assign o_awaddr = {aw_beat_r, 6'b0};
  assign o_awlen = AXI_LEN_W'(aw_len_r - 1'b1);

  // CRC results wait here for their record
  logic [1:0] crc_count;
  logic crc_fifo_ready;

  ym_fifo #(
    .WIDTH(1),
    .DEPTH(2)
  ) u_crc_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(i_crc_valid),
    .o_ready(crc_fifo_ready),
    .i_data(i_crc_ok),
    .o_valid(crc_fifo_valid),
    .i_ready(iss_finish && !rec_skip_r[iss_ptr_r]),
    .o_data(crc_fifo_ok),
    .o_count(crc_count)
  );

  // Write-data order: burst length and the strobe count of a final partial beat
  logic wq_valid;
  logic wq_pop;
  logic [4:0] wq_len;
  logic [5:0] wq_tail;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic burst_has_tail;

  assign burst_has_tail = next_tail_r;

  ym_fifo #(
    .WIDTH(11),
    .DEPTH(WQ_DEPTH)
  ) u_wq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(aw_grant),
    .o_ready(wq_ready),
    .i_data({next_len_r, burst_has_tail ? rec_tail_r[iss_ptr_r] : 6'd0}),
    .o_valid(wq_valid),
    .i_ready(wq_pop),
    .o_data({wq_len, wq_tail}),
    .o_count(wq_count)
  );

  // Read beats for W; the single RAM port serves reads first
  logic [4:0] w_beat_r;
  logic [BUF_AW-1:0] buf_rptr_r;
  logic rd_inflight_r;
  logic rd_last_r;
  logic [5:0] rd_tail_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_ready;
  logic w_last_beat;
  logic [AXI_DATA_W-1:0] buf_rdata;

  assign port_for_read = wq_valid && ((32'(out_count) + 32'(rd_inflight_r)) < OUT_DEPTH);
  assign buf_re = port_for_read;
  assign w_last_beat = (w_beat_r == wq_len - 1'b1);
  assign wq_pop = buf_re && w_last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      w_beat_r <= '0;
      buf_rptr_r <= '0;
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= buf_re;
      if (buf_re) begin
        buf_rptr_r <= buf_rptr_r + 1'b1;
        w_beat_r <= w_last_beat ? '0 : w_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_re) begin
      rd_last_r <= w_last_beat;
      rd_tail_r <= w_last_beat ? wq_tail : 6'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      buf_count_r <= '0;
    end else begin
      buf_count_r <= buf_count_r + BUF_CNT_W'(buf_we) - BUF_CNT_W'(buf_re);
    end
  end

  ym_ram_1rw #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(BUF_DEPTH)
  ) u_buf (
    .i_clk(i_clk),
    .i_en(buf_we || buf_re),
    .i_we(buf_we),
    .i_addr(buf_re ? buf_rptr_r : buf_wptr_r),
    .i_wdata(i_beat),
    .o_rdata(buf_rdata)
  );

  // Strobes: a nonzero tail count enables that many bytes of the final beat
  logic [AXI_STRB_W-1:0] rd_strb;
  logic [AXI_DATA_W+AXI_STRB_W:0] out_data;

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
    .i_data({rd_last_r, rd_strb, buf_rdata}),
    .o_valid(o_wvalid),
    .i_ready(i_wready),
    .o_data(out_data),
    .o_count(out_count)
  );

  assign {o_wlast, o_wstrb, o_wdata} = out_data;

  // Outcomes wait for every write response of their block
  logic done_fifo_valid;
  logic done_fifo_pop;
  logic [TAG_W-1:0] done_fifo_tag;
  logic done_fifo_crc;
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
    .i_data({rec_tag_r[iss_ptr_r], !rec_skip_r[iss_ptr_r] && crc_fifo_ok,
             !rec_skip_r[iss_ptr_r]}),
    .o_valid(done_fifo_valid),
    .i_ready(done_fifo_pop),
    .o_data({done_fifo_tag, done_fifo_crc, done_fifo_writes}),
    .o_count(done_count)
  );

  // One entry per burst marks the last burst of its block
  ym_fifo #(
    .WIDTH(1),
    .DEPTH(MAX_OUT)
  ) u_b_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(aw_grant),
    .o_ready(b_order_ready),
    .i_data(burst_has_tail),
    .o_valid(b_order_valid),
    .i_ready(b_take),
    .o_data(b_order_last),
    .o_count(b_order_count)
  );

  assign o_bready = i_rst_n;
  assign b_take = i_bvalid && i_rst_n;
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
      done_r.tb_crc_ok <= done_fifo_crc;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  // Outstanding bursts, for the limit and the soft reset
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
  a_buf_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    !i_clr |-> buf_count_r <= BUF_CNT_W'(BUF_DEPTH));
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) buf_re && !i_clr |-> buf_count_r != '0);
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) rd_inflight_r && !i_clr |-> out_ready);
  a_crc_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    i_crc_valid && !i_clr |-> crc_fifo_ready && (crc_count < 2'd2));
  a_b_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_order_count <= $bits(b_order_count)'(MAX_OUT));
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
  ));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) b_take && !i_clr |-> b_order_valid);
  a_resp_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    b_take && b_order_last && !i_clr |-> resp_ready);
  a_resp_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_count <= $bits(resp_count)'(DONE_DEPTH));
  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(MAX_OUT));
  a_burst_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    aw_grant && !i_clr |-> (next_len_r <= 5'd16) && (next_len_r != '0)
                 && (next_end_r == iss_index_r + 16'(next_len_r)));
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_done_valid && !i_done_ready && !i_clr |=> o_done_valid && $stable(
      o_done
  ));
  a_done_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_count <= $bits(done_count)'(DONE_DEPTH));
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= $bits(wq_count)'(WQ_DEPTH));
`endif

endmodule
