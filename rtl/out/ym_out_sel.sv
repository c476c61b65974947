// Decoder core selection in dispatch order

module ym_out_sel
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
  output logic o_order_full,

  // Decoded blocks, one channel per core
  input  logic [DEC_CORES-1:0] i_dec_res_valid,
  output logic [DEC_CORES-1:0] o_dec_res_ready,
  input  ym_cb_result_t i_dec_res [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_dec_col_valid,
  output logic [DEC_CORES-1:0] o_dec_col_ready,
  input  logic [Z_MAX-1:0] i_dec_col_data [DEC_CORES],
  input  logic [4:0] i_dec_col_index [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_dec_col_last,

  // Selected channel
  output logic o_res_valid,
  input  logic i_res_ready,
  output ym_cb_result_t o_res,
  output logic o_col_valid,
  input  logic i_col_ready,
  output logic [Z_MAX-1:0] o_col_data,
  output logic [4:0] o_col_index,
  output logic o_col_last
);

  localparam int unsigned ORDER_DEPTH = 2 * DEC_CORES;

  logic [CORE_W-1:0] head_core;
  logic head_valid;
  logic pop;

  if (DEC_CORES > 1) begin : g_order
    // Dispatch-order queue, head in entry 0
    logic [CORE_W-1:0] core_r [ORDER_DEPTH];
    logic [ORDER_DEPTH-1:0] valid_r;
    logic [CORE_W-1:0] core_nxt [ORDER_DEPTH];
    logic [ORDER_DEPTH-1:0] valid_nxt;
    logic push;

    assign push = i_order_push && !valid_r[ORDER_DEPTH-1];

    // Shift on a pop, then append at the first free entry
    always_comb begin
      logic placed;
      for (int k = 0; k < ORDER_DEPTH; k++) begin
        if (!pop) begin
          core_nxt[k] = core_r[k];
          valid_nxt[k] = valid_r[k];
        end else if (k < ORDER_DEPTH - 1) begin
          core_nxt[k] = core_r[k+1];
          valid_nxt[k] = valid_r[k+1];
        end else begin
          core_nxt[k] = core_r[k];
          valid_nxt[k] = 1'b0;
        end
      end
      placed = 1'b0;
      for (int k = 0; k < ORDER_DEPTH; k++) begin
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
        for (int k = 0; k < ORDER_DEPTH; k++) core_r[k] <= '0;
      end else begin
        valid_r <= valid_nxt;
        for (int k = 0; k < ORDER_DEPTH; k++) core_r[k] <= core_nxt[k];
      end
    end

    assign head_core = core_r[0];
    assign head_valid = valid_r[0];
    assign o_order_full = valid_r[ORDER_DEPTH-1];

    // Channel of the head core
    assign o_res_valid = head_valid && i_dec_res_valid[head_core];
    assign o_res = i_dec_res[head_core];
    assign o_col_valid = head_valid && i_dec_col_valid[head_core];
    assign o_col_data = i_dec_col_data[head_core];
    assign o_col_index = i_dec_col_index[head_core];
    assign o_col_last = i_dec_col_last[head_core];
  end else begin : g_single
    // One core: every block comes from core 0 in dispatch order
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_order;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_order = i_order_push ^ i_order_core[0];
    assign head_core = '0;
    assign head_valid = 1'b1;
    assign o_order_full = 1'b0;
    assign o_res_valid = i_dec_res_valid[0];
    assign o_res = i_dec_res[0];
    assign o_col_valid = i_dec_col_valid[0];
    assign o_col_data = i_dec_col_data[0];
    assign o_col_index = i_dec_col_index[0];
    assign o_col_last = i_dec_col_last[0];
  end

  // Ready to the head core only
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      o_dec_res_ready[c] = i_res_ready && head_valid && (head_core == CORE_W'(c));
      o_dec_col_ready[c] = i_col_ready && head_valid && (head_core == CORE_W'(c));
    end
  end

  assign pop = o_col_valid && i_col_ready && o_col_last;

`ifndef SYNTHESIS
  logic [DEC_CORES-1:0] leave;
  logic [DEC_CORES-1:0] granted;

  assign leave = i_dec_col_valid & o_dec_col_ready & i_dec_col_last;
  assign granted = o_dec_res_ready | o_dec_col_ready;

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_order_push && !i_clr |-> !o_order_full);
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && !i_clr |-> head_valid);
  a_ready_head_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    granted != '0 |-> head_valid && granted == DEC_CORES'(1) << head_core);
  a_leave_head_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    leave != '0 |-> head_valid && leave == DEC_CORES'(1) << head_core);

  if (DEC_CORES > 1) begin : g_order_check
    // Dispatches not yet left, oldest first
    logic [CORE_W-1:0] order_model[$];
    logic leave_in_order;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clr) begin
        order_model.delete();
      end else begin
        if (leave != '0 && order_model.size() != 0) void'(order_model.pop_front());
        if (i_order_push) order_model.push_back(i_order_core);
      end
    end

    always_comb begin
      leave_in_order = 1'b1;
      for (int c = 0; c < DEC_CORES; c++) begin
        if (leave[c]) leave_in_order = order_model.size() != 0 && order_model[0] == CORE_W'(c);
      end
    end

    a_order_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_order.valid_r & (g_order.valid_r + 1'b1)) == '0);
    a_leave_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) leave != '0 |-> leave_in_order);
    a_order_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) order_model.size() <= ORDER_DEPTH);
  end
`endif

endmodule
