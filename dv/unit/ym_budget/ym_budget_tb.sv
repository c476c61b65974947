// Iteration-budget unit testbench

module ym_budget_tb #(
  parameter int unsigned DEC_CORES = 2,
  parameter string NAME = "ym_budget"
);
  import ym_pkg::*;

  // Cycles from the count in effect and the inputs of one cycle to the reserve
  // that shows them. The unit may take at most 4.
  localparam int unsigned LATENCY = 2;
  localparam int unsigned LATENCY_MAX = 4;
  localparam longint TIME_MOD = 64'd1 << TIME_W;
  localparam longint RESV_MAX = (64'd1 << RESV_W) - 1;
  // The largest blocks_after of a legal context, (255 - 1) + (2^12 - 1)
  localparam int unsigned AFTER_LEGAL = 254 + 4095;
  // The rounding add must not carry out of BLK_AFTER_W bits
  localparam int unsigned AFTER_MAX = (1 << BLK_AFTER_W) - DEC_CORES;

  logic clk = 1'b0;
  logic rst_n;
  logic srst_clear;
  logic time_load;
  logic [TIME_W-1:0] time_value;
  logic [TIME_W-1:0] time_out;
  logic [RESV_UNIT_W-1:0] reserve_unit;
  logic [DEC_CORES-1:0] dispatch;
  logic [SLOT_IDX_W-1:0] dispatch_slot[DEC_CORES];
  logic [BLK_AFTER_W-1:0] dispatch_after[DEC_CORES];
  logic [SLOT_IDX_W-1:0] core_slot[DEC_CORES];
  logic [RESV_W-1:0] reserve[DEC_CORES];

  always #1.5 clk = ~clk;

  ym_budget #(
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(srst_clear),
    .i_time_load(time_load),
    .i_time_value(time_value),
    .o_time(time_out),
    .i_reserve_unit(reserve_unit),
    .i_start(dispatch),
    .i_start_slot(dispatch_slot),
    .i_start_after(dispatch_after),
    .i_core_slot(core_slot),
    .o_reserve(reserve)
  );

  // Reference state: TIME, the waiting counts and the reserve of each past cycle
  longint time_model;
  int unsigned count_model[BUDGET_SLOTS];
  longint ideal_history[DEC_CORES][LATENCY];
  bit checking;
  bit hold_reset;

  // Stimulus settings of the running phase, in percent
  int dispatch_pct;
  int same_slot_pct;
  int slot_range;
  int after_mode;
  int unit_change_pct;
  int core_slot_change_pct;
  int clear_pct;
  int load_pct;
  int near_wrap_pct;

  // Checks and events seen
  longint cycle;
  int errors;
  longint time_checks;
  longint reserve_checks;
  int dispatches;
  int same_cycle_same_slot;
  int same_cycle_other_slot;
  int adjacent_same_slot;
  int clears;
  int clears_with_dispatch;
  int loads;
  int wraps;
  int saturations;
  int nonzero_reserves;
  int hard_resets;
  logic [DEC_CORES-1:0] prev_dispatch;
  logic [SLOT_IDX_W-1:0] prev_slot[DEC_CORES];
  logic [SLOT_IDX_W-1:0] last_slot[DEC_CORES];

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "FAIL %s: too many errors", NAME);
  endtask

  // Reserve by the rule: the rounded-up share of the waiting blocks times the unit
  function automatic longint reserve_rule(int unsigned waiting, int unsigned unit);
    longint share;
    longint value;
    share = (longint'(waiting) + DEC_CORES - 1) / DEC_CORES;
    value = share * longint'(unit);
    return (value > RESV_MAX) ? RESV_MAX : value;
  endfunction

  function automatic logic [BLK_AFTER_W-1:0] random_after();
    case (after_mode)
      0: return BLK_AFTER_W'($urandom_range(40));
      1: return BLK_AFTER_W'($urandom_range(AFTER_LEGAL));
      default: begin
        if (chance(30)) return BLK_AFTER_W'(AFTER_MAX);
        if (chance(30)) return BLK_AFTER_W'($urandom_range(AFTER_MAX, AFTER_MAX - 8));
        return BLK_AFTER_W'($urandom_range(AFTER_MAX));
      end
    endcase
  endfunction

  function automatic logic [RESV_UNIT_W-1:0] random_unit();
    case ($urandom_range(
        4
    ))
      0: return '0;
      1: return '1;
      2: return RESV_UNIT_W'($urandom_range(1, 400));
      default: return RESV_UNIT_W'($urandom());
    endcase
  endfunction

  // Check the outputs of the present cycle against the reference
  task automatic check_outputs();
    if (time_out !== TIME_W'(time_model)) begin
      fail($sformatf("TIME %h, expected %h", time_out, TIME_W'(time_model)));
    end
    time_checks++;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (reserve[c] !== RESV_W'(ideal_history[c][LATENCY-1])) begin
        fail($sformatf("core %0d reserve %0d, expected %0d", c, reserve[c], ideal_history[c][LATENCY-1]));
      end
      if (reserve[c] != '0) nonzero_reserves++;
      reserve_checks++;
    end
  endtask

  // Draw the inputs of the present cycle
  task automatic drive_inputs();
    logic [SLOT_IDX_W-1:0] first_slot;

    rst_n <= !hold_reset;
    srst_clear <= chance(clear_pct);
    time_load <= chance(load_pct);
    time_value <= chance(near_wrap_pct) ? TIME_W'(TIME_MOD - 1 - $urandom_range(6)) : TIME_W'($urandom());
    if (chance(unit_change_pct)) reserve_unit <= random_unit();
    first_slot = SLOT_IDX_W'($urandom_range(slot_range - 1));
    for (int c = 0; c < DEC_CORES; c++) begin
      dispatch[c] <= chance(dispatch_pct);
      dispatch_slot[c] <= (c == 0 || chance(same_slot_pct)) ? first_slot : SLOT_IDX_W'($urandom_range(slot_range - 1));
      dispatch_after[c] <= random_after();
      if (chance(core_slot_change_pct)) begin
        core_slot[c] <= chance(50) ? last_slot[c] : SLOT_IDX_W'($urandom_range(slot_range - 1));
      end
    end
  endtask

  // Record the reserve of this cycle and step the reference over the coming edge
  task automatic step_model();
    int unsigned next_count[BUDGET_SLOTS];
    bit hit[BUDGET_SLOTS];

    for (int c = 0; c < DEC_CORES; c++) begin
      for (int k = LATENCY - 1; k > 0; k--) ideal_history[c][k] = ideal_history[c][k-1];
      ideal_history[c][0] = reserve_rule(count_model[core_slot[c]], reserve_unit);
      if (rst_n && ideal_history[c][0] == RESV_MAX) saturations++;
      // Both pipeline registers of the unit take the reset
      if (!rst_n) for (int k = 0; k < LATENCY; k++) ideal_history[c][k] = 0;
    end

    // Waiting counts, the smaller value kept on a same-slot collision and a clear winning
    for (int s = 0; s < BUDGET_SLOTS; s++) begin
      next_count[s] = count_model[s];
      hit[s] = 1'b0;
    end
    for (int c = 0; c < DEC_CORES; c++) begin
      if (dispatch[c]) begin
        if (!hit[dispatch_slot[c]] || dispatch_after[c] < next_count[dispatch_slot[c]]) begin
          next_count[dispatch_slot[c]] = dispatch_after[c];
        end
        hit[dispatch_slot[c]] = 1'b1;
      end
    end
    for (int s = 0; s < BUDGET_SLOTS; s++) begin
      count_model[s] = (!rst_n || srst_clear) ? 0 : next_count[s];
    end

    // TIME, reset by the hard reset only
    if (!rst_n) time_model = 0;
    else if (time_load) time_model = time_value;
    else time_model = (time_model + 1) % TIME_MOD;

    // Events seen
    if (rst_n) begin
      if (time_load) loads++;
      if (!time_load && time_out == '1) wraps++;
      if (srst_clear) begin
        clears++;
        if (dispatch != '0) clears_with_dispatch++;
      end
      for (int c = 0; c < DEC_CORES; c++) begin
        if (dispatch[c]) begin
          dispatches++;
          for (int p = 0; p < DEC_CORES; p++) begin
            if (prev_dispatch[p] && prev_slot[p] == dispatch_slot[c]) begin
              adjacent_same_slot++;
              break;
            end
          end
        end
      end
      if (&dispatch && DEC_CORES > 1) begin
        if (dispatch_slot[0] == dispatch_slot[DEC_CORES-1]) same_cycle_same_slot++;
        else same_cycle_other_slot++;
      end
      for (int c = 0; c < DEC_CORES; c++) if (dispatch[c]) last_slot[c] = dispatch_slot[c];
    end
    prev_dispatch = rst_n ? dispatch : '0;
    prev_slot = dispatch_slot;
  endtask

  // Run a number of cycles of the present settings
  task automatic run(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      if (checking) check_outputs();
      drive_inputs();
      #0.1;
      step_model();
    end
  endtask

  task automatic settings(int dispatch_p, int same_p, int slots, int after_m, int unit_p, int core_p,
                          int clear_p, int load_p, int wrap_p);
    dispatch_pct = dispatch_p;
    same_slot_pct = same_p;
    slot_range = slots;
    after_mode = after_m;
    unit_change_pct = unit_p;
    core_slot_change_pct = core_p;
    clear_pct = clear_p;
    load_pct = load_p;
    near_wrap_pct = wrap_p;
  endtask

  task automatic report_phase(string name);
    $display("%s done at cycle %0d: %0d dispatches, %0d reserve checks, %0d errors", name, cycle, dispatches,
             reserve_checks, errors);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checking = 1'b0;
    hold_reset = 1'b0;
    time_model = 0;
    prev_dispatch = '0;
    hard_resets = 0;
    for (int s = 0; s < BUDGET_SLOTS; s++) count_model[s] = 0;
    for (int c = 0; c < DEC_CORES; c++) begin
      last_slot[c] = '0;
      prev_slot[c] = '0;
      for (int k = 0; k < LATENCY; k++) ideal_history[c][k] = 0;
    end
    if (LATENCY > LATENCY_MAX) $fatal(1, "FAIL %s: latency %0d above %0d", NAME, LATENCY, LATENCY_MAX);

    // Hold reset with idle inputs
    rst_n = 1'b0;
    srst_clear = 1'b0;
    time_load = 1'b0;
    time_value = '0;
    reserve_unit = '0;
    dispatch = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      dispatch_slot[c] = '0;
      dispatch_after[c] = '0;
      core_slot[c] = '0;
    end
    settings(0, 0, 1, 0, 0, 0, 0, 0, 0);
    $display("phase 1: reset and an idle count, %0d cores", DEC_CORES);
    hold_reset = 1'b1;
    run(4);
    checking = 1'b1;
    hold_reset = 1'b0;
    run(40);
    report_phase("phase 1");

    // Dispatches into few slots, many collisions
    $display("phase 2: dispatches into few slots, both cores in one cycle");
    settings(45, 60, 3, 0, 5, 20, 0, 0, 0);
    run(4000);
    report_phase("phase 2");

    // Every slot, legal counts, adjacent cycles
    $display("phase 3: every slot, legal counts, unit changes");
    settings(30, 25, BUDGET_SLOTS, 1, 10, 30, 0, 0, 0);
    run(6000);
    report_phase("phase 3");

    // Soft-reset clears in the middle
    $display("phase 4: soft-reset clears between and with dispatches");
    settings(50, 40, 4, 1, 5, 25, 4, 0, 0);
    run(6000);
    report_phase("phase 4");

    // TIME loads, near the wrap
    $display("phase 5: TIME loads and the wrap");
    settings(30, 30, 4, 0, 5, 20, 1, 6, 70);
    run(4000);
    report_phase("phase 5");

    // Largest counts and units
    $display("phase 6: largest counts and units");
    settings(40, 40, 4, 2, 30, 30, 1, 1, 20);
    run(6000);
    report_phase("phase 6");

    // Hard reset in mid-traffic, then traffic in the first cycle after it
    $display("phase 7: hard reset in mid-traffic");
    settings(60, 40, 4, 1, 10, 30, 2, 3, 30);
    for (int round = 0; round < 8; round++) begin
      run($urandom_range(20, 300));
      hold_reset = 1'b1;
      hard_resets++;
      run($urandom_range(1, 3));
      hold_reset = 1'b0;
    end
    run(500);
    report_phase("phase 7");

    // Everything at once
    $display("phase 8: all random");
    settings(50, 35, 6, 1, 8, 30, 2, 2, 25);
    for (int part = 0; part < 10; part++) begin
      after_mode = $urandom_range(2);
      run(2000);
    end
    report_phase("phase 8");

    $display("events: %0d dispatches, %0d same-slot and %0d other-slot pairs in one cycle,", dispatches,
             same_cycle_same_slot, same_cycle_other_slot);
    $display("        %0d same-slot dispatches in adjacent cycles, %0d clears (%0d with a dispatch),",
             adjacent_same_slot, clears, clears_with_dispatch);
    $display("        %0d TIME loads, %0d wraps, %0d saturated reserves, %0d hard resets", loads, wraps,
             saturations, hard_resets);
    $display("checks: %0d TIME, %0d reserve (%0d nonzero)", time_checks, reserve_checks, nonzero_reserves);

    // Require each event the phases aim at
    if (DEC_CORES > 1 && (same_cycle_same_slot < 50 || same_cycle_other_slot < 50)) begin
      fail("too few dispatch pairs in one cycle");
    end
    if (adjacent_same_slot < 50) fail("too few same-slot dispatches in adjacent cycles");
    if (clears < 50 || clears_with_dispatch < 10) fail("too few soft-reset clears");
    if (loads < 50 || wraps < 20) fail("too few TIME loads or wraps");
    if (saturations != 0) fail("a reserve reached the saturation value");
    if (nonzero_reserves < 10000) fail("too few nonzero reserves");

    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", NAME, errors);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
