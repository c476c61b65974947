// Layer scheduler unit testbench

module ym_sched_tb;
  import ym_pkg::*;
  import ym_bg_pkg::*;

  localparam int unsigned SIGN_DEPTH = 274;
  localparam int unsigned SIGN_AW = $clog2(SIGN_DEPTH);
  localparam int unsigned WATCHDOG = 200000;
  // Cycles from the generator to the issue register
  localparam int unsigned ISSUE_LATENCY = 5;
  // Largest age of the TIME value behind a budget decision, from the specification
  localparam int unsigned BUDGET_AGE = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.5 clk = !clk;

  // Scheduler ports
  logic dec_blk_valid;
  logic dec_blk_ready;
  ym_dec_blk_t dec_blk;
  ym_cb_ctx_t blk_ctx [2];
  logic blk_side [2];
  logic blk_start;
  logic blk_start_tag;
  logic iss_valid;
  logic iss_stall;
  logic iss_fire;
  logic [COL_W-1:0] iss_col;
  logic iss_ext;
  logic [ZC_W-1:0] iss_shift;
  logic [SLOT_W-1:0] iss_slot;
  logic [ROW_W-1:0] iss_row;
  logic [DEG_W-1:0] iss_kdeg;
  logic [SIGN_AW-1:0] iss_sign_addr;
  logic iss_first;
  logic iss_last;
  logic iss_tag;
  logic iss_blk_first;
  logic iss_iter_first;
  logic iss_iter_last;
  logic [ITER_CNT_W-1:0] iss_iter;
  logic iss_iter_max;
  logic iss_early_term;
  logic [1:0] iss_act;
  logic flush_valid;
  logic flush_tag;
  logic [1:0] side_complete;
  logic dec_release;
  logic dec_release_side;
  logic busy;
  logic [TIME_W-1:0] time_now;
  logic [RESV_W-1:0] reserve;
  logic [SLOT_IDX_W-1:0] budget_slot;
  logic [1:0] stop;
  logic [ITER_CNT_W-1:0] stop_iter [2];
  logic [15:0] iter_cycles;

  /* verilator lint_off PINCONNECTEMPTY */  // The second issue slot is unused in this build
  ym_sched #(
    .SIGN_DEPTH(SIGN_DEPTH),
    .DUAL_ISSUE(1'b0)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(1'b0),
    .i_dec_blk_valid(dec_blk_valid),
    .o_dec_blk_ready(dec_blk_ready),
    .i_dec_blk(dec_blk),
    .o_blk_ctx(blk_ctx),
    .o_blk_side(blk_side),
    .o_blk_start(blk_start),
    .o_blk_start_tag(blk_start_tag),
    .o_iss_valid(iss_valid),
    .i_iss_stall(iss_stall),
    .o_iss_fire(iss_fire),
    .o_iss_col(iss_col),
    .o_iss_ext(iss_ext),
    .o_iss_shift(iss_shift),
    .o_iss_slot(iss_slot),
    .o_iss_row(iss_row),
    .o_iss_kdeg(iss_kdeg),
    .o_iss_sign_addr(iss_sign_addr),
    .o_iss_first(iss_first),
    .o_iss_last(iss_last),
    .o_iss_tag(iss_tag),
    .o_iss_blk_first(iss_blk_first),
    .o_iss_iter_first(iss_iter_first),
    .o_iss_iter_last(iss_iter_last),
    .o_iss_iter(iss_iter),
    .o_iss_iter_max(iss_iter_max),
    .o_iss_early_term(iss_early_term),
    .o_iss_act(iss_act),
    .o_iss2_col(),
    .o_iss2_ext(),
    .o_iss2_shift(),
    .o_iss2_slot(),
    .o_iss2_row(),
    .o_iss2_kdeg(),
    .o_iss2_sign_addr(),
    .o_iss2_first(),
    .o_iss2_last(),
    .o_iss2_iter_last(),
    .i_flush_valid(flush_valid),
    .i_flush_tag(flush_tag),
    .i_handed_off(2'b11),
    .i_verdict_valid(1'b0),
    .i_verdict_tag(1'b0),
    .o_soft_end(),
    .o_soft_end_tag(),
    .i_drain_done(1'b0),
    .i_side_complete(side_complete),
    .o_dec_release(dec_release),
    .o_dec_release_side(dec_release_side),
    .i_time(time_now),
    .i_reserve(reserve),
    .o_budget_slot(budget_slot),
    .o_stop(stop),
    .o_stop_iter(stop_iter),
    .o_iter_cycles(iter_cycles),
    .o_busy(busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // One issued circulant
  typedef struct {
    longint cycle;
    bit tag;
    int iter;
    int row;
    bit first;
    bit last;
    bit iter_last;
    bit complete;
    logic [TIME_W-1:0] time_at;
  } fire_t;

  // One layer of the expected order
  typedef struct {
    int iter;
    int row;
  } layer_t;

  longint cycle = 0;
  int errors = 0;
  fire_t fires [$];
  longint release_cycle [$];
  bit release_side [$];
  bit release_complete [$];
  bit stall_random = 1'b0;

  // Record every issued circulant and release
  always @(posedge clk) begin
    cycle++;
    if (rst_n && iss_fire) begin
      fire_t f;
      f.cycle = cycle;
      f.tag = iss_tag;
      f.iter = int'(iss_iter);
      f.row = int'(iss_row);
      f.first = iss_first;
      f.last = iss_last;
      f.iter_last = iss_iter_last;
      f.complete = side_complete[blk_side[iss_tag]];
      f.time_at = time_now;
      fires.push_back(f);
      if (iss_row >= ROW_W'(CORE_ROWS) && !side_complete[blk_side[iss_tag]]) begin
        $error("extension row %0d issued at cycle %0d while its side loads", iss_row, cycle);
        errors++;
      end
    end
    if (rst_n && dec_release) begin
      release_cycle.push_back(cycle);
      release_side.push_back(dec_release_side);
      release_complete.push_back(side_complete[dec_release_side]);
    end
    iss_stall <= stall_random && ($urandom_range(99) < 30);
    time_now <= time_now + 1'b1;
  end

  function automatic void check(input bit cond, input string msg);
    if (!cond) begin
      $error("%s", msg);
      errors++;
    end
  endfunction

  // Build a block for the decoder
  function automatic ym_dec_blk_t make_block(input bit bg2, input int zc, input int ils, input int max_iter,
                                             input int pre_iter, input bit early_term, input bit kernel_final,
                                             input bit side, input int ext_rows);
    ym_dec_blk_t b;
    b = '0;
    b.ctx.bg2 = bg2;
    b.ctx.zc = ZC_W'(zc);
    b.ctx.ils = ILS_W'(ils);
    b.ctx.max_iter = MAX_ITER_W'(max_iter);
    b.ctx.pre_iter = 2'(pre_iter);
    b.ctx.early_term = early_term;
    b.side = side;
    b.kernel_final = kernel_final;
    for (int r = 0; r < ext_rows; r++) b.active_ext[r] = 1'b1;
    return b;
  endfunction

  // Layer order of the specification: pre-iterations of the core rows, then full iterations
  function automatic void expected_layers(input ym_dec_blk_t b, ref layer_t order[$]);
    int pre;
    int nrows;
    nrows = int'(NUM_ROWS[b.ctx.bg2]);
    pre = (b.ctx.early_term && b.kernel_final) ? int'(b.ctx.pre_iter) : 0;
    order.delete();
    for (int it = 1; it <= pre + int'(b.ctx.max_iter); it++) begin
      for (int p = 0; p < nrows; p++) begin
        int row;
        row = int'(LAYER_ROW[b.ctx.bg2][p]);
        if (row < int'(CORE_ROWS) || (it > pre && b.active_ext[row-int'(CORE_ROWS)])) begin
          order.push_back('{iter: it, row: row});
        end
      end
    end
  endfunction

  // Circulants of the core rows of a graph
  function automatic int core_circulants(input bit bg2);
    int sum;
    sum = 0;
    for (int r = 0; r < int'(CORE_ROWS); r++) sum += int'(ROW_DEG[bg2][r]);
    return sum;
  endfunction

  // Iteration bound of a block from the package tables of single issue
  function automatic int t_iter(input ym_dec_blk_t b);
    int sum;
    int last;
    bit active [MAX_ROWS];
    sum = 0;
    last = 0;
    for (int p = 0; p < int'(NUM_ROWS[b.ctx.bg2]); p++) begin
      int row;
      row = int'(LAYER_ROW[b.ctx.bg2][p]);
      active[p] = (row < int'(CORE_ROWS)) || b.active_ext[row-int'(CORE_ROWS)];
      if (active[p]) last = p;
    end
    for (int p = 0; p < int'(NUM_ROWS[b.ctx.bg2]); p++) begin
      int row;
      row = int'(LAYER_ROW[b.ctx.bg2][p]);
      if (!active[p]) continue;
      sum += int'(ROW_DEG[b.ctx.bg2][row]);
      if (p == 0) sum += int'(ITER_STALL_WRAP[0][b.ctx.bg2][LAYER_ROW[b.ctx.bg2][last]]);
      else if (active[p-1]) sum += int'(ITER_STALL_NEAR[0][b.ctx.bg2][row]);
      else sum += int'(ITER_STALL_FAR[0][b.ctx.bg2][row]);
    end
    return sum;
  endfunction

  // Deadline slack of a decision taken with TIME t
  function automatic int slack(input ym_dec_blk_t b, input logic [TIME_W-1:0] t);
    logic [TIME_W-1:0] value;
    value = b.ctx.deadline - (t + TIME_W'(t_iter(b)) + TIME_W'(T_TAIL) + TIME_W'(reserve));
    return $signed(value);
  endfunction

  // Compare the issued layers of a block with the expected order. With a pass the block may
  // stop at any layer boundary, otherwise it must run to the end.
  task automatic check_layers(input string name, input ym_dec_blk_t b, input bit passed);
    layer_t order [$];
    int layer;
    int count;
    expected_layers(b, order);
    layer = -1;
    count = 0;
    foreach (fires[i]) begin
      fire_t f;
      f = fires[i];
      if (f.first) begin
        if (layer >= 0) begin
          check(count == int'(ROW_DEG[b.ctx.bg2][order[layer].row]), $sformatf(
                "%s: layer %0d issued %0d circulants", name, layer, count));
        end
        layer++;
        count = 0;
        if (layer >= order.size()) begin
          check(1'b0, $sformatf("%s: more layers than expected", name));
          return;
        end
        check(f.iter == order[layer].iter && f.row == order[layer].row, $sformatf(
              "%s: layer %0d is row %0d of iteration %0d, expected row %0d of %0d",
              name,
              layer,
              f.row,
              f.iter,
              order[layer].row,
              order[layer].iter
              ));
        check(f.iter_last == ((layer + 1 == order.size()) || (order[layer+1].iter != f.iter)), $sformatf(
              "%s: layer %0d has a wrong last-layer flag", name, layer));
      end
      count++;
      check(f.last == (count == int'(ROW_DEG[b.ctx.bg2][order[layer].row])), $sformatf(
            "%s: layer %0d has a wrong last-circulant flag", name, layer));
    end
    check(layer >= 0 && count == int'(ROW_DEG[b.ctx.bg2][order[layer].row]), $sformatf(
          "%s: the block stopped inside a layer", name));
    if (!passed) begin
      check(layer + 1 == order.size(), $sformatf("%s: %0d of %0d layers issued", name, layer + 1, order.size()
            ));
    end
    $display("%s: %0d layers and %0d circulants in the expected order", name, layer + 1, fires.size());
  endtask

  // Run one block. The side's load completes at complete_delay cycles after the block is
  // taken (0: complete from the start, negative: never). A pass is signalled flush_delay
  // cycles after the last circulant of iteration flush_iter (0: never).
  task automatic run_block(input string name, input ym_dec_blk_t b, input int complete_delay,
                           input int flush_iter, input int flush_delay);
    longint taken;
    longint start;
    longint end_cycle;
    bit end_tag;
    bit flushed;
    fires.delete();
    release_cycle.delete();
    release_side.delete();
    release_complete.delete();
    side_complete[b.side] <= (complete_delay == 0);
    dec_blk <= b;
    dec_blk_valid <= 1'b1;
    @(posedge clk);
    while (!dec_blk_ready) @(posedge clk);
    taken = cycle;
    dec_blk_valid <= 1'b0;
    start = cycle;
    flushed = 1'b0;
    end_cycle = -1;
    end_tag = 1'b0;
    while (release_cycle.size() == 0) begin
      @(posedge clk);
      if (complete_delay > 0 && cycle >= taken + longint'(complete_delay)) begin
        side_complete[b.side] <= 1'b1;
      end
      if (flush_iter > 0 && end_cycle < 0) begin
        foreach (fires[i]) begin
          if (fires[i].iter == flush_iter && fires[i].last && fires[i].iter_last) begin
            end_cycle = fires[i].cycle;
            end_tag = fires[i].tag;
          end
        end
      end
      if (!flushed && end_cycle >= 0 && cycle >= end_cycle + longint'(flush_delay)) begin
        flush_valid <= 1'b1;
        flush_tag <= end_tag;
        flushed = 1'b1;
      end else begin
        flush_valid <= 1'b0;
      end
      if (cycle - start > WATCHDOG) $fatal(1, "%s: watchdog, no release", name);
    end
    repeat (20) @(posedge clk);
    check(release_cycle.size() == 1, $sformatf("%s: %0d releases", name, release_cycle.size()));
    check(release_side[0] == b.side, $sformatf("%s: released the wrong side", name));
    check(fires.size() > 0 && release_cycle[0] >= fires[$].cycle + 2, $sformatf(
          "%s: side released before the last read", name));
    check(!busy, $sformatf("%s: scheduler still busy", name));
    // A block with the budget may stop early, so run_budget checks its layers
    if (!b.ctx.budget_en) check_layers(name, b, flush_iter > 0);
    side_complete[b.side] <= 1'b1;
    @(posedge clk);
  endtask

  // Cycles between consecutive issued circulants, the largest gap
  function automatic longint largest_gap();
    longint gap;
    gap = 0;
    for (int i = 1; i < fires.size(); i++) begin
      if (fires[i].cycle - fires[i-1].cycle > gap) gap = fires[i].cycle - fires[i-1].cycle;
    end
    return gap;
  endfunction

  // Circulants issued before the first extension row
  function automatic int before_extension();
    foreach (fires[i]) begin
      if (fires[i].row >= int'(CORE_ROWS)) return i;
    end
    return fires.size();
  endfunction

  // Pre-iterations that a block runs
  function automatic int pre_run(input ym_dec_blk_t b);
    return (b.ctx.early_term && b.kernel_final) ? int'(b.ctx.pre_iter) : 0;
  endfunction

  // Run a block with the budget and check that it ran exactly full_iters full iterations,
  // that every iteration it started was allowed and that a stop was due
  task automatic run_budget(input string name, input ym_dec_blk_t b, input int full_iters);
    ym_dec_blk_t expect_b;
    int pre;
    int last;
    longint start_cycle [$];
    logic [TIME_W-1:0] start_time [$];
    longint span;
    pre = pre_run(b);
    run_block(name, b, 0, 0, 0);
    last = (fires.size() > 0) ? fires[$].iter : 0;
    if (full_iters >= 0) begin
      check(last == pre + full_iters, $sformatf(
            "%s: %0d iterations, expected %0d pre-iterations and %0d full", name, last, pre, full_iters));
      expect_b = b;
      expect_b.ctx.max_iter = MAX_ITER_W'(last - pre);
      check_layers(name, expect_b, 1'b0);
    end
    check(last >= pre + int'(b.ctx.min_iter) || !b.ctx.budget_en, $sformatf(
          "%s: stopped after %0d iterations, before min_iter", name, last));
    check(budget_slot == b.ctx.slot, $sformatf("%s: budget slot %0d", name, budget_slot));
    check(int'(u_dut.u_budget.t_iter_r[fires[$].tag]) == t_iter(b), $sformatf(
          "%s: T_iter %0d, expected %0d", name, u_dut.u_budget.t_iter_r[fires[$].tag], t_iter(b)));

    // The tag's stop flag names the stopped iteration
    if (last < pre + int'(b.ctx.max_iter)) begin
      check(stop[fires[$].tag] && int'(stop_iter[fires[$].tag]) == last, $sformatf(
            "%s: stop flag %0d for iteration %0d", name, stop[fires[$].tag], stop_iter[fires[$].tag]));
      check(slack(b, fires[$].time_at + 1'b1) < 0, $sformatf("%s: stopped while the iteration fit", name));
    end else begin
      check(!stop[fires[$].tag], $sformatf("%s: stop flag of a block that ran to max_iter", name));
    end

    // Every full iteration after min_iter started with a slack within AGE cycles of its start
    foreach (fires[i]) begin
      if (fires[i].first && (i == 0 || fires[i].iter != fires[i-1].iter)) begin
        start_cycle.push_back(fires[i].cycle);
        start_time.push_back(fires[i].time_at);
      end
    end
    for (int it = pre + int'(b.ctx.min_iter) + 1; it <= last; it++) begin
      if (b.ctx.budget_en) begin
        check(slack(b, start_time[it-1] - TIME_W'(BUDGET_AGE)) >= 0, $sformatf(
              "%s: iteration %0d started past the budget", name, it));
      end
    end

    // Length of the last full iteration followed by another
    if (last > pre + 1) begin
      span = start_cycle[last-1] - start_cycle[last-2];
      check(longint'(iter_cycles) == span, $sformatf(
            "%s: ITER_CYCLES %0d, first issues %0d apart", name, iter_cycles, span));
    end
  endtask

  initial begin
    ym_dec_blk_t b;
    int core;
    longint gap_full;
    int n;
    dec_blk_valid = 1'b0;
    dec_blk = '0;
    flush_valid = 1'b0;
    flush_tag = 1'b0;
    side_complete = 2'b11;
    time_now = 32'hFFFF_F000;
    reserve = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Complete from the start: one circulant per cycle, two pre-iterations, no hold
    $display("phase: side complete from the start");
    b = make_block(1'b0, 384, 1, 3, 2, 1'b1, 1'b1, 1'b0, 10);
    run_block("complete", b, 0, 0, 0);
    gap_full = largest_gap();
    check(gap_full == 1, $sformatf("complete: largest gap between circulants %0d", gap_full));
    check(fires[$].cycle - fires[0].cycle + 1 == longint'(fires.size()),
          "complete: the generator left an idle cycle");
    check(release_complete[0], "complete: side not complete at its release");

    // Kernel-final block taken while its side loads: pre-iterations and the core rows of the
    // first full iteration, a hold before row 4, then the rest once the load is complete
    $display("phase: side loads during the pre-iterations");
    core = core_circulants(1'b0);
    b = make_block(1'b0, 384, 1, 3, 2, 1'b1, 1'b1, 1'b1, 10);
    run_block("held", b, 1500, 0, 0);
    n = before_extension();
    check(n == 3 * core, $sformatf("held: %0d circulants before row 4, expected %0d", n, 3 * core));
    if (n < fires.size()) begin
      check(fires[n].iter == 3 && fires[n].row == 4, $sformatf(
            "held: first extension layer is row %0d of iteration %0d", fires[n].row, fires[n].iter));
      check(fires[n-1].cycle < fires[0].cycle + 3 * core + 10, "held: core rows did not run at once");
      check(fires[n].complete && fires[n].cycle <= fires[0].cycle - 1 + 1500 + ISSUE_LATENCY + 10,
            "held: no prompt start after the load completed");
      check(!fires[n-1].complete, "held: the load completed before the core rows ended");
    end

    // The same with stalls, in BG2 and without pre-iterations (early termination off)
    $display("phase: side loads, no pre-iterations, random stalls");
    stall_random = 1'b1;
    b = make_block(1'b1, 64, 0, 2, 2, 1'b0, 1'b1, 1'b0, 12);
    run_block("held_no_pre", b, 400, 0, 0);
    n = before_extension();
    check(n == core_circulants(1'b1), $sformatf("held_no_pre: %0d circulants before row 4", n));
    check(fires[0].iter == 1, "held_no_pre: a pre-iteration ran without early termination");

    // Not kernel final: no pre-iterations whatever the job asks
    b = make_block(1'b0, 208, 6, 2, 2, 1'b1, 1'b0, 1'b1, 3);
    run_block("not_final", b, 0, 0, 0);
    stall_random = 1'b0;

    // A pass in the first pre-iteration ends the block before any extension layer, and the
    // side is released while it still loads
    $display("phase: pass in a pre-iteration while the side loads");
    b = make_block(1'b0, 384, 1, 6, 2, 1'b1, 1'b1, 1'b0, 20);
    run_block("pass_early", b, -1, 1, 4);
    check(before_extension() == fires.size(), "pass_early: an extension row was issued");
    check(!release_complete[0], "pass_early: side not released during its load");

    // A pass that arrives while the generator holds before row 4: the block ends from the hold
    $display("phase: pass while the generator holds");
    b = make_block(1'b1, 384, 1, 6, 2, 1'b1, 1'b1, 1'b1, 20);
    run_block("pass_hold", b, -1, 2, 200);
    core = core_circulants(1'b1);
    check(fires.size() == 3 * core, $sformatf(
          "pass_hold: %0d circulants, expected %0d", fires.size(), 3 * core));
    check(!release_complete[0], "pass_hold: side not released during its load");
    if (fires.size() > 0) begin
      check(release_cycle[0] > fires[$].cycle + 150, "pass_hold: the block ended before the pass");
    end

    // The same pass with the side complete from the start ends at a layer boundary as before
    b = make_block(1'b1, 384, 1, 6, 2, 1'b1, 1'b1, 1'b0, 20);
    run_block("pass_complete", b, 0, 2, 3);
    check(release_complete[0], "pass_complete: side not complete at its release");

    // Budget: a distant deadline never stops, a passed one stops after exactly min_iter full
    // iterations, min_iter equal to max_iter never stops, and pre-iterations are never cut
    $display("phase: iteration budget");
    b = make_block(1'b0, 384, 1, 5, 0, 1'b0, 1'b0, 1'b0, 1);
    b.ctx.budget_en = 1'b1;
    b.ctx.min_iter = 2;
    b.ctx.slot = 4'd9;
    b.ctx.deadline = time_now + 32'h4000_0000;
    run_budget("budget_far", b, 5);
    b.ctx.deadline = time_now - 32'd100;
    run_budget("budget_past", b, 2);
    b.ctx.deadline = time_now + 32'h8000_1000;
    run_budget("budget_far_wraps_to_past", b, 2);
    b.ctx.budget_en = 1'b0;
    b.ctx.deadline = time_now - 32'd100;
    run_budget("budget_off_past", b, 5);
    b.ctx.budget_en = 1'b1;
    b.ctx.min_iter = 5;
    b.ctx.slot = 4'd3;
    run_budget("budget_min_is_max", b, 5);
    b = make_block(1'b0, 384, 1, 4, 2, 1'b1, 1'b1, 1'b0, 20);
    b.ctx.budget_en = 1'b1;
    b.ctx.min_iter = 1;
    b.ctx.deadline = time_now - 32'd5000;
    run_budget("budget_past_pre", b, 1);
    b = make_block(1'b1, 64, 0, 6, 1, 1'b1, 1'b1, 1'b0, 38);
    b.ctx.budget_en = 1'b1;
    b.ctx.min_iter = 3;
    b.ctx.deadline = time_now - 32'd1;
    run_budget("budget_past_bg2", b, 3);

    // Sweep the deadline of one block with a reserve: the stops follow the rule at every
    // boundary and the iteration count never falls as the deadline moves out
    begin
      int previous;
      int counts [$];
      reserve = RESV_W'(700);
      previous = 0;
      b = make_block(1'b0, 384, 1, 6, 0, 1'b0, 1'b0, 1'b0, 6);
      b.ctx.budget_en = 1'b1;
      b.ctx.min_iter = 1;
      for (int offset = 0; offset <= 8 * t_iter(b) + 1200; offset += 37) begin
        b.ctx.deadline = time_now + TIME_W'(offset);
        run_budget($sformatf("budget_sweep_%0d", offset), b, -1);
        check(fires[$].iter >= previous, $sformatf(
              "budget_sweep_%0d: %0d iterations after %0d", offset, fires[$].iter, previous));
        previous = fires[$].iter;
        counts.push_back(previous);
      end
      check(counts[0] == 1 && counts[$] == 6, $sformatf(
            "budget sweep from %0d to %0d iterations", counts[0], counts[$]));
      reserve = '0;
    end

    // T_iter of random prunings of both graphs, with sparse and dense extension rows
    $display("phase: iteration bound");
    for (int n = 0; n < 24; n++) begin
      bit bg2;
      int density;
      bg2 = 1'(n % 2);
      density = 20 + 35 * ((n / 2) % 3);
      b = make_block(bg2, bg2 ? 64 : 384, bg2 ? 0 : 1, 1, 0, 1'b0, 1'b0, 1'b0, 0);
      for (int r = 0; r < int'(NUM_ROWS[bg2]) - int'(CORE_ROWS); r++) begin
        b.active_ext[r] = ($urandom_range(99) < density);
      end
      run_budget($sformatf("bound_%0d", n), b, 1);
    end

    // Random stalls change nothing but the timing
    stall_random = 1'b1;
    b = make_block(1'b1, 208, 6, 4, 2, 1'b1, 1'b1, 1'b1, 10);
    b.ctx.budget_en = 1'b1;
    b.ctx.min_iter = 2;
    b.ctx.deadline = time_now - 32'd7;
    run_budget("budget_past_stalls", b, 2);
    stall_random = 1'b0;

    repeat (20) @(posedge clk);
    if (errors != 0) $fatal(1, "FAIL ym_sched: %0d errors", errors);
    $display("PASS ym_sched");
    $finish;
  end

endmodule
