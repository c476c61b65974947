// Drain order proof of ym_soft_order

module ym_soft_order_prove
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clr,

  // Dispatch of a block to a core, with or without soft_en
  input logic i_dispatch,
  input logic i_dispatch_core,
  input logic i_dispatch_soft,

  // Export buffer free
  input logic i_accept,

  // Per core, the end of the head block, a column offer and its last flag
  input logic [1:0] i_end,
  input logic [1:0] i_offer,
  input logic [1:0] i_offer_last
);

  localparam int unsigned DEC_CORES = 2;
  localparam int unsigned DEPTH = 2 * DEC_CORES;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned CNT_W = 3;

  // Reset in the first cycle
  logic init_r = 1'b1;
  logic armed_r = 1'b0;
  logic clear;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    armed_r <= armed_r || !i_rst_n;
  end

  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  assign clear = !i_rst_n || i_clr;

  // Design under proof
  logic soft_full;
  logic [DEC_CORES-1:0] req;
  ym_cb_ctx_t ctx [DEC_CORES];
  logic [DEC_CORES-1:0] grant;
  logic [DEC_CORES-1:0] col_valid;
  logic [Z_MAX*LLR_W-1:0] col_data [DEC_CORES];
  logic [COL_W-1:0] col_index [DEC_CORES];
  logic [DEC_CORES-1:0] col_last;
  logic start;
  ym_cb_ctx_t start_ctx;
  logic out_valid;
  logic [Z_MAX*LLR_W-1:0] out_data;
  logic [COL_W-1:0] out_index;
  logic out_last;
  logic draining;

  ym_soft_order #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_order_push(i_dispatch),
    .i_order_core(i_dispatch_core),
    .i_order_soft(i_dispatch_soft),
    .o_soft_full(soft_full),
    .i_accept(i_accept),
    .i_soft_req(req),
    .i_soft_ctx(ctx),
    .o_soft_grant(grant),
    .i_soft_col_valid(col_valid),
    .i_soft_col_data(col_data),
    .i_soft_col_index(col_index),
    .i_soft_col_last(col_last),
    .o_start(start),
    .o_start_ctx(start_ctx),
    .o_col_valid(out_valid),
    .o_col_data(out_data),
    .o_col_index(out_index),
    .o_col_last(out_last),
    .o_draining(draining)
  );

  // The channel buffer never dispatches a soft block into a full queue
  assume property (@(posedge i_clk) !(i_dispatch && i_dispatch_soft) || !soft_full);

  // Number the soft dispatches, and count drains at the queue pop and at the output
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] expect_r;
  logic [SEQ_W-1:0] expect_in_r;
  logic [SEQ_W-1:0] outstanding;
  logic soft_push;
  logic leave;
  logic leave_in;

  assign soft_push = i_dispatch && i_dispatch_soft;
  assign outstanding = seq_r - expect_in_r;
  assign leave = out_valid && out_last;
  assign leave_in = u_dut.pop;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      seq_r <= '0;
      expect_r <= '0;
      expect_in_r <= '0;
    end else begin
      if (soft_push) seq_r <= seq_r + 1'b1;
      if (leave) expect_r <= expect_r + 1'b1;
      if (leave_in) expect_in_r <= expect_in_r + 1'b1;
    end
  end

  // Abstract cores: each ends its soft blocks oldest first after a free delay, asks for the
  // drain, and streams its columns after the grant
  logic [DEC_CORES-1:0][DEPTH-1:0][SEQ_W-1:0] given_r;
  logic [DEC_CORES-1:0][CNT_W-1:0] given_count_r;
  logic [DEC_CORES-1:0] req_r;
  logic [DEC_CORES-1:0] stream_r;

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    logic give;
    logic done;
    logic [CNT_W-1:0] kept;

    assign give = soft_push && (i_dispatch_core == 1'(c));
    assign col_valid[c] = stream_r[c] && i_offer[c];
    assign col_last[c] = i_offer_last[c];
    assign done = col_valid[c] && col_last[c];
    assign kept = given_count_r[c] - CNT_W'(done);

    always_ff @(posedge i_clk) begin
      if (clear) begin
        given_count_r[c] <= '0;
        req_r[c] <= 1'b0;
        stream_r[c] <= 1'b0;
      end else begin
        for (int k = 0; k < DEPTH; k++) begin
          if (done) given_r[c][k] <= (k < DEPTH - 1) ? given_r[c][k+1] : '0;
          if (give && kept == CNT_W'(k)) given_r[c][k] <= seq_r;
        end
        given_count_r[c] <= kept + CNT_W'(give);
        if (grant[c]) begin
          req_r[c] <= 1'b0;
          stream_r[c] <= 1'b1;
        end else if (!req_r[c] && !stream_r[c] && given_count_r[c] != '0 && i_end[c]) begin
          req_r[c] <= 1'b1;
        end
        if (done) stream_r[c] <= 1'b0;
      end
    end

    // The block's number in its context and in every column
    always_comb begin
      ctx[c] = '0;
      ctx[c].tag = TAG_W'(given_r[c][0]);
    end
    assign req[c] = req_r[c];
    assign col_data[c] = (Z_MAX * LLR_W)'(given_r[c][0]);
    assign col_index[c] = COL_W'(2);
  end

  // Drains start and leave in dispatch order, each exactly once
  a_grant_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !start || start_ctx.tag == TAG_W'(expect_in_r));
  a_col_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !out_valid || out_data == (Z_MAX * LLR_W)'(expect_r));
  a_no_phantom :
  assert property (@(posedge i_clk) !armed_r || clear || !leave_in || outstanding != '0);
  a_grant_once :
  assert property (@(posedge i_clk) !armed_r || clear || (grant & stream_r) == '0);
  a_cols_granted_only :
  assert property (@(posedge i_clk) !armed_r || (col_valid & ~stream_r) == '0);
  a_full_exact :
  assert property (@(posedge i_clk) !armed_r || soft_full == (outstanding == SEQ_W'(DEPTH)));

  // The head core gets the grant as soon as it asks and the buffer is free
  logic head_core;
  logic head_held;

  assign head_held = given_count_r[0] != '0 && given_r[0][0] == expect_in_r;
  assign head_core = !head_held;

  a_progress :
  assert property (@(posedge i_clk) !armed_r || clear || outstanding == '0 || draining || !i_accept
    || !req_r[head_core] || grant[head_core]);

  // Invariants that make the proof inductive
  logic [DEPTH-1:0] queue_valid;
  logic [DEPTH-1:0] queue_core;
  logic [DEPTH-1:0] slot_ok;
  logic [CNT_W-1:0] queue_count;
  logic [CNT_W-1:0] rank_count [DEC_CORES];

  always_comb begin
    queue_count = '0;
    for (int c = 0; c < DEC_CORES; c++) rank_count[c] = '0;
    for (int k = 0; k < DEPTH; k++) begin
      queue_valid[k] = u_dut.valid_r[k];
      queue_core[k] = u_dut.core_r[k];
      slot_ok[k] = 1'b1;
      if (queue_valid[k]) begin
        slot_ok[k] = rank_count[queue_core[k]] < given_count_r[queue_core[k]]
                  && given_r[queue_core[k]][rank_count[queue_core[k]]] == expect_in_r + SEQ_W'(k);
        rank_count[queue_core[k]] = rank_count[queue_core[k]] + 1'b1;
        queue_count = queue_count + 1'b1;
      end
    end
  end

  a_queue_packed :
  assert property (@(posedge i_clk) !armed_r || (queue_valid & (queue_valid + 1'b1)) == '0);
  a_queue_count :
  assert property (@(posedge i_clk) !armed_r || SEQ_W'(queue_count) == outstanding);
  a_queue_slots :
  assert property (@(posedge i_clk) !armed_r || &slot_ok);
  a_core0_count :
  assert property (@(posedge i_clk) !armed_r || rank_count[0] == given_count_r[0]);
  a_core1_count :
  assert property (@(posedge i_clk) !armed_r || rank_count[1] == given_count_r[1]);
  a_out_lag :
  assert property (@(posedge i_clk) !armed_r || expect_in_r == expect_r + SEQ_W'(leave));
  a_draining_head :
  assert property (@(posedge i_clk) !armed_r
    || (draining == (stream_r != '0)
        && (!stream_r[0] || (queue_valid[0] && queue_core[0] == 1'b0 && !req_r[0]))
        && (!stream_r[1] || (queue_valid[0] && queue_core[0] == 1'b1 && !req_r[1]))));
  a_req_owned :
  assert property (@(posedge i_clk) !armed_r
    || ((!req_r[0] || given_count_r[0] != '0) && (!req_r[1] || given_count_r[1] != '0)));
  a_out_valid_block :
  assert property (@(posedge i_clk) !armed_r || !out_valid || out_last || draining);

  // Two drains in a row while a later block of the other core waits
  c_overtake :
  cover property (@(posedge i_clk) armed_r && !clear && leave && req_r[1] && given_r[1][0] != expect_in_r);

endmodule
