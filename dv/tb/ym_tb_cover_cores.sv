// Decoder-core cover points

module ym_tb_cover_cores
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter int unsigned DEC_CORES = 2
) (
  input logic i_clk,
  input logic i_rst_n
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SIDES = DEC_CORES + 1;

  // Event codes
  localparam int CE_DECODED = 0;
  localparam int CE_OUT_OF_ORDER = 1;
  localparam int CE_EARLY_START = 2;
  localparam int CE_OUTPUT_HELD = 3;

  localparam int DE_ORDER_FULL = 0;
  localparam int DE_SIDES_BUSY = 1;
  localparam int DE_CORES_DECODING = 2;
  localparam int DE_OUTPUTS_HELD = 3;
  localparam int DE_SRST_KERNEL_HELD = 4;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  // Covergroups
  covergroup cg_cores with function sample(int core, int event_code);
    option.per_instance = 1;
    cp_core: coverpoint core {
      bins core_0 = {0};
      bins core_1 = {1};
    }
    cp_event: coverpoint event_code {
      bins decoded = {CE_DECODED};
      bins out_of_order = {CE_OUT_OF_ORDER};
      bins early_start = {CE_EARLY_START};
      bins output_held = {CE_OUTPUT_HELD};
    }
    core_by_event: cross cp_core, cp_event;
  endgroup

  covergroup cg_dispatch with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins order_full = {DE_ORDER_FULL};
      bins all_sides_busy = {DE_SIDES_BUSY};
      bins cores_decoding = {DE_CORES_DECODING};
      bins outputs_held = {DE_OUTPUTS_HELD};
      bins srst_kernel_only_held = {DE_SRST_KERNEL_HELD};
    }
  endgroup
  // verilog_format: on

  cg_cores cores = new();
  cg_dispatch dispatch = new();

  // Ports of the cores, the output unit and the side states of the channel buffer. The probes
  // sit in a loop over the built cores, so a one-core build never names a second one.
  logic [DEC_CORES-1:0] blk_take;
  logic [DEC_CORES-1:0] blk_side;
  logic [1:0] side_complete[DEC_CORES];
  logic [DEC_CORES-1:0] res_valid;
  logic [DEC_CORES-1:0] res_ready;
  logic [DEC_CORES-1:0] last_col_take;
  logic [DEC_CORES-1:0] busy;
  logic [DEC_CORES-1:0] kernel_read;
  logic [DEC_CORES-1:0] kernel_read_side;
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_probe
    assign blk_take[c] = ym_tb.u_dut.g_core[c].u_dec.i_dec_blk_valid &&
        ym_tb.u_dut.g_core[c].u_dec.o_dec_blk_ready;
    assign blk_side[c] = ym_tb.u_dut.g_core[c].u_dec.i_dec_blk.side;
    assign side_complete[c] = ym_tb.u_dut.g_core[c].u_dec.i_side_complete;
    assign res_valid[c] = ym_tb.u_dut.g_core[c].u_dec.o_dec_res_valid;
    assign res_ready[c] = ym_tb.u_dut.g_core[c].u_dec.i_dec_res_ready;
    assign last_col_take[c] = ym_tb.u_dut.g_core[c].u_dec.o_dec_col_valid &&
        ym_tb.u_dut.g_core[c].u_dec.i_dec_col_ready && ym_tb.u_dut.g_core[c].u_dec.o_dec_col_last;
    assign busy[c] = ym_tb.u_dut.g_core[c].u_dec.o_busy;
    assign kernel_read[c] = ym_tb.u_dut.g_core[c].u_dec.o_ch_rd0_en;
    assign kernel_read_side[c] = ym_tb.u_dut.g_core[c].u_dec.o_ch_rd0_side;
  end

  // Match side states by name, because Verilator stops with an internal error on a
  // hierarchical reference to an enumeration constant of the one-core channel buffer.
  logic [SIDES-1:0] side_busy;
  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign side_busy[s] = ym_tb.u_dut.u_chbuf.side_state_r[s].name() != "SIDE_FREE";
  end

  wire srst_clear = ym_tb.u_dut.g_core[0].u_dec.i_srst_clear;
  wire order_full = ym_tb.u_dut.u_out.o_order_full;
  wire srst_requested = ym_tb.srst_watch;

  // Blocks in dispatch order, from the hand-off to a core until its last column leaves
  int unsigned order_core[$];
  bit order_done[$];
  bit result_seen[DEC_CORES];
  logic [DEC_CORES-1:0] last_slot;
  bit srst_clear_q;
  bit srst_requested_q;

  // Read by the testbench, which can hold a soft reset back until this holds
  bit kernel_only_held;

  function automatic void clear_order();
    order_core.delete();
    order_done.delete();
    for (int c = 0; c < DEC_CORES; c++) begin
      result_seen[c] = 0;
    end
  endfunction


  // Mark the oldest open block of a core done; a result older than one of another core's
  // unfinished blocks ends out of order
  function automatic void note_result(int c);
    bit older_open;
    older_open = 0;
    foreach (order_core[i]) begin
      if (order_core[i] != c) begin
        if (!order_done[i]) older_open = 1;
        continue;
      end
      if (order_done[i]) continue;
      order_done[i] = 1;
      cores.sample(c, CE_DECODED);
      if (older_open) cores.sample(c, CE_OUT_OF_ORDER);
      return;
    end
    note_error($sformatf("core %0d offers a result with no block dispatched to it", c));
  endfunction

  // The output unit must take blocks in dispatch order
  function automatic void note_last_column(int c);
    if (order_core.size() == 0 || order_core[0] != c) begin
      note_error($sformatf(
                 "last column taken from core %0d while the oldest block is on core %0d",
                 c,
                 order_core.size() == 0 ? -1 : int'(order_core[0])
                 ));
      return;
    end
    void'(order_core.pop_front());
    void'(order_done.pop_front());
  endfunction

  // Blocks of a core that are decoded and not yet taken by the output unit, or still open
  function automatic int unsigned blocks_of(int c, bit done);
    int unsigned count;
    count = 0;
    foreach (order_core[i]) if (order_core[i] == c && order_done[i] == done) count++;
    return count;
  endfunction

  // A core decodes a block whose side is still loading its extension columns
  function automatic bit kernel_only(int c);
    return blocks_of(c, 0) != 0 && !side_complete[c][last_slot[c]];
  endfunction

  // One core decodes a kernel-only side while another one's decoded block waits for the output unit
  function automatic bit kernel_only_beside_held();
    for (int c = 0; c < DEC_CORES; c++) begin
      for (int d = 0; d < DEC_CORES; d++) begin
        if (c != d && kernel_only(c) && blocks_of(d, 1) != 0) return 1;
      end
    end
    return 0;
  endfunction

  // Every core has a block whose result it has not offered yet
  function automatic bit cores_decoding();
    for (int c = 0; c < DEC_CORES; c++) if (blocks_of(c, 0) == 0) return 0;
    return 1;
  endfunction

  // Every core has a decoded block that the output unit has not taken
  function automatic bit outputs_held();
    for (int c = 0; c < DEC_CORES; c++) if (blocks_of(c, 1) == 0) return 0;
    return 1;
  endfunction

  // Report the cores when the soft reset is requested and when it clears them
  function automatic void report_soft_reset(string when);
    for (int c = 0; c < DEC_CORES; c++) begin
      $display(
          "[tb] soft reset %s core %0d: busy %0d, side complete %0d, %0d blocks decoding, %0d waiting for the output",
          when, c, busy[c], side_complete[c][last_slot[c]], blocks_of(c, 0), blocks_of(c, 1));
    end
    if (when == "requested at" && kernel_only_beside_held()) dispatch.sample(DE_SRST_KERNEL_HELD);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_order();
      kernel_only_held <= 1'b0;
      srst_clear_q <= 1'b0;
      srst_requested_q <= 1'b0;
    end else begin
      srst_clear_q <= srst_clear;
      kernel_only_held <= kernel_only_beside_held();
      srst_requested_q <= srst_requested;
      if (srst_requested && !srst_requested_q) report_soft_reset("requested at");
      if (srst_clear && !srst_clear_q) report_soft_reset("clears");
      if (srst_clear) clear_order();
      else begin

        // Track dispatch, results and the output, then sample the per-core events
        for (int c = 0; c < DEC_CORES; c++) begin
          if (blk_take[c]) begin
            order_core.push_back(c);
            order_done.push_back(0);
            last_slot[c] <= blk_side[c];
          end
          if (kernel_read[c] && !side_complete[c][kernel_read_side[c]]) cores.sample(c, CE_EARLY_START);
          if (res_valid[c] && !result_seen[c]) begin
            result_seen[c] = 1;
            note_result(c);
          end
          if (res_valid[c] && res_ready[c]) result_seen[c] = 0;
          if (blocks_of(c, 1) != 0 && order_core[0] != c) cores.sample(c, CE_OUTPUT_HELD);
          if (last_col_take[c]) note_last_column(c);
        end

        // Sample the shared events
        if (order_full) dispatch.sample(DE_ORDER_FULL);
        if (&side_busy) dispatch.sample(DE_SIDES_BUSY);
        if (DEC_CORES > 1 && cores_decoding()) dispatch.sample(DE_CORES_DECODING);
        if (DEC_CORES > 1 && outputs_held()) dispatch.sample(DE_OUTPUTS_HELD);
      end
    end
  end

endmodule
