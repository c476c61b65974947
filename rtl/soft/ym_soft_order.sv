// Soft-order queue and drain selection

module ym_soft_order
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned DEC_CORES = 2,
  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Dispatch order from the channel buffer
  input  logic i_order_push,
  input  logic [CORE_W-1:0] i_order_core,
  input  logic i_order_soft,
  output logic o_soft_full,

  // Export buffer free and the block's transport-block record present
  input  logic i_accept,

  // Drains, one set per core
  input  logic [DEC_CORES-1:0] i_soft_req,
  input  ym_cb_ctx_t i_soft_ctx [DEC_CORES],
  output logic [DEC_CORES-1:0] o_soft_grant,
  input  logic [DEC_CORES-1:0] i_soft_col_valid,
  input  logic [Z_MAX*LLR_W-1:0] i_soft_col_data [DEC_CORES],
  input  logic [COL_W-1:0] i_soft_col_index [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_soft_col_last,

  // Granted drain
  output logic o_start,
  output ym_cb_ctx_t o_start_ctx,
  output logic o_col_valid,
  output logic [Z_MAX*LLR_W-1:0] o_col_data,
  output logic [COL_W-1:0] o_col_index,
  output logic o_col_last,
  output logic o_draining
);

  localparam int unsigned DEPTH = 2 * DEC_CORES;
  localparam int unsigned CORE_CODES = 1 << CORE_W;

  logic [CORE_W-1:0] core_r [DEPTH];
  logic [DEPTH-1:0] valid_r;
  logic [CORE_W-1:0] core_nxt [DEPTH];
  logic [DEPTH-1:0] valid_nxt;
  logic [CORE_W-1:0] head_core;
  logic head_valid;
  logic push;
  logic pop;
  logic grant;
  logic draining_r;
  logic col_take;

  // Drain inputs padded to every code of the core index, so that no read passes the array end
  logic [CORE_CODES-1:0] req;
  ym_cb_ctx_t ctx [CORE_CODES];
  logic [CORE_CODES-1:0] col_valid;
  logic [Z_MAX*LLR_W-1:0] col_data [CORE_CODES];
  logic [COL_W-1:0] col_index [CORE_CODES];
  logic [CORE_CODES-1:0] col_last;

  for (genvar c = 0; c < int'(CORE_CODES); c++) begin : g_pad
    if (c < int'(DEC_CORES)) begin : g_core
      assign req[c] = i_soft_req[c];
      assign ctx[c] = i_soft_ctx[c];
      assign col_valid[c] = i_soft_col_valid[c];
      assign col_data[c] = i_soft_col_data[c];
      assign col_index[c] = i_soft_col_index[c];
      assign col_last[c] = i_soft_col_last[c];
    end else begin : g_none
      assign req[c] = 1'b0;
      assign ctx[c] = '0;
      assign col_valid[c] = 1'b0;
      assign col_data[c] = '0;
      assign col_index[c] = '0;
      assign col_last[c] = 1'b0;
    end
  end

  // Queue of core indices, head in entry 0
  assign push = i_order_push && i_order_soft && !valid_r[DEPTH-1] && !i_clr;

  always_comb begin
    logic placed;
    for (int k = 0; k < DEPTH; k++) begin
      if (!pop) begin
        core_nxt[k] = core_r[k];
        valid_nxt[k] = valid_r[k];
      end else if (k < DEPTH - 1) begin
        core_nxt[k] = core_r[k+1];
        valid_nxt[k] = valid_r[k+1];
      end else begin
        core_nxt[k] = core_r[k];
        valid_nxt[k] = 1'b0;
      end
    end
    placed = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (push && !placed && !valid_nxt[k]) begin
        core_nxt[k] = i_order_core;
        valid_nxt[k] = 1'b1;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      valid_r <= '0;
      for (int k = 0; k < DEPTH; k++) core_r[k] <= '0;
    end else begin
      valid_r <= valid_nxt;
      for (int k = 0; k < DEPTH; k++) core_r[k] <= core_nxt[k];
    end
  end

  assign head_core = core_r[0];
  assign head_valid = valid_r[0];
  assign o_soft_full = valid_r[DEPTH-1];

  // Grant the head core once its block has ended and the buffer is free
  assign grant = head_valid && req[head_core] && i_accept && !draining_r && !i_clr;

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      o_soft_grant[c] = grant && (head_core == CORE_W'(c));
    end
  end

  assign o_start = grant;
  assign o_start_ctx = ctx[head_core];

  // Take the columns of the granted core and pop the queue at the last one
  assign col_take = draining_r && col_valid[head_core];
  assign pop = col_take && col_last[head_core];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      draining_r <= 1'b0;
    end else if (grant) begin
      draining_r <= 1'b1;
    end else if (pop) begin
      draining_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      o_col_valid <= 1'b0;
      o_col_last <= 1'b0;
    end else begin
      o_col_valid <= col_take;
      o_col_last <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_take) begin
      o_col_data <= col_data[head_core];
      o_col_index <= col_index[head_core];
    end
  end

  assign o_draining = draining_r;

`ifndef SYNTHESIS
  logic [DEC_CORES-1:0] col_seen;
  logic [COL_W-1:0] last_index_r;
  logic first_col_r;

  assign col_seen = i_soft_col_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr || grant) begin
      first_col_r <= 1'b1;
      last_index_r <= '0;
    end else if (col_take) begin
      first_col_r <= 1'b0;
      last_index_r <= col_index[head_core];
    end
  end

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_order_push && i_order_soft && !i_clr |-> !o_soft_full);
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid);
  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & (valid_r + 1'b1)) == '0);
  a_grant_with_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_soft_grant != '0 |-> (o_soft_grant & i_soft_req) == o_soft_grant && $onehot(
      o_soft_grant
  ));
  a_grant_head_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_soft_grant != '0 |-> head_valid && o_soft_grant == DEC_CORES'(1) << head_core);
  a_cols_only_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    col_seen != '0 |-> draining_r && col_seen == DEC_CORES'(1) << head_core);
  a_cols_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    col_take |-> col_index[head_core] >= COL_W'(2)
                 && (first_col_r || col_index[head_core] > last_index_r));
  a_no_grant_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> !draining_r);

  if (DEC_CORES > 1) begin : g_order_check
    // Soft blocks dispatched and not yet drained, oldest first
    logic [CORE_W-1:0] order_model[$];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clr) begin
        order_model.delete();
      end else begin
        if (pop && order_model.size() != 0) void'(order_model.pop_front());
        if (push) order_model.push_back(i_order_core);
      end
    end

    a_grant_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
      grant |-> order_model.size() != 0 && order_model[0] == head_core);
    a_order_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) order_model.size() <= DEPTH);
  end
`endif

endmodule
