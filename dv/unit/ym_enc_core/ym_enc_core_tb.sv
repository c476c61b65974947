// Encoder core unit testbench

module ym_enc_core_tb #(
  parameter int unsigned Z_MAX = 384
);
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;

  localparam int unsigned WORD_BITS = ENC_SEG_BITS;
  localparam longint WATCHDOG = 3_000_000;
  localparam longint TEST_TIMEOUT = 400_000;
  localparam int THROUGHPUT_BUDGET = 128;
  localparam int ALL_EXT_BUDGET = 352;

  // Code block with its information columns and expected codeword words
  class block_c;
    ym_enc_cb_t rec;
    int ncols;
    logic [Z_MAX-1:0] info[$];
    logic [WORD_BITS-1:0] words[$];
    longint accept_cycle;
    longint handover_cycle;
  endclass

  class test_c;
    string name;
    int gap_pct;
    int ready_pct;
    int hold_min;
    int hold_max;
    int read_gap_pct;
    int srst_block;
    int srst_first;
    int srst_last;
    bit srst_hold;
    block_c blocks[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_quiesce = 1'b0;
  logic srst_clear = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DUT ports
  logic info_we;
  logic info_side;
  logic [4:0] info_col;
  logic [Z_MAX-1:0] info_data;
  logic blk_valid;
  logic blk_ready;
  ym_enc_cb_t blk;
  logic blk_side;
  logic info_release;
  logic info_release_side;
  logic cw_valid;
  logic cw_ready;
  ym_enc_cb_t cw;
  logic cw_side;
  logic cw_release;
  logic cw_release_side;
  logic cw_rd_en;
  logic cw_rd_side;
  logic [7:0] cw_rd_word;
  logic [2*WORD_BITS-1:0] cw_rd_data;

  ym_enc_core #(
    .Z_MAX(Z_MAX)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_info_we(info_we),
    .i_info_side(info_side),
    .i_info_col(info_col),
    .i_info_data(info_data),
    .i_blk_valid(blk_valid),
    .o_blk_ready(blk_ready),
    .i_blk(blk),
    .i_blk_side(blk_side),
    .o_info_release(info_release),
    .o_info_release_side(info_release_side),
    .o_cw_valid(cw_valid),
    .i_cw_ready(cw_ready),
    .o_cw(cw),
    .o_cw_side(cw_side),
    .i_cw_release(cw_release),
    .i_cw_release_side(cw_release_side),
    .i_cw_rd_en(cw_rd_en),
    .i_cw_rd_side(cw_rd_side),
    .i_cw_rd_word(cw_rd_word),
    .o_cw_rd_data(cw_rd_data)
  );

  test_c tests[$];
  test_c cur;
  bit running = 1'b0;
  bit reset_done;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Read the vector file
  task automatic load(string path);
    int fd;
    string line;
    string kind;
    test_c t;
    block_c b;
    fd = open_vectors(path);
    while ($fgets(
        line, fd
    )) begin
      int n;
      if ($sscanf(line, "%s", kind) != 1) continue;
      case (kind)
        "T": begin
          int count;
          t = new();
          n = $sscanf(line, "T %s %d %d %d %d %d %d %d %d %d %d", t.name, count, t.gap_pct, t.ready_pct,
                      t.hold_min, t.hold_max, t.read_gap_pct, t.srst_block, t.srst_first, t.srst_last, t.srst_hold);
          if (n != 11) $fatal(1, "bad test line: %s", line);
          tests.push_back(t);
        end
        "B": begin
          int bg2, zc, ils, kprime, ncb, k0, e, qm;
          b = new();
          n = $sscanf(line, "B %d %d %d %d %d %d %d %d %d", bg2, zc, ils, kprime, ncb, k0, e, qm, b.ncols);
          if (n != 9) $fatal(1, "bad block line: %s", line);
          b.rec = '0;
          b.rec.tag = TAG_W'(t.blocks.size() + 1);
          b.rec.cb_idx = CB_IDX_W'(t.blocks.size());
          b.rec.num_cb = CB_IDX_W'(1);
          b.rec.cb_last = 1'b1;
          b.rec.bg2 = 1'(bg2);
          b.rec.zc = ZC_W'(zc);
          b.rec.ils = ILS_W'(ils);
          b.rec.kprime = KP_W'(kprime);
          b.rec.ncb = NCB_W'(ncb);
          b.rec.k0 = NCB_W'(k0);
          b.rec.e = E_W'(e);
          b.rec.qm = 4'(qm);
          t.blocks.push_back(b);
        end
        "I": begin
          int col;
          logic [Z_MAX-1:0] value;
          n = $sscanf(line, "I %d %h", col, value);
          if (n != 2 || col != b.info.size()) $fatal(1, "bad information line: %s", line);
          b.info.push_back(value);
        end
        "W": begin
          int word;
          logic [WORD_BITS-1:0] value;
          n = $sscanf(line, "W %d %h", word, value);
          if (n != 2 || word != b.words.size()) $fatal(1, "bad word line: %s", line);
          b.words.push_back(value);
        end
        "E": break;
        default: $fatal(1, "unknown vector line %s", line);
      endcase
    end
    $fclose(fd);
    $display("loaded %0d tests", tests.size());
  endtask

  // Information writer and block source, one block at a time into a free side
  typedef enum logic [1:0] {
    IN_IDLE,
    IN_WRITE,
    IN_OFFER
  } in_state_e;

  in_state_e in_state;
  int in_index;
  int restart_index = 0;
  int in_col;
  logic in_side;
  bit [1:0] info_free;
  block_c accepted_q[$];

  always @(posedge clk) begin
    info_we <= 1'b0;
    if (!rst_n || srst_clear || !running) begin
      in_state <= IN_IDLE;
      in_index = srst_clear ? restart_index : 0;
      info_free = 2'b11;
      blk_valid <= 1'b0;
    end else begin
      if (info_release) begin
        if (info_free[info_release_side])
          fail($sformatf("release of free information side %0d", info_release_side));
        info_free[info_release_side] = 1'b1;
      end
      case (in_state)
        IN_IDLE: begin
          // Keep the blocks after the reset block back until the reset in a test with srst_hold
          bit held;
          held = cur.srst_hold && in_index > cur.srst_block && !reset_done;
          if (!held && in_index < cur.blocks.size() && info_free != 2'b00 && !chance(cur.gap_pct)) begin
            in_side <= info_free[0] ? 1'b0 : 1'b1;
            in_col <= 0;
            in_state <= IN_WRITE;
          end
        end
        IN_WRITE: begin
          if (!chance(cur.gap_pct)) begin
            block_c b;
            b = cur.blocks[in_index];
            info_we <= 1'b1;
            info_side <= in_side;
            info_col <= 5'(in_col);
            info_data <= b.info[in_col];
            if (in_col == b.info.size() - 1) in_state <= IN_OFFER;
            in_col <= in_col + 1;
          end
        end
        IN_OFFER: begin
          if (blk_valid && blk_ready) begin
            block_c b;
            b = cur.blocks[in_index];
            b.accept_cycle = cycle;
            accepted_q.push_back(b);
            info_free[in_side] = 1'b0;
            in_index++;
            blk_valid <= 1'b0;
            in_state <= IN_IDLE;
          end else if (!blk_valid && !chance(cur.gap_pct)) begin
            blk_valid <= 1'b1;
            blk <= cur.blocks[in_index].rec;
            blk_side <= in_side;
          end
        end
        default: in_state <= IN_IDLE;
      endcase
    end
  end

  // Rate-matcher model: take a side, read every word, compare, release
  typedef enum logic [1:0] {
    RM_IDLE,
    RM_READ,
    RM_HOLD
  } rm_state_e;

  typedef struct {
    bit valid;
    block_c b;
    int word;
  } check_t;

  rm_state_e rm_state;
  block_c rm_block;
  logic rm_side;
  int rm_word;
  int rm_hold;
  int handed;
  check_t check[ENC_CW_RD_LAT+1];
  check_t due;
  int col_count[2];

  always @(posedge clk) begin
    cw_release <= 1'b0;
    cw_rd_en <= 1'b0;
    if (!rst_n || srst_clear || !running) begin
      rm_state <= RM_IDLE;
      cw_ready <= 1'b0;
      handed = 0;
      accepted_q.delete();
      foreach (check[k]) check[k].valid = 1'b0;
      col_count = '{0, 0};
    end else begin
      // Compare read data ENC_CW_RD_LAT cycles after its request, seen one edge later
      due = check[ENC_CW_RD_LAT];
      if (due.valid) begin
        block_c b;
        logic [WORD_BITS-1:0] low;
        logic [WORD_BITS-1:0] high;
        b = due.b;
        low = cw_rd_data[WORD_BITS-1:0];
        high = cw_rd_data[2*WORD_BITS-1:WORD_BITS];
        if (low !== b.words[due.word]) begin
          fail($sformatf(
               "%s block %0d word %0d: %h, expected %h",
               cur.name,
               b.rec.cb_idx,
               due.word,
               low,
               b.words[due.word]
               ));
        end
        if (due.word + 1 < b.words.size() && high !== b.words[due.word+1]) begin
          fail($sformatf(
               "%s block %0d word %0d (high half): %h, expected %h",
               cur.name,
               b.rec.cb_idx,
               due.word + 1,
               high,
               b.words[due.word+1]
               ));
        end
      end
      for (int k = ENC_CW_RD_LAT; k > 0; k--) check[k] = check[k-1];
      check[0].valid = 1'b0;

      // Columns written per side
      if (u_dut.col_valid) col_count[u_dut.col_side]++;

      case (rm_state)
        RM_IDLE: begin
          if (cw_valid && cw_ready) begin
            if (accepted_q.size() == 0) begin
              fail("codeword side handed over with no block accepted");
            end else begin
              rm_block = accepted_q.pop_front();
              rm_block.handover_cycle = cycle;
              if (cw !== rm_block.rec)
                fail($sformatf("%s block %0d: record handed over differs", cur.name, rm_block.rec.cb_idx));
              if (col_count[cw_side] != rm_block.ncols) begin
                fail($sformatf(
                     "%s block %0d: %0d columns written, expected %0d",
                     cur.name,
                     rm_block.rec.cb_idx,
                     col_count[cw_side],
                     rm_block.ncols
                     ));
              end
              col_count[cw_side] = 0;
              rm_side <= cw_side;
              rm_word <= 0;
              rm_state <= RM_READ;
              handed++;
            end
            cw_ready <= 1'b0;
          end else begin
            cw_ready <= chance(cur.ready_pct);
          end
        end
        RM_READ: begin
          if (!chance(cur.read_gap_pct)) begin
            cw_rd_en <= 1'b1;
            cw_rd_side <= rm_side;
            cw_rd_word <= 8'(rm_word);
            check[0].valid = 1'b1;
            check[0].b = rm_block;
            check[0].word = rm_word;
            // Step by one word now and then, so that pairs start in every bank, except in the
            // timed tests
            if (rm_word + 2 >= rm_block.words.size()) begin
              rm_hold <= 3 + cur.hold_min + $urandom_range(cur.hold_max);
              rm_state <= RM_HOLD;
            end
            rm_word <= rm_word + ((cur.read_gap_pct > 0 && chance(25)) ? 1 : 2);
          end
        end
        RM_HOLD: begin
          if (rm_hold == 0) begin
            cw_release <= 1'b1;
            cw_release_side <= rm_side;
            rm_state <= RM_IDLE;
          end
          rm_hold <= rm_hold - 1;
        end
        default: rm_state <= RM_IDLE;
      endcase
    end
  end

  // Cycles per block between handovers of a back-to-back test
  function automatic int period(test_c t);
    int n;
    n = t.blocks.size();
    return int'((t.blocks[n-1].handover_cycle - t.blocks[1].handover_cycle) / (n - 2));
  endfunction

  // Run the blocks of a test once, with a soft reset the given number of cycles after the
  // acceptance of the test's reset block, or without one for a negative delay
  task automatic run_pass(test_c t, int srst_delay);
    longint start;
    cur = t;
    start = cycle;
    reset_done = 1'b0;
    @(posedge clk);
    running <= 1'b1;
    $display("test %s: %0d blocks", t.name, t.blocks.size());
    while (handed < t.blocks.size() - (reset_done ? t.srst_block + 1 : 0)) begin
      @(posedge clk);
      if (cycle - start > TEST_TIMEOUT)
        $fatal(1, "test %s timed out with %0d blocks handed over", t.name, handed);

      // Soft reset in mid-encode of a block, then the next block from the first cycle after it
      if (srst_delay >= 0 && !reset_done && in_index > t.srst_block &&
          cycle - t.blocks[t.srst_block].accept_cycle == srst_delay) begin
        $display("test %s: soft reset at cycle %0d, %0d cycles after acceptance, with %0d blocks handed over",
                 t.name, cycle, srst_delay, handed);
        restart_index = t.srst_block + 1;
        srst_quiesce <= 1'b1;
        repeat (4) @(posedge clk);
        srst_clear <= 1'b1;
        @(posedge clk);
        srst_clear <= 1'b0;
        srst_quiesce <= 1'b0;
        reset_done = 1'b1;
      end
    end

    // Let the last release land before the next test
    wait (rm_state == RM_IDLE);
    repeat (8) @(posedge clk);
    running <= 1'b0;
    @(posedge clk);
    $display("test %s: done in %0d cycles", t.name, cycle - start);
    if (t.name inside {"throughput", "throughput_rm80", "all_ext"}) begin
      int cycles;
      int budget;
      cycles = period(t);
      budget = (t.name == "all_ext") ? ALL_EXT_BUDGET : THROUGHPUT_BUDGET;
      $display(
          "test %s: %0d cycles per block between handovers (budget %0d), first block %0d cycles from acceptance",
          t.name, cycles, budget, t.blocks[0].handover_cycle - t.blocks[0].accept_cycle);
      if (cycles > budget) fail($sformatf("%s: %0d cycles per block, budget %0d", t.name, cycles, budget));
    end
  endtask

  // Repeat a test with a soft reset for each delay of its range
  task automatic run_test(test_c t);
    if (t.srst_block < 0) begin
      run_pass(t, -1);
    end else begin
      for (int delay = t.srst_first; delay <= t.srst_last; delay++) run_pass(t, delay);
    end
  endtask

  initial begin
    string vec_dir;
    if (!$value$plusargs("vec_dir=%s", vec_dir)) vec_dir = ".";
    load({vec_dir, "/ym_enc_core_vectors.txt"});
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    foreach (tests[k]) run_test(tests[k]);
    if (errors == 0) $display("PASS ym_enc_core");
    else $display("FAIL ym_enc_core: %0d errors", errors);
    $finish;
  end

endmodule
