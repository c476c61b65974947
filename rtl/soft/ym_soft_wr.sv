// Soft-stream packing and host writes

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

  localparam int unsigned BEATS_W = G_W - 6;

  // Pack chunks into beats, so that a block starts in mid-beat where the previous one ended
  logic [WORD_W-1:0] partial_r;
  logic [5:0] fill_r;
  logic flush_r;
  logic chunk_take;
  logic [WORD_W-1:0] rotated;
  logic [WORD_W-1:0] merged;
  logic [6:0] total;
  logic beat_valid;
  logic beat_ready;
  logic beat_last;
  logic [WORD_W-1:0] beat_data;

  // Every chunk waits for the writer's ready, also one that completes no beat, to keep the ready
  // path short
  assign chunk_take = i_chunk_valid && !flush_r && beat_ready && !i_clr;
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
  assign beat_valid = flush_r || (i_chunk_valid && (total >= 7'(WORD_POS) || i_chunk_tb_last));
  assign beat_last = flush_r || (i_chunk_tb_last && total <= 7'(WORD_POS));
  assign beat_data = flush_r ? partial_r : merged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      fill_r <= '0;
      flush_r <= 1'b0;
    end else if (flush_r) begin
      if (beat_ready) begin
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

  // Stage and write the run. The stage holds two full bursts, so that the packer keeps its rate
  // while one of them is read out, although the room flag lags the read by a cycle.
  ym_wr_run #(
    .STAGE_DEPTH(2 * AXI_MAX_BURST),
    .BEATS_W(BEATS_W),
    .HAS_CHECK(1'b0)
  ) u_run (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_clr(i_clr),
    .o_axi_idle(o_axi_idle),
    .i_rec_valid(i_rec_valid),
    .o_rec_ready(o_rec_ready),
    .i_rec_tag(i_rec_tag),
    .i_rec_beat(i_rec_beat),
    .i_rec_beats(i_rec_beats),
    .i_rec_tail(i_rec_tail),
    .i_rec_skip(1'b0),
    .i_beat_valid(beat_valid),
    .o_beat_ready(beat_ready),
    .i_beat_data(beat_data),
    .i_beat_last(beat_last),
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
  a_flush_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) flush_r |-> fill_r != '0);
`endif

endmodule
