// Iteration-budget time base and reserve

module ym_budget
  import ym_pkg::*;
#(
  parameter int unsigned DEC_CORES = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // TIME register
  input  logic i_time_load,
  input  logic [TIME_W-1:0] i_time_value,
  output logic [TIME_W-1:0] o_time,

  // BUDGET_RESERVE register
  input  logic [RESV_UNIT_W-1:0] i_reserve_unit,

  // Block starts in the cores
  input  logic [DEC_CORES-1:0] i_start,
  input  logic [SLOT_IDX_W-1:0] i_start_slot [DEC_CORES],
  input  logic [BLK_AFTER_W-1:0] i_start_after [DEC_CORES],

  // Reserve of each core's current block
  input  logic [SLOT_IDX_W-1:0] i_core_slot [DEC_CORES],
  output logic [RESV_W-1:0] o_reserve [DEC_CORES]
);

  localparam int unsigned SHIFT = $clog2(DEC_CORES);
  localparam int unsigned SHARE_W = BLK_AFTER_W - SHIFT;
  localparam int unsigned PRODUCT_W = SHARE_W + RESV_UNIT_W;
  localparam logic [BLK_AFTER_W:0] ROUND_UP = (BLK_AFTER_W + 1)'(DEC_CORES - 1);

  // Check the build
  if (DEC_CORES != 1 && DEC_CORES != 2) begin : g_cores_check
    $error("ym_budget: DEC_CORES must be 1 or 2");
  end

  logic [TIME_W-1:0] time_r;
  logic [BLK_AFTER_W-1:0] count_r [BUDGET_SLOTS];
  logic [BLK_AFTER_W-1:0] count_nxt [BUDGET_SLOTS];
  logic [BUDGET_SLOTS-1:0] count_hit;
  logic [BLK_AFTER_W:0] rounded [DEC_CORES];
  logic [SHARE_W-1:0] share_r [DEC_CORES];
  logic [RESV_UNIT_W-1:0] unit_r;
  logic [PRODUCT_W-1:0] product [DEC_CORES];
  logic [RESV_W-1:0] reserve_r [DEC_CORES];

  // Count cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else if (i_time_load) begin
      time_r <= i_time_value;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign o_time = time_r;

  // Pick the new count of each slot, the smaller one when both cores start a block of it
  always_comb begin
    for (int s = 0; s < BUDGET_SLOTS; s++) begin
      count_hit[s] = 1'b0;
      count_nxt[s] = count_r[s];
      for (int c = 0; c < DEC_CORES; c++) begin
        if (i_start[c] && i_start_slot[c] == SLOT_IDX_W'(s)) begin
          if (!count_hit[s] || i_start_after[c] < count_nxt[s]) begin
            count_nxt[s] = i_start_after[c];
          end
          count_hit[s] = 1'b1;
        end
      end
    end
  end

  // Store the waiting counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      for (int s = 0; s < BUDGET_SLOTS; s++) count_r[s] <= '0;
    end else begin
      for (int s = 0; s < BUDGET_SLOTS; s++) begin
        if (count_hit[s]) count_r[s] <= count_nxt[s];
      end
    end
  end

  // Add DEC_CORES - 1 to the count of each core's slot
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      rounded[c] = {1'b0, count_r[i_core_slot[c]]} + ROUND_UP;
    end
  end

  // Register the share and the unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < DEC_CORES; c++) share_r[c] <= '0;
      unit_r <= '0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) share_r[c] <= SHARE_W'(rounded[c] >> SHIFT);
      unit_r <= i_reserve_unit;
    end
  end

  // Multiply the share by the unit
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) product[c] = share_r[c] * unit_r;
  end

  // Register the reserve
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < DEC_CORES; c++) reserve_r[c] <= '0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) reserve_r[c] <= RESV_W'(product[c]);
    end
  end

  assign o_reserve = reserve_r;

`ifndef SYNTHESIS
  localparam int unsigned RESERVE_AGE = 2;

  logic [BLK_AFTER_W-1:0] waiting_ref [DEC_CORES];
  logic [63:0] quotient_ref [DEC_CORES];
  logic [63:0] product_ref [DEC_CORES];
  logic [RESV_W-1:0] reserve_ref [DEC_CORES];
  logic [RESV_W-1:0] reserve_ref_r [RESERVE_AGE][DEC_CORES];
  logic [RESERVE_AGE-1:0] run_history_r;
  logic [TIME_W-1:0] time_prev_r;
  logic [TIME_W-1:0] time_value_prev_r;
  logic time_load_prev_r;
  logic [BLK_AFTER_W-1:0] count_prev_r [BUDGET_SLOTS];
  logic [BUDGET_SLOTS-1:0] count_keep_r;
  logic clear_prev_r;

  // Reserve from the present counts, in another form than the datapath's
  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      waiting_ref[c] = count_r[i_core_slot[c]];
      quotient_ref[c] = 64'(waiting_ref[c]) >> SHIFT;
      if ((waiting_ref[c] & BLK_AFTER_W'(DEC_CORES - 1)) != '0) quotient_ref[c]++;
      product_ref[c] = quotient_ref[c] * 64'(i_reserve_unit);
      reserve_ref[c] = (product_ref[c] >> RESV_W) != '0 ? '1 : RESV_W'(product_ref[c]);
    end
  end

  // Keep the previous cycles for the checks
  // Explicit registers stand in for $past and $stable, which one simulator evaluates wrongly
  // on elements of unpacked arrays inside generate loops.
  always_ff @(posedge i_clk) begin
    run_history_r <= {run_history_r[RESERVE_AGE-2:0], i_rst_n};
    reserve_ref_r[0] <= reserve_ref;
    for (int k = 1; k < RESERVE_AGE; k++) reserve_ref_r[k] <= reserve_ref_r[k-1];
    time_prev_r <= o_time;
    time_value_prev_r <= i_time_value;
    time_load_prev_r <= i_time_load;
    count_prev_r <= count_r;
    count_keep_r <= i_srst_clear ? '0 : ~count_hit;
    clear_prev_r <= i_srst_clear;
  end

  a_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_history_r[0] && !time_load_prev_r |-> o_time == time_prev_r + 1'b1);
  a_time_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_history_r[0] && time_load_prev_r |-> o_time == time_value_prev_r);

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_assert
    a_round_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !rounded[c][BLK_AFTER_W]);
    a_reserve_age :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &run_history_r |-> o_reserve[c] == reserve_ref_r[RESERVE_AGE-1][c]);
  end

  for (genvar s = 0; s < BUDGET_SLOTS; s++) begin : g_slot_assert
    a_count_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_history_r[0] && count_keep_r[s] |-> count_r[s] == count_prev_r[s]);
    a_count_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_history_r[0] && clear_prev_r |-> count_r[s] == '0);
  end
`endif

endmodule
