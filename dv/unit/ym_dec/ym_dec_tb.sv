// Decoder core unit testbench

module ym_dec_tb;
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned MAX_BLOCKS = 64;
  localparam int unsigned NUM_CB_COLS = CB_COLS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
    .DUAL_ISSUE(1'b0)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(1'b0),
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
  logic [Z_MAX*CH_W-1:0] ch_mem [MAX_BLOCKS][NUM_CB_COLS];
  int exp_iters [MAX_BLOCKS];
  int exp_crc [MAX_BLOCKS];
  logic [Z_MAX-1:0] exp_hd [MAX_BLOCKS][BG1_INFO_COLS];

  task automatic load_vectors(input string path);
    int fd;
    int code;
    int bg2, zc, ils, kprime, num_cb, tb_crc24, et, offset, beta, max_iter;
    logic [63:0] active;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", num_blocks);
    if (num_blocks > int'(MAX_BLOCKS)) $fatal(1, "too many blocks");
    for (int b = 0; b < num_blocks; b++) begin
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %h", bg2, zc, ils, kprime, num_cb,
                     tb_crc24, et, offset, beta, max_iter, active);
      if (code != 11) $fatal(1, "bad header of block %0d", b);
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
      active_mem[b] = EXT_ROWS'(active);
      for (int c = 0; c < int'(NUM_CB_COLS); c++) begin
        code = $fscanf(fd, "%h", ch_mem[b][c]);
      end
      code = $fscanf(fd, "%d %d", exp_iters[b], exp_crc[b]);
      for (int c = 0; c < (bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)); c++) begin
        code = $fscanf(fd, "%h", exp_hd[b][c]);
      end
    end
    $fclose(fd);
    $display("loaded %0d blocks from %s", num_blocks, path);
  endtask

  // Channel-buffer model: each side holds one block
  int side_block [2];
  logic side_busy [2];
  int backpressure;
  longint cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (ch_rd0_en) begin
      if (!side_busy[ch_rd0_side] || ch_rd0_col >= 24) $error("bad kernel read %0d", ch_rd0_col);
      ch_rd0_data <= ch_mem[side_block[ch_rd0_side]][ch_rd0_col];
    end else begin
      ch_rd0_data <= 'x;
    end
    if (ch_rd1_en) begin
      if (!side_busy[ch_rd1_side]) $error("read of a released side");
      ch_rd1_data <= ch_mem[side_block[ch_rd1_side]][ch_rd1_col];
    end else begin
      ch_rd1_data <= 'x;
    end
  end

  // Block driver, back to back through the ping-pong sides
  longint release_cycle [MAX_BLOCKS];
  int released;

  initial begin
    string path;
    cycle = 0;
    dec_blk_valid = 1'b0;
    dec_blk = '0;
    side_busy[0] = 1'b0;
    side_busy[1] = 1'b0;
    released = 0;
    // Read the vectors made by the generator step
    if (!$value$plusargs("vectors=%s", path)) begin
      if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_dec";
      path = {path, "/vectors.txt"};
    end
    if (!$value$plusargs("backpressure=%d", backpressure)) backpressure = 20;
    load_vectors(path);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int b = 0; b < num_blocks; b++) begin
      int side;
      side = b % 2;
      while (side_busy[side]) @(posedge clk);
      side_block[side] = b;
      side_busy[side] = 1'b1;
      dec_blk_valid <= 1'b1;
      dec_blk.ctx <= ctx_mem[b];
      dec_blk.side <= 1'(side);
      dec_blk.active_ext <= active_mem[b];
      dec_blk.kernel_final <= 1'b0;
      @(posedge clk);
      while (!dec_blk_ready) @(posedge clk);
      dec_blk_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dec_release) begin
      side_busy[dec_release_side] = 1'b0;
      release_cycle[released] = cycle;
      released++;
    end
  end

  // Result checker
  int results;
  int errors;
  int iter_count;
  int cur_block;

  always_ff @(posedge clk) begin
    dec_res_ready <= ($urandom_range(99) >= backpressure);
    dec_col_ready <= ($urandom_range(99) >= backpressure);
  end

  always @(posedge clk) begin
    if (rst_n && dec_res_valid && dec_res_ready) begin
      cur_block = int'(dec_res.ctx.cb_idx);
      if (cur_block != results) begin
        $error("block %0d: result out of order (%0d)", results, cur_block);
        errors++;
      end
      if (int'(dec_res.iters) != exp_iters[results] || int'(dec_res.crc_ok) != exp_crc[results]) begin
        $error("block %0d: iterations %0d crc_ok %0d, expected %0d %0d", results, dec_res.iters,
               dec_res.crc_ok, exp_iters[results], exp_crc[results]);
        errors++;
      end
    end
    if (rst_n && dec_col_valid && dec_col_ready) begin
      if (dec_col_data !== exp_hd[results][dec_col_index]) begin
        $error("block %0d column %0d: hard decisions differ", results, dec_col_index);
        errors++;
      end
      if (dec_col_last) begin
        $display("block %0d: bg%0d zc %0d iterations %0d crc_ok %0d checked at cycle %0d",
                 results, ctx_mem[results].bg2 ? 2 : 1, ctx_mem[results].zc, dec_res.iters,
                 dec_res.crc_ok, cycle);
        results++;
      end
    end
    if (iter_done) iter_count++;
  end

  // Issue statistics
  longint issued;
  longint stalled;

  always @(posedge clk) begin
    if (issue) issued++;
    if (stall) stalled++;
  end

  // Watchdog and summary
  initial begin
    longint limit;
    errors = 0;
    results = 0;
    issued = 0;
    stalled = 0;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 200000;
    wait (rst_n);
    while (results < num_blocks || num_blocks == 0) begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "watchdog: %0d of %0d blocks after %0d cycles", results,
                                num_blocks, cycle);
    end
    repeat (20) @(posedge clk);
    if (busy) $error("decoder still busy after the last block");
    $display("issued %0d circulants, %0d stall cycles", issued, stalled);
    if (num_blocks >= 3) begin
      $display("PERF throughput case: %0d cycles for block 1 (core rows and row 4, 6 iterations)",
               release_cycle[1] - release_cycle[0]);
      $display("PERF every BG1 row active: %0.1f cycles per iteration (2 iterations, limit %0.1f)",
               real'(release_cycle[2] - release_cycle[1]) / 2.0, 1.1 * 316 + 8);
    end
    if (errors != 0) $fatal(1, "FAIL ym_dec: %0d errors", errors);
    $display("PASS ym_dec");
    $finish;
  end

endmodule
