// Dispatch order proof of ym_out_sel

module ym_out_order
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_clr,

  // Dispatch of a block to a core
  input logic i_dispatch,
  input logic i_dispatch_core,

  // Per core: offer the next result or column, and whether that column is the last
  input logic [1:0] i_offer,
  input logic [1:0] i_offer_last,

  // Output side
  input logic i_res_ready,
  input logic i_col_ready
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
  logic order_full;
  logic [DEC_CORES-1:0] res_valid;
  logic [DEC_CORES-1:0] res_ready;
  ym_cb_result_t res [DEC_CORES];
  logic [DEC_CORES-1:0] col_valid;
  logic [DEC_CORES-1:0] col_ready;
  logic [Z_MAX-1:0] col_data [DEC_CORES];
  logic [4:0] col_index [DEC_CORES];
  logic [DEC_CORES-1:0] col_last;
  logic out_res_valid;
  ym_cb_result_t out_res;
  logic out_col_valid;
  logic [Z_MAX-1:0] out_col_data;
  logic [4:0] out_col_index;
  logic out_col_last;

  ym_out_sel #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_order_push(i_dispatch),
    .i_order_core(i_dispatch_core),
    .o_order_full(order_full),
    .i_dec_res_valid(res_valid),
    .o_dec_res_ready(res_ready),
    .i_dec_res(res),
    .i_dec_col_valid(col_valid),
    .o_dec_col_ready(col_ready),
    .i_dec_col_data(col_data),
    .i_dec_col_index(col_index),
    .i_dec_col_last(col_last),
    .o_res_valid(out_res_valid),
    .i_res_ready(i_res_ready),
    .o_res(out_res),
    .o_col_valid(out_col_valid),
    .i_col_ready(i_col_ready),
    .o_col_data(out_col_data),
    .o_col_index(out_col_index),
    .o_col_last(out_col_last)
  );

  // The channel buffer never dispatches into a full order queue
  assume property (@(posedge i_clk) !i_dispatch || !order_full);

  // Number the dispatches and the blocks that leave
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] expect_r;
  logic [SEQ_W-1:0] outstanding;
  logic leave;

  assign outstanding = seq_r - expect_r;
  assign leave = out_col_valid && i_col_ready && out_col_last;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      seq_r <= '0;
      expect_r <= '0;
    end else begin
      if (i_dispatch) seq_r <= seq_r + 1'b1;
      if (leave) expect_r <= expect_r + 1'b1;
    end
  end

  // Abstract cores: each offers the numbers it was given, oldest first, after a free delay
  logic [DEC_CORES-1:0][DEPTH-1:0][SEQ_W-1:0] given_r;
  logic [DEC_CORES-1:0][CNT_W-1:0] given_count_r;
  logic [DEC_CORES-1:0] in_block_r;
  logic [DEC_CORES-1:0] res_valid_r;
  logic [DEC_CORES-1:0] col_valid_r;
  logic [DEC_CORES-1:0] col_last_r;

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    logic give;
    logic res_take;
    logic col_take;
    logic done;
    logic [CNT_W-1:0] kept;

    assign give = i_dispatch && (i_dispatch_core == 1'(c));
    assign res_take = res_valid_r[c] && res_ready[c];
    assign col_take = col_valid_r[c] && col_ready[c];
    assign done = col_take && col_last_r[c];
    assign kept = given_count_r[c] - CNT_W'(done);

    always_ff @(posedge i_clk) begin
      if (clear) begin
        given_count_r[c] <= '0;
        in_block_r[c] <= 1'b0;
        res_valid_r[c] <= 1'b0;
        col_valid_r[c] <= 1'b0;
        col_last_r[c] <= 1'b0;
      end else begin
        for (int k = 0; k < DEPTH; k++) begin
          if (done) given_r[c][k] <= (k < DEPTH - 1) ? given_r[c][k+1] : '0;
          if (give && kept == CNT_W'(k)) given_r[c][k] <= seq_r;
        end
        given_count_r[c] <= kept + CNT_W'(give);
        if (res_take) begin
          res_valid_r[c] <= 1'b0;
          in_block_r[c] <= 1'b1;
        end
        if (col_take) col_valid_r[c] <= 1'b0;
        if (done) in_block_r[c] <= 1'b0;
        if (!res_valid_r[c] && !col_valid_r[c] && i_offer[c] && given_count_r[c] != '0) begin
          if (!in_block_r[c]) begin
            res_valid_r[c] <= 1'b1;
          end else begin
            col_valid_r[c] <= 1'b1;
            col_last_r[c] <= i_offer_last[c];
          end
        end
      end
    end

    // Present the number in the result tag and in every column
    always_comb begin
      res[c] = '0;
      res[c].ctx.tag = TAG_W'(given_r[c][0]);
    end
    assign res_valid[c] = res_valid_r[c];
    assign col_valid[c] = col_valid_r[c];
    assign col_data[c] = Z_MAX'(given_r[c][0]);
    assign col_index[c] = '0;
    assign col_last[c] = col_last_r[c];
  end

  // Order of the blocks leaving
  logic res_out;
  logic col_out;

  assign res_out = out_res_valid && i_res_ready;
  assign col_out = out_col_valid && i_col_ready;

  a_res_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !res_out || out_res.ctx.tag == TAG_W'(expect_r));
  a_col_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !col_out || out_col_data == Z_MAX'(expect_r));
  a_no_phantom :
  assert property (@(posedge i_clk) !armed_r || clear || !leave || outstanding != '0);
  a_core0_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !(g_core[0].res_take || g_core[0].col_take)
    || given_r[0][0] == expect_r);
  a_core1_in_order :
  assert property (@(posedge i_clk) !armed_r || clear || !(g_core[1].res_take || g_core[1].col_take)
    || given_r[1][0] == expect_r);
  a_res_one_taker :
  assert property (@(posedge i_clk) !armed_r || clear
    || (res_out == (g_core[0].res_take || g_core[1].res_take) && !(g_core[0].res_take && g_core[1].res_take)));
  a_col_one_taker :
  assert property (@(posedge i_clk) !armed_r || clear
    || (col_out == (g_core[0].col_take || g_core[1].col_take) && !(g_core[0].col_take && g_core[1].col_take)));
  a_full_exact :
  assert property (@(posedge i_clk) !armed_r || order_full == (outstanding == SEQ_W'(DEPTH)));

  // The core holding the oldest block always gets the output side
  logic head_core;
  logic head_held;

  assign head_held = given_count_r[0] != '0 && given_r[0][0] == expect_r;
  assign head_core = !head_held;

  a_progress :
  assert property (@(posedge i_clk) !armed_r || outstanding == '0
    || (out_res_valid == res_valid_r[head_core] && out_col_valid == col_valid_r[head_core]
        && res_ready[head_core] == i_res_ready && col_ready[head_core] == i_col_ready));

  a_ready_head_only :
  assert property (@(posedge i_clk) !armed_r
    || (outstanding == '0 ? (res_ready == '0 && col_ready == '0)
        : (!res_ready[!head_core] && !col_ready[!head_core])));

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
      queue_valid[k] = u_dut.g_order.valid_r[k];
      queue_core[k] = u_dut.g_order.core_r[k];
      slot_ok[k] = 1'b1;
      if (queue_valid[k]) begin
        slot_ok[k] = rank_count[queue_core[k]] < given_count_r[queue_core[k]]
                  && given_r[queue_core[k]][rank_count[queue_core[k]]] == expect_r + SEQ_W'(k);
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
  a_core0_offer :
  assert property (@(posedge i_clk) !armed_r
    || (!(res_valid_r[0] && col_valid_r[0]) && (!res_valid_r[0] || !in_block_r[0])
        && (!col_valid_r[0] || in_block_r[0]) && (!in_block_r[0] || given_count_r[0] != '0)
        && (!res_valid_r[0] || given_count_r[0] != '0)));
  a_core1_offer :
  assert property (@(posedge i_clk) !armed_r
    || (!(res_valid_r[1] && col_valid_r[1]) && (!res_valid_r[1] || !in_block_r[1])
        && (!col_valid_r[1] || in_block_r[1]) && (!in_block_r[1] || given_count_r[1] != '0)
        && (!res_valid_r[1] || given_count_r[1] != '0)));
  a_in_block_head :
  assert property (@(posedge i_clk) !armed_r
    || ((!in_block_r[0] || (queue_valid[0] && queue_core[0] == 1'b0))
        && (!in_block_r[1] || (queue_valid[0] && queue_core[0] == 1'b1))));

  // A later block offered while the queue is full and an older one has not left
  c_overtake :
  cover property (@(posedge i_clk) armed_r && !clear && order_full && res_valid_r[1]
    && given_r[1][0] != expect_r && in_block_r[0]);

endmodule
