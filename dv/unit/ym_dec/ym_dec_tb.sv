// Decoder core unit testbench

module ym_dec_tb #(
  parameter bit DUAL_ISSUE = 1'b0,
  parameter string NAME = "ym_dec"
);
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;
  import ym_bg_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned MAX_BLOCKS = 96;
  localparam int unsigned MAX_SOFT = 16;
  localparam int unsigned NUM_CB_COLS = CB_COLS;
  localparam int unsigned MAX_BUDGET = 16;
  localparam int unsigned MAX_HISTORY = 10;
  // Largest age of the TIME value behind a budget decision, from the specification
  localparam int unsigned BUDGET_AGE = 8;
  // Largest ratio of T_iter to a measured iteration
  localparam real BOUND_RATIO = 1.1;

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
  logic [TIME_W-1:0] time_now;
  logic [RESV_W-1:0] reserve;
  logic [SLOT_IDX_W-1:0] budget_slot;
  logic [15:0] iter_cycles;
  logic soft_req;
  ym_cb_ctx_t soft_ctx;
  logic soft_grant;
  logic soft_col_valid;
  logic [Z_MAX*LLR_W-1:0] soft_col_data;
  logic [COL_W-1:0] soft_col_index;
  logic soft_col_last;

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
    .o_soft_req(soft_req),
    .o_soft_ctx(soft_ctx),
    .i_soft_grant(soft_grant),
    .o_soft_col_valid(soft_col_valid),
    .o_soft_col_data(soft_col_data),
    .o_soft_col_index(soft_col_index),
    .o_soft_col_last(soft_col_last),
    .i_time(time_now),
    .i_reserve(reserve),
    .o_budget_slot(budget_slot),
    .o_iter_cycles(iter_cycles),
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
  bit exp_stop [MAX_BLOCKS];
  bit exp_any [MAX_BLOCKS];

  // Budget blocks with their result after every iteration, followed by the blocks that end in
  // their first iteration
  int num_budget;
  int num_first;
  ym_cb_ctx_t bctx_mem [MAX_BUDGET];
  logic [EXT_ROWS-1:0] bactive_mem [MAX_BUDGET];
  logic bkfinal_mem [MAX_BUDGET];
  logic [Z_MAX*CH_W-1:0] bch_mem [MAX_BUDGET][NUM_CB_COLS];
  int bhist_len [MAX_BUDGET];
  bit bhist_pass [MAX_BUDGET][MAX_HISTORY];
  bit bhist_crc [MAX_BUDGET][MAX_HISTORY];
  logic [Z_MAX-1:0] bhist_hd [MAX_BUDGET][MAX_HISTORY][BG1_INFO_COLS];

  // soft_en blocks, held in the block arrays from soft_base on, with their drained columns
  int num_soft;
  int soft_base;
  int soft_min_iter [MAX_SOFT];
  int soft_deadline [MAX_SOFT];
  int soft_ncols [MAX_SOFT];
  int soft_col_exp [MAX_SOFT][SOFT_DRAIN_COLS];
  logic [Z_MAX*LLR_W-1:0] soft_data_exp [MAX_SOFT][SOFT_DRAIN_COLS];

  // Read a block header and its channel columns
  task automatic read_block(input int fd, input string path, input int b, output ym_cb_ctx_t ctx,
                            output logic [EXT_ROWS-1:0] active_ext, output logic kfinal,
                            ref logic [Z_MAX*CH_W-1:0] ch[NUM_CB_COLS]);
    int code;
    int bg2, zc, ils, kprime, num_cb, tb_crc24, et, offset, beta, max_iter, pre_iter, kernel_final;
    logic [63:0] active;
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
        kernel_final,
        active
    );
    if (code != 13) $fatal(1, "bad header of block %0d in %s", b, path);
    ctx = '0;
    ctx.bg2 = 1'(bg2);
    ctx.zc = ZC_W'(zc);
    ctx.ils = ILS_W'(ils);
    ctx.kprime = KP_W'(kprime);
    ctx.num_cb = CB_IDX_W'(num_cb);
    ctx.tb_crc24 = 1'(tb_crc24);
    ctx.early_term = 1'(et);
    ctx.offset_ms = 1'(offset);
    ctx.ms_offset = 4'(beta);
    ctx.max_iter = MAX_ITER_W'(max_iter);
    ctx.pre_iter = 2'(pre_iter);
    active_ext = EXT_ROWS'(active);
    kfinal = 1'(kernel_final);
    for (int c = 0; c < int'(NUM_CB_COLS); c++) begin
      code = $fscanf(fd, "%h", ch[c]);
      if (code != 1) $fatal(1, "bad column %0d of block %0d in %s", c, b, path);
    end
  endtask

  // Read blocks with their result after every iteration into the budget arrays from first on
  task automatic load_history(input string path, input int first, output int count);
    int fd;
    int code;
    fd = open_vectors(path);
    code = $fscanf(fd, "%d", count);
    if (code != 1 || first + count > int'(MAX_BUDGET)) $fatal(1, "bad block count in %s", path);
    for (int b = first; b < first + count; b++) begin
      read_block(fd, path, b, bctx_mem[b], bactive_mem[b], bkfinal_mem[b], bch_mem[b]);
      code = $fscanf(fd, "%d", bhist_len[b]);
      if (code != 1 || bhist_len[b] > int'(MAX_HISTORY)) $fatal(1, "bad history of block %0d", b);
      for (int n = 0; n < bhist_len[b]; n++) begin
        int passed, crc;
        code = $fscanf(fd, "%d %d", passed, crc);
        if (code != 2) $fatal(1, "bad verdict %0d of budget block %0d", n, b);
        bhist_pass[b][n] = 1'(passed);
        bhist_crc[b][n] = 1'(crc);
        for (int c = 0; c < (bctx_mem[b].bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)); c++) begin
          code = $fscanf(fd, "%h", bhist_hd[b][n][c]);
          if (code != 1) $fatal(1, "bad hard decisions of budget block %0d", b);
        end
      end
    end
    $fclose(fd);
    $display("loaded %0d blocks with their iteration results from %s", count, path);
  endtask

  task automatic load_soft(input string path);
    int fd;
    int code;
    fd = open_vectors(path);
    code = $fscanf(fd, "%d", num_soft);
    if (code != 1 || num_soft > int'(MAX_SOFT) || soft_base + num_soft > int'(MAX_BLOCKS))
      $fatal(1, "bad block count in %s", path);
    for (int k = 0; k < num_soft; k++) begin
      int b;
      int mode;
      int stop;
      b = soft_base + k;
      read_block(fd, path, b, ctx_mem[b], active_mem[b], kfinal_mem[b], ch_mem[b]);
      ctx_mem[b].cb_idx = CB_IDX_W'(b);
      code = $fscanf(fd, "%d %d %d", mode, soft_min_iter[k], soft_deadline[k]);
      if (code != 3) $fatal(1, "bad soft settings of soft block %0d", k);
      ctx_mem[b].soft_en = 1'b1;
      ctx_mem[b].soft_mode = 1'(mode);
      exp_any[b] = 1'b0;
      code = $fscanf(fd, "%d %d %d", exp_iters[b], exp_crc[b], stop);
      if (code != 3) $fatal(1, "bad result of soft block %0d", k);
      exp_stop[b] = 1'(stop);
      for (int c = 0; c < (ctx_mem[b].bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)); c++) begin
        code = $fscanf(fd, "%h", exp_hd[b][c]);
        if (code != 1) $fatal(1, "bad hard decisions of soft block %0d", k);
      end
      code = $fscanf(fd, "%d", soft_ncols[k]);
      if (code != 1 || soft_ncols[k] > int'(SOFT_DRAIN_COLS))
        $fatal(1, "bad column count of soft block %0d", k);
      for (int c = 0; c < soft_ncols[k]; c++) begin
        code = $fscanf(fd, "%d %h", soft_col_exp[k][c], soft_data_exp[k][c]);
        if (code != 2) $fatal(1, "bad drained column %0d of soft block %0d", c, k);
      end
    end
    $fclose(fd);
    $display("loaded %0d soft_en blocks from %s", num_soft, path);
  endtask

  task automatic load_vectors(input string path);
    int fd;
    int code;
    fd = open_vectors(path);
    code = $fscanf(fd, "%d", num_blocks);
    if (code != 1 || num_blocks + int'(MAX_BUDGET) > int'(MAX_BLOCKS))
      $fatal(1, "bad block count in %s", path);
    for (int b = 0; b < num_blocks; b++) begin
      read_block(fd, path, b, ctx_mem[b], active_mem[b], kfinal_mem[b], ch_mem[b]);
      ctx_mem[b].cb_idx = CB_IDX_W'(b);
      exp_stop[b] = 1'b0;
      exp_any[b] = 1'b0;
      code = $fscanf(fd, "%d %d", exp_iters[b], exp_crc[b]);
      if (code != 2) $fatal(1, "bad result of block %0d", b);
      for (int c = 0; c < (ctx_mem[b].bg2 ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS)); c++) begin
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

  // Iteration starts and budget decisions of each block, seen at the scheduler's ports
  longint start_cycle [MAX_BLOCKS][$];
  logic [TIME_W-1:0] start_time [MAX_BLOCKS][$];
  bit stopped [MAX_BLOCKS];
  longint stop_cycle [MAX_BLOCKS];
  logic [TIME_W-1:0] stop_time [MAX_BLOCKS];
  int budget_src [MAX_BLOCKS];
  bit decision_open = 1'b0;
  longint decision_cycle = 0;
  int decision_block = 0;
  longint max_start_gap = 0;
  longint max_tail = 0;
  int budget_stops = 0;

  // Export unit model and the drain and verdict-wait measures
  int soft_delay = 30;
  int soft_q [$];
  bit soft_granted = 1'b0;
  int grant_wait = -1;
  int drain_block = 0;
  int drain_cols = 0;
  longint grant_cycle = 0;
  int drains = 0;
  int soft_sent = 0;
  int drain_zc [3] = '{384, 208, 2};
  longint drain_span [3] = '{-1, -1, -1};
  int drain_n [3] = '{0, 0, 0};
  longint last_fire [MAX_BLOCKS];
  longint wait_max = 0;
  longint wait_sum = 0;
  int waits = 0;
  longint plain_gap_max = 0;
  bit next_issue_open = 1'b0;
  longint next_issue_min = 1000;

  initial begin
    dec_blk_valid = 1'b0;
    dec_blk = '0;
    dec_res_ready = 1'b0;
    dec_col_ready = 1'b0;
    soft_grant = 1'b0;
    ch_rd0_data = '0;
    ch_rd1_data = '0;
    side_complete = 2'b11;
    time_now = 32'hFFFF_0000;
    reserve = '0;
  end

  // Channel-buffer model, block driver and result checker in one process, so that a
  // reset flushes every queue in the same cycle as the decoder
  always @(posedge clk) begin
    bit in_reset;
    in_reset = !rst_n || srst_clear;
    cycle++;

    // Nothing is accepted or offered while the decoder is in reset
    if (in_reset && (dec_blk_ready || dec_res_valid || dec_col_valid || dec_release ||
                     ch_rd0_en || ch_rd1_en || issue || soft_req || soft_col_valid)) begin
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
      soft_q.delete();
      soft_granted = 1'b0;
      grant_wait = -1;
      soft_grant <= 1'b0;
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
        if (ctx_mem[drv_block].soft_en) soft_q.push_back(drv_block);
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
          // A block whose deadline falls between its bounds is checked at the count it reports
          if (exp_any[b]) begin
            int k;
            int n;
            k = budget_src[b];
            n = int'(dec_res.iters);
            if (n < 1 || n > bhist_len[k]) begin
              $error("block %0d: %0d iterations outside the %0d it can run", b, n, bhist_len[k]);
              errors++;
            end else begin
              exp_iters[b] = n;
              exp_crc[b] = bhist_crc[k][n-1];
              exp_hd[b] = bhist_hd[k][n-1];
              exp_stop[b] = (n < bhist_len[k]) && !bhist_pass[k][n-1];
            end
          end
          if (int'(dec_res.iters) != exp_iters[b] || int'(dec_res.crc_ok) != exp_crc[b]) begin
            $error("block %0d: iterations %0d crc_ok %0d, expected %0d %0d", b, dec_res.iters,
                   dec_res.crc_ok, exp_iters[b], exp_crc[b]);
            errors++;
          end
          if (dec_res.budget_stop != exp_stop[b]) begin
            $error("block %0d: budget-stop bit %0d, expected %0d", b, dec_res.budget_stop, exp_stop[b]);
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
            if (stopped[b] && cycle - stop_cycle[b] > max_tail) max_tail = cycle - stop_cycle[b];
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

    // Export unit: grant the waiting core after a random delay, then take every column
    if (!in_reset) begin
      if (soft_grant) begin
        if (!soft_req) begin
          $error("grant without a request");
          errors++;
        end
        soft_granted = 1'b1;
        next_issue_open = 1'b1;
        grant_cycle = cycle;
        drain_cols = 0;
        drain_block = int'(soft_ctx.cb_idx);
        if (soft_q.size() == 0 || soft_q[0] != drain_block) begin
          $error("drain of block %0d, not the oldest soft_en block", drain_block);
          errors++;
        end
      end
      soft_grant <= 1'b0;
      if (soft_req && !soft_grant && !soft_granted) begin
        if (grant_wait < 0) grant_wait = $urandom_range(soft_delay, 0);
        if (grant_wait == 0) soft_grant <= 1'b1;
        grant_wait--;
      end
      if (soft_col_valid) begin
        int k;
        k = drain_block - soft_base;
        if (!soft_granted || k < 0 || k >= num_soft) begin
          $error("drained column %0d without a granted soft_en block", soft_col_index);
          errors++;
        end else if (drain_cols >= soft_ncols[k] || int'(soft_col_index) != soft_col_exp[k][drain_cols]) begin
          $error("block %0d: drained column %0d where column %0d was due", drain_block, soft_col_index,
                 (drain_cols < soft_ncols[k]) ? soft_col_exp[k][drain_cols] : -1);
          errors++;
        end else begin
          if (soft_col_data !== soft_data_exp[k][drain_cols]) begin
            for (int l = 0; l < int'(Z_MAX); l++) begin
              if (soft_col_data[l*LLR_W+:LLR_W] !== soft_data_exp[k][drain_cols][l*LLR_W+:LLR_W]) begin
                $error("block %0d mode %0d column %0d lane %0d: soft value %0d, expected %0d", drain_block,
                       ctx_mem[drain_block].soft_mode, soft_col_index, l, $signed(
                                                                              soft_col_data[l*LLR_W+:LLR_W]),
                       $signed(soft_data_exp[k][drain_cols][l*LLR_W+:LLR_W]));
                break;
              end
            end
            errors++;
          end
          drain_cols++;
        end
        if (soft_granted && soft_col_last) begin
          longint span;
          span = cycle - grant_cycle;
          if (k >= 0 && k < num_soft) begin
            if (drain_cols != soft_ncols[k]) begin
              $error("block %0d: drain of %0d columns, expected %0d", drain_block, drain_cols, soft_ncols[k]);
              errors++;
            end
            if (span > longint'(soft_ncols[k] + int'(T_DRAIN_FIXED))) begin
              $error("block %0d: drain of %0d columns took %0d cycles, over the bound %0d", drain_block,
                     soft_ncols[k], span, soft_ncols[k] + int'(T_DRAIN_FIXED));
              errors++;
            end
            for (int z = 0; z < 3; z++) begin
              if (int'(ctx_mem[drain_block].zc) == drain_zc[z] && soft_ncols[k] > drain_n[z]) begin
                drain_n[z] = soft_ncols[k];
                drain_span[z] = span;
              end
            end
          end
          $display("block %0d: drained %0d columns in %0d cycles from the grant", drain_block, drain_cols,
                   span);
          soft_granted = 1'b0;
          if (soft_q.size() > 0) void'(soft_q.pop_front());
          drains++;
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

    // Iteration starts and decisions at the scheduler
    if (in_reset) begin
      decision_open = 1'b0;
    end else begin
      if (u_dut.iss_fire && u_dut.iss_iter_first && u_dut.iss_first &&
          (!DUAL_ISSUE || u_dut.iss_act[0])) begin
        int b;
        b = int'(u_dut.blk_ctx[u_dut.iss_tag].cb_idx);
        start_cycle[b].push_back(cycle);
        start_time[b].push_back(time_now);
        // Gap from the last circulant of the previous iteration of the block
        if (start_cycle[b].size() > 1) begin
          longint gap;
          gap = cycle - last_fire[b];
          if (ctx_mem[b].soft_en && ctx_mem[b].early_term) begin
            if (gap > wait_max) wait_max = gap;
            wait_sum += gap;
            waits++;
          end else if (gap > plain_gap_max) begin
            plain_gap_max = gap;
          end
        end
        if (decision_open && decision_block == b) begin
          if (cycle - decision_cycle > max_start_gap) max_start_gap = cycle - decision_cycle;
          decision_open = 1'b0;
        end
      end
      if (u_dut.u_sched.gen_layer_end && u_dut.u_sched.gen_last_r) begin
        int b;
        b = int'(u_dut.u_sched.blk_ctx[u_dut.u_sched.gen_tag_r].cb_idx);
        decision_open = !u_dut.u_sched.gen_blk_end;
        decision_cycle = cycle;
        decision_block = b;
        if (u_dut.u_sched.budget_stop) begin
          stopped[b] = 1'b1;
          stop_cycle[b] = cycle;
          stop_time[b] = time_now;
          budget_stops++;
        end
      end
    end
    time_now <= time_now + 1'b1;
    if (!in_reset && u_dut.iss_fire) begin
      int b;
      b = int'(u_dut.blk_ctx[u_dut.iss_tag].cb_idx);
      last_fire[b] = cycle;
      // First circulant of the block after a drain, against the grant and the drained columns
      if (next_issue_open && b != drain_block && drain_block >= soft_base) begin
        if (cycle - grant_cycle - longint'(soft_ncols[drain_block-soft_base]) < next_issue_min)
          next_issue_min = cycle - grant_cycle - longint'(soft_ncols[drain_block-soft_base]);
        next_issue_open = 1'b0;
      end
    end
    if (in_reset) next_issue_open = 1'b0;

    if (issue) issued++;
    if (issue && u_dut.iss_fire1) paired++;
    if (stall) stalled++;
    if (iter_done) iterations++;
  end

  // Sequence helpers
  task automatic send(input int b);
    if (b >= soft_base + num_soft) $fatal(1, "block %0d is not in the vectors", b);
    start_cycle[b].delete();
    start_time[b].delete();
    stopped[b] = 1'b0;
    send_q.push_back(b);
  endtask

  // Iteration bound of a block from the package tables of the build's schedule
  function automatic int t_iter(input ym_cb_ctx_t ctx, input logic [EXT_ROWS-1:0] active_ext);
    int sum;
    int last;
    int schedule;
    bit active [MAX_ROWS];
    sum = 0;
    last = 0;
    schedule = DUAL_ISSUE ? 1 : 0;
    for (int p = 0; p < int'(NUM_ROWS[ctx.bg2]); p++) begin
      int row;
      row = int'(LAYER_ROW[ctx.bg2][p]);
      active[p] = (row < int'(CORE_ROWS)) || active_ext[row-int'(CORE_ROWS)];
      if (active[p]) last = p;
    end
    for (int p = 0; p < int'(NUM_ROWS[ctx.bg2]); p++) begin
      int row;
      row = int'(LAYER_ROW[ctx.bg2][p]);
      if (!active[p]) continue;
      sum += int'(ROW_DEG[ctx.bg2][row]);
      if (p == 0) sum += int'(ITER_STALL_WRAP[schedule][ctx.bg2][LAYER_ROW[ctx.bg2][last]]);
      else if (active[p-1]) sum += int'(ITER_STALL_NEAR[schedule][ctx.bg2][row]);
      else sum += int'(ITER_STALL_FAR[schedule][ctx.bg2][row]);
    end
    // A soft_en block with early termination waits for each verdict
    if (ctx.soft_en && ctx.early_term) sum += int'(T_SOFT_WAIT);
    return sum;
  endfunction

  // Deadline slack of a decision taken with TIME t
  function automatic int slack(input int b, input logic [TIME_W-1:0] t);
    logic [TIME_W-1:0] value;
    value = ctx_mem[b].deadline - (t + TIME_W'(t_iter(ctx_mem[b], active_mem[b])) +
                                   TIME_W'(ctx_mem[b].soft_en ? T_TAIL_SOFT : T_TAIL) + TIME_W'(reserve));
    return $signed(value);
  endfunction

  function automatic int pre_run(input int b);
    return (ctx_mem[b].early_term && kfinal_mem[b]) ? int'(ctx_mem[b].pre_iter) : 0;
  endfunction

  // Compare the longest full iteration of a block with its bound T_iter
  task automatic check_bound(input int b, input string name, input bit ratio = 1'b1);
    int bound;
    longint longest;
    bound = t_iter(ctx_mem[b], active_mem[b]);
    longest = 0;
    for (int i = pre_run(b) + 1; i < start_cycle[b].size(); i++) begin
      if (start_cycle[b][i] - start_cycle[b][i-1] > longest)
        longest = start_cycle[b][i] - start_cycle[b][i-1];
    end
    $display("PERF %s: T_iter %0d cycles, longest full iteration %0d cycles, ratio %0.3f (limit %0.2f)",
             name, bound, longest, real'(bound) / real'(longest), BOUND_RATIO);
    if (ctx_mem[b].soft_en && ctx_mem[b].early_term) begin
      $display("PERF %s: longest full iteration %0d cycles over the plain T_iter (T_SOFT_WAIT %0d)", name,
               longest - longint'(bound - int'(T_SOFT_WAIT)), T_SOFT_WAIT);
    end
    if (longest == 0 || longint'(bound) < longest || (ratio && real'(bound) > BOUND_RATIO * real'(longest))) begin
      $error("%s: T_iter %0d outside 1.0 to %0.2f times the measured %0d cycles", name, bound, BOUND_RATIO,
             longest);
      errors++;
    end
  endtask

  // Offer budget block k under a fresh index. full_iters is the expected number of full
  // iterations, or -1 when any count between min_iter and max_iter may result.
  int budget_runs = 0;

  task automatic send_budget(input int k, input bit budget_en, input int min_iter, input int deadline,
                             input int full_iters, output int b);
    int n;
    if (budget_runs >= int'(MAX_BUDGET)) $fatal(1, "too many budget runs");
    b = num_blocks + budget_runs;
    budget_runs++;
    ctx_mem[b] = bctx_mem[k];
    ctx_mem[b].cb_idx = CB_IDX_W'(b);
    ctx_mem[b].budget_en = budget_en;
    ctx_mem[b].min_iter = MAX_ITER_W'(min_iter);
    ctx_mem[b].slot = SLOT_IDX_W'(k + 5);
    ctx_mem[b].deadline = time_now + TIME_W'(deadline);
    active_mem[b] = bactive_mem[k];
    kfinal_mem[b] = bkfinal_mem[k];
    ch_mem[b] = bch_mem[k];
    budget_src[b] = k;
    exp_any[b] = (full_iters < 0);
    exp_stop[b] = 1'b0;
    if (full_iters >= 0) begin
      n = pre_run(b) + full_iters;
      exp_iters[b] = n;
      exp_crc[b] = bhist_crc[k][n-1];
      exp_hd[b] = bhist_hd[k][n-1];
      exp_stop[b] = (n < bhist_len[k]) && !bhist_pass[k][n-1];
    end
    send(b);
  endtask

  // Check a budget block against the rule: every full iteration after min_iter started while
  // it fitted, a stop came only when it did not, and never before min_iter
  task automatic check_budget(input int b, input string name);
    int pre;
    int started;
    int bound;
    pre = pre_run(b);
    started = start_cycle[b].size();
    // The block is the last one the scheduler took, so its bound is under the current tag
    bound = int'(u_dut.u_sched.u_budget.t_iter_r[u_dut.u_sched.gen_tag_r]);
    if (bound != t_iter(ctx_mem[b], active_mem[b])) begin
      $error("%s: T_iter %0d, expected %0d", name, bound, t_iter(ctx_mem[b], active_mem[b]));
      errors++;
    end
    if (ctx_mem[b].budget_en && started < pre + int'(ctx_mem[b].min_iter)) begin
      $error("%s: %0d iterations, fewer than %0d pre-iterations and min_iter %0d", name, started, pre,
             ctx_mem[b].min_iter);
      errors++;
    end
    for (int it = pre + int'(ctx_mem[b].min_iter) + 1; it <= started; it++) begin
      if (ctx_mem[b].budget_en && slack(b, start_time[b][it-1] - TIME_W'(BUDGET_AGE)) < 0) begin
        $error("%s: iteration %0d started after the budget ran out", name, it);
        errors++;
      end
    end
    if (stopped[b] && (!ctx_mem[b].budget_en || slack(b, stop_time[b]) >= 0)) begin
      $error("%s: stopped while the next iteration fitted", name);
      errors++;
    end
    $display("%s: %0d iterations, %0s", name, started, stopped[b] ? "stopped by the budget" : "not stopped");
  endtask

  // Offer soft block k, with the iteration budget when its vectors ask for it
  task automatic send_soft(input int k);
    int b;
    b = soft_base + k;
    ctx_mem[b].budget_en = (soft_deadline[k] != 0);
    ctx_mem[b].min_iter = MAX_ITER_W'(soft_min_iter[k]);
    ctx_mem[b].slot = SLOT_IDX_W'(k);
    ctx_mem[b].deadline = time_now + ((soft_deadline[k] == 1) ? TIME_W'(32'h4000_0000) : -TIME_W'(1000));
    soft_sent++;
    send(b);
  endtask

  task automatic wait_idle(input longint limit);
    longint start;
    start = cycle;
    while (send_q.size() > 0 || drv_busy || expect_q.size() > 0 || soft_q.size() > 0 || busy) begin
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
    if (!$value$plusargs("budget=%s", path)) begin
      if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_dec";
      path = {path, "/budget.txt"};
    end
    load_history(path, 0, num_budget);
    if (num_budget < 4) $fatal(1, "the budget phase needs 4 budget blocks");
    if (!$value$plusargs("first_iter=%s", path)) begin
      if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_dec";
      path = {path, "/first_iter.txt"};
    end
    load_history(path, num_budget, num_first);
    if (num_first < 4) $fatal(1, "the first-iteration phase needs 4 blocks");
    if (!$value$plusargs("soft=%s", path)) begin
      if (!$value$plusargs("vec_dir=%s", path)) path = "build/unit/ym_dec";
      path = {path, "/soft.txt"};
    end
    soft_base = num_blocks + int'(MAX_BUDGET);
    load_soft(path);
    if (num_soft < 14) $fatal(1, "the soft-output phase needs the 14 soft_en blocks");
    if (!$value$plusargs("soft_delay=%d", soft_delay)) soft_delay = 30;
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
    check_bound(1, "bound, core rows and row 4");
    check_bound(2, "bound, every BG1 row active");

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

    // soft_en blocks one after another, then mixed with plain blocks in a random order
    $display("phase: soft-output drain");
    begin
      int order[$];
      int base_drains;
      base_results = results;
      base_drains = drains;
      for (int k = 0; k < num_soft; k++) if (soft_deadline[k] == 0) send_soft(k);
      wait_idle(limit);
      check_bound(soft_base + 1, "bound, soft_en every BG1 row with early termination", 1'b0);
      check_bound(soft_base + 3, "bound, soft_en BG2 with early termination", 1'b0);
      check_bound(soft_base + 10, "bound, soft_en core rows alone with early termination", 1'b0);
      for (int b = 0; b < num_blocks; b += 2) order.push_back(b);
      for (int k = 0; k < num_soft; k++) if (soft_deadline[k] == 0) order.push_back(soft_base + k);
      order.shuffle();
      foreach (order[i]) begin
        if (order[i] >= soft_base) send_soft(order[i] - soft_base);
        else send(order[i]);
      end
      wait_idle(limit);
      if (results - base_results != 22 + (num_blocks + 1) / 2 || drains - base_drains != 22) begin
        $error("soft phase: %0d results and %0d drains", results - base_results, drains - base_drains);
        errors++;
      end
    end

    // Soft reset in the middle of a drain, with a plain block waiting behind it
    $display("phase: soft reset in mid-drain");
    base_results = results;
    send_soft(1);
    send(3);
    while (!(soft_col_valid && drain_cols == 20)) @(posedge clk);
    soft_reset();
    send_soft(5);
    send(0);
    wait_idle(limit);
    if (results - base_results < 2) begin
      $error("blocks after the soft reset in mid-drain were lost");
      errors++;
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

    // Iteration budget, with the output unit idle so that the tail after a stop shows
    $display("phase: iteration budget");
    backpressure = 0;
    begin
      int b;
      int last_length;
      // A distant deadline runs to max_iter, and the bound holds in the high-rate case
      send_budget(0, 1'b1, 2, 32'h4000_0000, 6, b);
      wait_idle(limit);
      check_budget(b, "budget far, core rows and row 4");
      check_bound(b, "bound, budget block with core rows and row 4");
      last_length = int'(start_cycle[b][$] - start_cycle[b][$-1]);
      if (int'(iter_cycles) != last_length) begin
        $error("ITER_CYCLES %0d, last iteration %0d cycles", iter_cycles, last_length);
        errors++;
      end
      // A passed deadline stops after exactly min_iter full iterations
      send_budget(0, 1'b1, 2, -1000, 2, b);
      wait_idle(limit);
      check_budget(b, "budget past, core rows and row 4");
      // Without budget_en the same deadline changes nothing, and the bound holds with every row
      send_budget(1, 1'b0, 1, -1000, 4, b);
      wait_idle(limit);
      check_budget(b, "budget off, every row");
      check_bound(b, "bound, budget block with every BG1 row");
      send_budget(1, 1'b1, 1, -1000, 1, b);
      wait_idle(limit);
      check_budget(b, "budget past, every row");
      // Pre-iterations are never cut
      send_budget(2, 1'b1, 1, -1, 1, b);
      wait_idle(limit);
      check_budget(b, "budget past, pre-iterations");
      // min_iter equal to max_iter never stops
      send_budget(3, 1'b1, 5, -1000, 5, b);
      wait_idle(limit);
      check_budget(b, "budget past, min_iter equal to max_iter");
      // A deadline between the bounds, with a reserve
      reserve = RESV_W'(900);
      send_budget(0, 1'b1, 1, 3 * t_iter(bctx_mem[0], bactive_mem[0]) + int'(T_TAIL) + 900 + 40, -1, b);
      wait_idle(limit);
      check_budget(b, "budget between, core rows and row 4");
      send_budget(3, 1'b1, 2, 4 * t_iter(bctx_mem[3], bactive_mem[3]) + int'(T_TAIL) + 900 - 20, -1, b);
      wait_idle(limit);
      check_budget(b, "budget between, BG2");
      reserve = '0;
      // soft_en blocks under the budget, with the soft T_iter and tail
      for (int k = 0; k < num_soft; k++) begin
        if (soft_deadline[k] == 0) continue;
        send_soft(k);
        wait_idle(limit);
        check_budget(soft_base + k, $sformatf("budget soft_en block %0d", k));
      end
    end
    $display("PERF budget: %0d stops, tail from a stop to the last column %0d cycles (T_TAIL %0d)",
             budget_stops, max_tail, T_TAIL);
    $display("PERF budget: decision to the first issue of the next iteration at most %0d cycles",
             max_start_gap);
    if (budget_stops < 6 || max_tail + 2 > longint'(T_TAIL)) begin
      $error("budget: %0d stops, tail %0d cycles", budget_stops, max_tail);
      errors++;
    end
    backpressure = 20;

    // Blocks that end in their first iteration on a last layer of three circulants, each with
    // the next block already in the holding register: max_iter 1 in BG2 and in BG1, and a
    // budget stop after min_iter 1 with the deadline passed
    $display("phase: first-iteration ends with the next block waiting");
    begin
      int b;
      base_results = results;
      for (int round = 0; round < 2; round++) begin
        send_budget(num_budget, 1'b0, 1, 0, 1, b);
        send_budget(num_budget + 2, 1'b0, 1, 0, 1, b);
        send_budget(num_budget + 1, 1'b1, 1, -1000, 1, b);
        send_budget(num_budget + 3, 1'b0, 1, 0, 2, b);
      end
      wait_idle(20000);
      if (results - base_results != 8) begin
        $error("first-iteration phase: %0d of 8 blocks decoded", results - base_results);
        errors++;
      end
    end

    repeat (20) @(posedge clk);
    if (busy) begin
      $error("decoder still busy after the last block");
      errors++;
    end
    for (int z = 0; z < 3; z++) begin
      $display(
          "PERF soft drain at Zc %0d: %0d columns, %0d cycles from the grant to the last column (bound %0d)",
          drain_zc[z], drain_n[z], drain_span[z], drain_n[z] + int'(T_DRAIN_FIXED));
      if (drain_span[z] < 0) begin
        $error("no drain measured at Zc %0d", drain_zc[z]);
        errors++;
      end
    end
    $display("PERF soft verdict wait: %0d waits, at most %0d and on average %0.1f cycles", waits, wait_max,
             (waits > 0) ? real'(wait_sum) / real'(waits) : 0.0);
    $display(
        "PERF soft verdict wait: from an iteration's last circulant to the next one's first, plain blocks at most %0d",
        plain_gap_max);
    $display(
        "PERF soft drain: the next block issued at the earliest %0d cycles after the grant plus the drained columns",
        next_issue_min);
    if (waits == 0) begin
      $error("no verdict wait measured");
      errors++;
    end
    $display("%0d soft_en blocks sent, %0d drains checked", soft_sent, drains);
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
