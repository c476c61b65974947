// Decoder core unit testbench

module ym_dec_tb #(
  parameter bit DUAL_ISSUE = 1'b0,
  parameter string NAME = "ym_dec"
);
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned MAX_BLOCKS = 64;
  localparam int unsigned NUM_CB_COLS = CB_COLS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_clear = 1'b0;

  always #1.5 clk = !clk;

  // Decoder ports
  logic dec_blk_valid;
  logic dec_blk_ready;
  ym_dec_blk_t dec_blk;
  logic ch_rd0_en;
  logic ch_rd0_side;
  logic [COL_W-1:0] ch_rd0_col;
  logic [Z_MAX*CH_W-1:0] ch_rd0_data;
  logic ch_rd1_en;
  logic ch_rd1_side;
  logic [COL_W-1:0] ch_rd1_col;
  logic [Z_MAX*CH_W-1:0] ch_rd1_data;
  logic [1:0] side_complete;
  logic dec_release;
  logic dec_release_side;
  logic dec_res_valid;
  logic dec_res_ready;
  ym_cb_result_t dec_res;
  logic dec_col_valid;
  logic dec_col_ready;
  logic [Z_MAX-1:0] dec_col_data;
  logic [4:0] dec_col_index;
  logic dec_col_last;
  logic busy;
  logic iter_done;
  logic issue;
  logic stall;

  ym_dec #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(DUAL_ISSUE)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(srst_clear),
    .i_dec_blk_valid(dec_blk_valid),
    .o_dec_blk_ready(dec_blk_ready),
    .i_dec_blk(dec_blk),
    .o_ch_rd0_en(ch_rd0_en),
    .o_ch_rd0_side(ch_rd0_side),
    .o_ch_rd0_col(ch_rd0_col),
    .i_ch_rd0_data(ch_rd0_data),
    .o_ch_rd1_en(ch_rd1_en),
    .o_ch_rd1_side(ch_rd1_side),
    .o_ch_rd1_col(ch_rd1_col),
    .i_ch_rd1_data(ch_rd1_data),
    .i_side_complete(side_complete),
    .o_dec_release(dec_release),
    .o_dec_release_side(dec_release_side),
    .o_dec_res_valid(dec_res_valid),
    .i_dec_res_ready(dec_res_ready),
    .o_dec_res(dec_res),
    .o_dec_col_valid(dec_col_valid),
    .i_dec_col_ready(dec_col_ready),
    .o_dec_col_data(dec_col_data),
    .o_dec_col_index(dec_col_index),
    .o_dec_col_last(dec_col_last),
    .o_busy(busy),
    .o_iter_done(iter_done),
    .o_issue(issue),
    .o_stall(stall)
  );

  // Vectors
  int num_blocks;
  ym_cb_ctx_t ctx_mem [MAX_BLOCKS];
  logic [EXT_ROWS-1:0] active_mem [MAX_BLOCKS];
  logic kfinal_mem [MAX_BLOCKS];
  logic [Z_MAX*CH_W-1:0] ch_mem [MAX_BLOCKS][NUM_CB_COLS];
  int exp_iters [MAX_BLOCKS];
  int exp_crc [MAX_BLOCKS];
  logic [Z_MAX-1:0] exp_hd [MAX_BLOCKS][BG1_INFO_COLS];

  task automatic load_vectors(input string path);
    int fd;
    int code;
    int bg2, zc, ils, kprime, num_cb, tb_crc24, et, offset, beta, max_iter, pre_iter, kfinal;
    logic [63:0] active;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", num_blocks);
    if (code != 1 || num_blocks > int'(MAX_BLOCKS)) $fatal(1, "bad block count in %s", path);
    for (int b = 0; b < num_blocks; b++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %h",
          bg2,
          zc,
          ils,
          kprime,
          num_cb,
          tb_crc24,
          et,
          offset,
          beta,
          max_iter,
          pre_iter,
          kfinal,
          active
      );
      if (code != 13) $fatal(1, "bad header of block %0d", b);
      ctx_mem[b] = '0;
      ctx_mem[b].bg2 = 1'(bg2);
      ctx_mem[b].zc = ZC_W'(zc);
      ctx_mem[b].ils = ILS_W'(ils);
      ctx_mem[b].kprime = KP_W'(kprime);
      ctx_mem[b].num_cb = CB_IDX_W'(num_cb);
      ctx_mem[b].cb_idx = CB_IDX_W'(b);
      ctx_mem[b].tb_crc24 = 1'(tb_crc24);
      ctx_mem[b].early_term = 1'(et);
      ctx_mem[b].offset_ms = 1'(offset);
      ctx_mem[b].ms_offset = 4'(beta);
      ctx_mem[b].max_iter = MAX_ITER_W'(max_iter);
      ctx_mem[b].pre_iter = 2'(pre_iter);
      active_mem[b] = EXT_ROWS'(active);
      kfinal_mem[b] = 1'(kfinal);
      for (int c = 0; c < int'(NUM_CB_COLS); c++) begin
        code = $fscanf(fd, "%h", ch_mem[b][c]);
        if (code != 1) $fatal(1, "bad column %0d of block %0d", c, b);
      end
      code = $fscanf(fd, "%d %d", exp_iters[b], exp_crc[b]);
      if (code != 2) $fatal(1, "bad result of block %0d", b);
      for (int c = 0; c < (bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)); c++) begin
        code = $fscanf(fd, "%h", exp_hd[b][c]);
        if (code != 1) $fatal(1, "bad hard decisions of block %0d", b);
      end
    end
    $fclose(fd);
    $display("loaded %0d blocks from %s", num_blocks, path);
  endtask

  // Testbench state
  longint cycle = 0;
  int backpressure = 20;
  int errors = 0;
  int results = 0;
  int accepted = 0;
  int released = 0;
  longint issued = 0;
  longint stalled = 0;
  longint paired = 0;
  longint iterations = 0;
  longint release_cycle [MAX_BLOCKS];
  bit measure = 1'b0;
  int send_q [$];
  int expect_q [$];
  bit drv_busy = 1'b0;
  int drv_block = 0;
  int drv_side = 0;
  int next_side = 0;
  int side_block [2] = '{0, 0};
  bit side_busy [2] = '{1'b0, 1'b0};
  longint complete_at [2] = '{0, 0};
  int load_delay = 2000;
  int early_releases = 0;
  int held_blocks = 0;
  bit in_result = 1'b0;
  int cols_seen = 0;

  initial begin
    dec_blk_valid = 1'b0;
    dec_blk = '0;
    dec_res_ready = 1'b0;
    dec_col_ready = 1'b0;
    ch_rd0_data = '0;
    ch_rd1_data = '0;
    side_complete = 2'b11;
  end

  // Channel-buffer model, block driver and result checker in one process, so that a
  // reset flushes every queue in the same cycle as the decoder
  always @(posedge clk) begin
    bit in_reset;
    in_reset = !rst_n || srst_clear;
    cycle++;

    // Nothing is accepted or offered while the decoder is in reset
    if (in_reset && (dec_blk_ready || dec_res_valid || dec_col_valid || dec_release ||
                     ch_rd0_en || ch_rd1_en || issue)) begin
      $error("handshake output high during reset at cycle %0d", cycle);
      errors++;
    end

    // Serve the channel-buffer reads of the kernel and extension banks
    if (ch_rd0_en) begin
      if (!side_busy[ch_rd0_side] || ch_rd0_col >= COL_W'(24)) begin
        $error("bad kernel read of column %0d on side %0d", ch_rd0_col, ch_rd0_side);
        errors++;
      end
      ch_rd0_data <= ch_mem[side_block[ch_rd0_side]][ch_rd0_col];
    end else begin
      ch_rd0_data <= 'x;
    end
    if (ch_rd1_en) begin
      if (!side_busy[ch_rd1_side]) begin
        $error("extension read of released side %0d", ch_rd1_side);
        errors++;
      end
      if (!side_complete[ch_rd1_side]) begin
        $error("extension read of side %0d before its load is complete", ch_rd1_side);
        errors++;
      end
      ch_rd1_data <= ch_mem[side_block[ch_rd1_side]][ch_rd1_col];
    end else begin
      ch_rd1_data <= 'x;
    end

    if (in_reset) begin
      // Drop the blocks in flight; the one on offer keeps its side
      expect_q.delete();
      in_result = 1'b0;
      cols_seen = 0;
      for (int s = 0; s < 2; s++) begin
        side_busy[s] = drv_busy && (drv_side == s);
      end
    end else begin
      // Release of a side
      if (dec_release) begin
        if (!side_busy[dec_release_side]) begin
          $error("release of free side %0d", dec_release_side);
          errors++;
        end
        side_busy[dec_release_side] = 1'b0;
        if (!side_complete[dec_release_side]) early_releases++;
        if (measure) release_cycle[released] = cycle;
        released++;
      end

      // Block accepted
      if (dec_blk_valid && dec_blk_ready) begin
        expect_q.push_back(drv_block);
        accepted++;
        drv_busy = 1'b0;
        dec_blk_valid <= 1'b0;
      end

      // Result header
      if (dec_res_valid && dec_res_ready) begin
        if (in_result) begin
          $error("result header in the middle of a result");
          errors++;
        end
        if (expect_q.size() == 0) begin
          $error("result with no block outstanding");
          errors++;
        end else begin
          int b;
          b = expect_q[0];
          if (int'(dec_res.ctx.cb_idx) != b) begin
            $error("result of block %0d where block %0d was due", dec_res.ctx.cb_idx, b);
            errors++;
          end
          if (int'(dec_res.iters) != exp_iters[b] || int'(dec_res.crc_ok) != exp_crc[b]) begin
            $error("block %0d: iterations %0d crc_ok %0d, expected %0d %0d", b, dec_res.iters,
                   dec_res.crc_ok, exp_iters[b], exp_crc[b]);
            errors++;
          end
        end
        in_result = 1'b1;
        cols_seen = 0;
      end

      // Decoded columns
      if (dec_col_valid && dec_col_ready) begin
        if (!in_result || expect_q.size() == 0) begin
          $error("decoded column without a result header");
          errors++;
        end else begin
          int b;
          b = expect_q[0];
          if (int'(dec_col_index) != cols_seen) begin
            $error("block %0d: column %0d where %0d was due", b, dec_col_index, cols_seen);
            errors++;
          end
          if (dec_col_data !== exp_hd[b][dec_col_index]) begin
            $error("block %0d column %0d: hard decisions differ", b, dec_col_index);
            errors++;
          end
          cols_seen++;
          if (dec_col_last) begin
            if (cols_seen != (ctx_mem[b].bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS))) begin
              $error("block %0d: %0d columns", b, cols_seen);
              errors++;
            end
            $display("block %0d: bg%0d zc %0d pre %0d iterations %0d checked at cycle %0d", b,
                     ctx_mem[b].bg2 ? 2 : 1, ctx_mem[b].zc,
                     kfinal_mem[b] && ctx_mem[b].early_term ? ctx_mem[b].pre_iter : 2'd0, exp_iters[b],
                     cycle);
            void'(expect_q.pop_front());
            in_result = 1'b0;
            results++;
          end
        end
      end
    end

    // A side loads for a while after a kernel-final block is offered on it
    for (int s = 0; s < 2; s++) begin
      if (!side_complete[s] && cycle >= complete_at[s]) side_complete[s] <= 1'b1;
    end

    // Offer the next block on a free side, also across a reset. A side is free once released
    // and loaded.
    if (!drv_busy && send_q.size() > 0 && !side_busy[next_side] && side_complete[next_side]) begin
      drv_block = send_q.pop_front();
      drv_side = next_side;
      drv_busy = 1'b1;
      next_side = 1 - next_side;
      side_block[drv_side] = drv_block;
      side_busy[drv_side] = 1'b1;
      if (kfinal_mem[drv_block] && load_delay > 0) begin
        complete_at[drv_side] = cycle + longint'($urandom_range(load_delay, 1));
        side_complete[drv_side] <= 1'b0;
        held_blocks++;
      end
      dec_blk_valid <= 1'b1;
      dec_blk.ctx <= ctx_mem[drv_block];
      dec_blk.side <= 1'(drv_side);
      dec_blk.active_ext <= active_mem[drv_block];
      dec_blk.kernel_final <= kfinal_mem[drv_block];
    end

    // Random backpressure on the result port
    dec_res_ready <= ($urandom_range(99) >= backpressure);
    dec_col_ready <= ($urandom_range(99) >= backpressure);

    if (issue) issued++;
    if (issue && u_dut.iss_fire1) paired++;
    if (stall) stalled++;
    if (iter_done) iterations++;
  end

  // Sequence helpers
  task automatic send(input int b);
    if (b >= num_blocks) $fatal(1, "block %0d is not in the vectors", b);
    send_q.push_back(b);
  endtask

  task automatic wait_idle(input longint limit);
    longint start;
    start = cycle;
    while (send_q.size() > 0 || drv_busy || expect_q.size() > 0 || busy) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "watchdog: %0d blocks outstanding after %0d cycles", expect_q.size(), limit);
      end
    end
  endtask

  task automatic wait_accepted(input int count);
    while (accepted < count) @(posedge clk);
  endtask

  task automatic wait_issues(input int count);
    longint target;
    target = issued + longint'(count);
    while (issued < target) @(posedge clk);
  endtask

  task automatic soft_reset();
    $display("soft reset at cycle %0d with %0d blocks in flight", cycle, expect_q.size());
    srst_clear <= 1'b1;
    @(posedge clk);
    srst_clear <= 1'b0;
  endtask

  task automatic hard_reset(input int cycles);
    $display("hard reset at cycle %0d with %0d blocks in flight", cycle, expect_q.size());
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Test sequence
  initial begin
    string path;
    longint limit;
    int base_results;
    if (!$value$plusargs("vectors=%s", path)) begin
      if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_dec";
      path = {path, "/vectors.txt"};
    end
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 20;
    if (!$value$plusargs("load_delay=%d", load_delay)) load_delay = 2000;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    load_vectors(path);
    if (num_blocks < 11) $fatal(1, "the reset phases need the 11 standard blocks");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Every block back to back, with the performance cases first
    $display("phase: every block back to back");
    measure = 1'b1;
    for (int b = 0; b < num_blocks; b++) send(b);
    wait_idle(limit);
    measure = 1'b0;
    if (results != num_blocks) begin
      $error("%0d of %0d blocks decoded", results, num_blocks);
      errors++;
    end
    $display("%0d issue cycles, %0d of them with a second circulant, %0d stall cycles", issued, paired,
             stalled);
    if (DUAL_ISSUE && (paired == 0)) begin
      $error("no pair was issued in the dual-issue build");
      errors++;
    end
    $display("PERF throughput case: %0d cycles for block 1 (core rows and row 4, 6 iterations)",
             release_cycle[1] - release_cycle[0]);
    $display("PERF every BG1 row active: %0.1f cycles per iteration (2 iterations, limit %0.1f)",
             real'(release_cycle[2] - release_cycle[1]) / 2.0, 1.1 * 316 + 8);

    // Every block again in a random order, so that each meets other neighbours
    $display("phase: random order");
    begin
      int order[$];
      base_results = results;
      for (int b = 0; b < num_blocks; b++) order.push_back(b);
      order.shuffle();
      foreach (order[i]) send(order[i]);
      wait_idle(limit);
      if (results - base_results != num_blocks) begin
        $error("%0d of %0d blocks decoded in random order", results - base_results, num_blocks);
        errors++;
      end
    end

    // Soft reset while a block issues and the one before it waits for hand-off
    $display("phase: soft reset in mid-block");
    base_results = results;
    send(3);
    send(0);
    send(9);
    wait_accepted(accepted + 2);
    wait_issues($urandom_range(40, 300));
    soft_reset();
    send(4);
    send(7);
    send(8);
    send(1);
    wait_idle(limit);
    if (results - base_results < 4) begin
      $error("blocks after the soft reset were lost");
      errors++;
    end

    // Soft reset during the result hand-off, with high backpressure
    $display("phase: soft reset during hand-off");
    backpressure = 70;
    base_results = results;
    send(6);
    send(5);
    while (!(dec_col_valid && dec_col_ready && dec_col_index == 5'd3)) @(posedge clk);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    soft_reset();
    backpressure = 20;
    send(10);
    send(7);
    wait_idle(limit);
    if (results - base_results < 2) begin
      $error("blocks after the soft reset were lost");
      errors++;
    end

    // Soft reset with nothing in flight, then a block in the next cycle
    $display("phase: idle soft reset");
    base_results = results;
    srst_clear <= 1'b1;
    send(3);
    @(posedge clk);
    srst_clear <= 1'b0;
    wait_idle(limit);
    if (results - base_results != 1) begin
      $error("block offered across the idle soft reset was lost");
      errors++;
    end

    // Hard reset in mid-traffic, with a block on offer across the reset
    $display("phase: hard reset in mid-traffic");
    base_results = results;
    send(1);
    send(2);
    send(4);
    wait_accepted(accepted + 2);
    wait_issues($urandom_range(20, 400));
    hard_reset(4);
    @(posedge clk);
    if (!dec_blk_valid || !dec_blk_ready) begin
      $error("block on offer not accepted in the first cycle after reset");
      errors++;
    end
    send(9);
    send(0);
    wait_idle(limit);
    if (results - base_results < 3) begin
      $error("blocks after the hard reset were lost");
      errors++;
    end

    repeat (20) @(posedge clk);
    if (busy) begin
      $error("decoder still busy after the last block");
      errors++;
    end
    $display("%0d results checked, %0d iterations reported", results, iterations);
    $display("%0d blocks taken while their side loaded, %0d sides released before the load ended",
             held_blocks, early_releases);
    if (load_delay > 0 && (held_blocks == 0 || early_releases == 0)) begin
      $error("kernel early start was not exercised");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL ym_dec: %0d errors", errors);
    $display("PASS %s", NAME);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    forever begin
      @(posedge clk);
      if (cycle > 4 * limit) begin
        $fatal(1, "watchdog: %0d blocks checked after %0d cycles", results, cycle);
      end
    end
  end

endmodule
