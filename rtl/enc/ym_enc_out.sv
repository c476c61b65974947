// Encoder output run

module ym_enc_out
  import ym_pkg::*;
#(
  parameter int unsigned STAGE_DEPTH = 32,
  localparam int unsigned LANES = ENC_SEG_BITS,
  localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,
  output logic o_axi_idle,

  // Legal transport blocks in descriptor order
  input  logic i_tb_valid,
  output logic o_tb_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // only tag, g and out_addr of the record are used
  input  ym_tb_ctx_t i_tb,
  /* verilator lint_on UNUSEDSIGNAL */

  // Selected bits from the rate matcher, first bit at the top
  input  logic i_bits_valid,
  output logic o_bits_ready,
  input  logic [LANES-1:0] i_bits_data,
  input  logic [COUNT_W-1:0] i_bits_count,
  /* verilator lint_off UNUSEDSIGNAL */ // a block may end anywhere in a beat
  input  logic i_bits_blk_last,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic i_bits_tb_last,

  // Write request toward the host write arbiter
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

  // Transport-block outcome, err on a write error response
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done
);

  localparam int unsigned BEATS_W = G_W - 8;
  localparam int unsigned FILL_W = $clog2(AXI_DATA_W);
  localparam int unsigned TOTAL_W = $clog2(AXI_DATA_W + LANES);
  localparam int unsigned WIDE_W = AXI_DATA_W + LANES;

  logic clr;
  assign clr = i_srst_clear;

  // Hand each record to the writer as one run
  logic rec_valid;
  logic rec_ready;
  logic [G_W:0] g_rounded;
  logic [5:0] rec_tail;

  assign rec_valid = i_tb_valid && i_rst_n && !clr;
  assign o_tb_ready = rec_ready && i_rst_n && !clr;
  assign g_rounded = {1'b0, i_tb.job.g} + (G_W + 1)'(AXI_DATA_W - 1);
  assign rec_tail = 6'(({1'b0, i_tb.job.g[8:0]} + 10'd7) >> 3);

  // Register the stream, so that its ready does not wait for the writer
  logic in_valid;
  logic in_ready;
  logic [LANES-1:0] in_data;
  logic [COUNT_W-1:0] in_count;
  logic in_tb_last;

  logic skid_ready;

  assign o_bits_ready = skid_ready && i_rst_n && !clr;

  ym_skid #(
    .WIDTH(LANES + COUNT_W + 1)
  ) u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(i_bits_valid),
    .o_ready(skid_ready),
    .i_data({i_bits_data, i_bits_count, i_bits_tb_last}),
    .o_valid(in_valid),
    .i_ready(in_ready),
    .o_data({in_data, in_count, in_tb_last})
  );

  // Pack the chunks into beats at bit granularity. The accumulator keeps the run's
  // first bit at its top and is zero below the fill, so every unused bit stays zero.
  logic [AXI_DATA_W-1:0] acc_r;
  logic [FILL_W-1:0] fill_r;
  logic flush_r;
  logic beat_valid_r;
  logic [AXI_DATA_W-1:0] beat_r;
  logic beat_last_r;
  logic beat_ready;
  logic beat_free;
  logic take;
  logic [LANES-1:0] masked;
  logic [WIDE_W-1:0] merged;
  logic [TOTAL_W-1:0] total;
  logic full;
  logic emit;

  assign beat_free = !beat_valid_r || beat_ready;
  assign take = in_valid && !flush_r && beat_free && !clr;
  assign in_ready = take;

  assign masked = in_data & ~({LANES{1'b1}} >> in_count);
  assign merged = {acc_r, LANES'(0)} | ({masked, AXI_DATA_W'(0)} >> fill_r);
  assign total = TOTAL_W'(fill_r) + TOTAL_W'(in_count);
  assign full = (total >= TOTAL_W'(AXI_DATA_W));
  assign emit = (take && (full || in_tb_last)) || (flush_r && beat_free && !clr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      acc_r <= '0;
      fill_r <= '0;
      flush_r <= 1'b0;
    end else if (flush_r) begin
      if (beat_free) begin
        acc_r <= '0;
        fill_r <= '0;
        flush_r <= 1'b0;
      end
    end else if (take) begin
      if (full) begin
        acc_r <= {merged[LANES-1:0], (AXI_DATA_W - LANES)'(0)};
        fill_r <= FILL_W'(total - TOTAL_W'(AXI_DATA_W));
        flush_r <= in_tb_last && (total != TOTAL_W'(AXI_DATA_W));
      end else if (in_tb_last) begin
        acc_r <= '0;
        fill_r <= '0;
      end else begin
        acc_r <= merged[WIDE_W-1-:AXI_DATA_W];
        fill_r <= FILL_W'(total);
      end
    end
  end

  // Hold one beat toward the writer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      beat_valid_r <= 1'b0;
    end else if (emit) begin
      beat_valid_r <= 1'b1;
    end else if (beat_ready) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      beat_r <= flush_r ? acc_r : merged[WIDE_W-1-:AXI_DATA_W];
      beat_last_r <= flush_r || (in_tb_last && total <= TOTAL_W'(AXI_DATA_W));
    end
  end

  // Byte k of the beat holds run bits 8k to 8k + 7, the first of them at bit 7
  logic [AXI_DATA_W-1:0] beat_bytes;

  always_comb begin
    for (int k = 0; k < AXI_STRB_W; k++) beat_bytes[8*k+:8] = beat_r[AXI_DATA_W-1-8*k-:8];
  end

  // Stage and write the run
  ym_wr_run #(
    .STAGE_DEPTH(STAGE_DEPTH),
    .BEATS_W(BEATS_W),
    .HAS_CHECK(0)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_clr(clr),
    .o_axi_idle(o_axi_idle),
    .i_rec_valid(rec_valid),
    .o_rec_ready(rec_ready),
    .i_rec_tag(i_tb.job.tag),
    .i_rec_beat(i_tb.job.out_addr[AXI_ADDR_W-1:6]),
    .i_rec_beats(BEATS_W'(g_rounded >> 9)),
    .i_rec_tail(rec_tail),
    .i_rec_skip(1'b0),
    .i_beat_valid(beat_valid_r),
    .o_beat_ready(beat_ready),
    .i_beat_data(beat_bytes),
    .i_beat_last(beat_last_r),
    .i_check_valid(1'b0),
    .i_check_ok(1'b0),
    .o_awvalid(o_awvalid),
    .i_awready(i_awready),
    .o_awaddr(o_awaddr),
    .o_awlen(o_awlen),
    .o_wvalid(o_wvalid),
    .i_wready(i_wready),
    .o_wdata(o_wdata),
    .o_wstrb(o_wstrb),
    .o_wlast(o_wlast),
    .i_bvalid(i_bvalid),
    .o_bready(o_bready),
    .i_bresp(i_bresp),
    .o_done_valid(o_done_valid),
    .i_done_ready(i_done_ready),
    .o_done(o_done)
  );

`ifndef SYNTHESIS
  a_count_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    take |-> in_count != '0 && in_count <= COUNT_W'(LANES));
  a_acc_zero_below_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    (acc_r & ({AXI_DATA_W{1'b1}} >> fill_r)) == '0);
  a_flush_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) flush_r |-> fill_r != '0);
  a_tb_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_tb_valid && o_tb_ready |-> i_tb.job.out_addr[5:0] == '0 && i_tb.job.g != '0);
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_done_valid && !i_done_ready && !clr |=> o_done_valid && $stable(
      o_done
  ));
`endif

endmodule
