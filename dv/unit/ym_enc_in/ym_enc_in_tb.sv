// Encoder payload input unit testbench

module ym_enc_in_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned MAX_OUT = ENC_PAYLOAD_BURSTS;
  localparam int unsigned BLOCK_BUDGET = 128;
  localparam longint WATCHDOG = 5_000_000;
  localparam longint TEST_TIMEOUT = 400_000;

  // Transport block with its memory image and expected columns
  class job_c;
    int tag;
    longint addr;
    int a;
    int c;
    int kprime;
    int zc;
    int bg2;
    int crc24;
    int beats;
    int ncols;
    bit exp_err;
    int err_burst[$];
    int err_beat[$];
    logic [AXI_DATA_W-1:0] mem[];
    logic [Z_MAX-1:0] cols[$];
    bit accepted;
    bit cut;
    bit done_seen;
    int blocks_seen;
    int bursts_seen;
    longint last_beat_cycle;
  endclass

  class test_c;
    string name;
    int ar_pct;
    int r_pct;
    int lat_min;
    int lat_max;
    int cb_pct;
    int blk_pct;
    int hold_min;
    int hold_max;
    int srst_beats;
    int rst_beats;
    job_c jobs[$];
  endclass

  // Burst accepted by the slave, waiting for its data
  class burst_c;
    job_c job;
    int first;
    int len;
    int err_beat;
    longint due;
    int sent;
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
  logic axi_idle;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb_rec;
  logic arvalid;
  logic arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic rvalid;
  logic rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic cb_valid;
  logic cb_ready;
  ym_enc_cb_t cb_rec;
  logic info_we;
  logic info_side;
  logic [4:0] info_col;
  logic [Z_MAX-1:0] info_data;
  logic blk_valid;
  logic blk_ready;
  ym_enc_cb_t blk;
  logic blk_side;
  logic release_valid;
  logic release_side;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;

  ym_enc_in #(
    .Z_MAX(Z_MAX)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_tb_valid(tb_valid),
    .o_tb_ready(tb_ready),
    .i_tb(tb_rec),
    .o_arvalid(arvalid),
    .i_arready(arready),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .i_rvalid(rvalid),
    .o_rready(rready),
    .i_rdata(rdata),
    .i_rresp(rresp),
    .i_rlast(rlast),
    .i_cb_valid(cb_valid),
    .o_cb_ready(cb_ready),
    .i_cb(cb_rec),
    .o_info_we(info_we),
    .o_info_side(info_side),
    .o_info_col(info_col),
    .o_info_data(info_data),
    .o_blk_valid(blk_valid),
    .i_blk_ready(blk_ready),
    .o_blk(blk),
    .o_blk_side(blk_side),
    .i_info_release(release_valid),
    .i_info_release_side(release_side),
    .o_done_valid(done_valid),
    .i_done_ready(done_ready),
    .o_done(done)
  );

  test_c tests[$];
  test_c cur;
  bit running;

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Read the vector file
  task automatic load_vectors(input string path);
    int fd;
    string kind;
    int n;
    test_c t;
    job_c j;
    int beat;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "T": begin
          t = new();
          n = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d %d", t.name, t.ar_pct, t.r_pct, t.lat_min,
                      t.lat_max, t.cb_pct, t.blk_pct, t.hold_min, t.hold_max, t.srst_beats, t.rst_beats);
          check_fields(n, 11, "test");
        end
        "J": begin
          int nerr;
          j = new();
          n = $fscanf(fd, "%d %h %d %d %d %d %d %d %d %d %d", j.tag, j.addr, j.a, j.c, j.kprime, j.zc, j.bg2,
                      j.crc24, j.beats, j.exp_err, nerr);
          check_fields(n, 11, "job");
          j.ncols = j.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS;
          for (int k = 0; k < nerr; k++) begin
            int burst_index;
            int beat_index;
            n = $fscanf(fd, "%s %d %d", kind, burst_index, beat_index);
            check_line(n, 3, kind, "X", "error");
            j.err_burst.push_back(burst_index);
            j.err_beat.push_back(beat_index);
          end
          j.mem = new[j.beats];
          for (beat = 0; beat < j.beats; beat++) begin
            logic [AXI_DATA_W-1:0] line;
            n = $fscanf(fd, "%s %h", kind, line);
            check_line(n, 2, kind, "M", "memory");
            j.mem[beat] = line;
          end
          for (int k = 0; k < j.c * j.ncols; k++) begin
            logic [Z_MAX-1:0] col;
            n = $fscanf(fd, "%s %h", kind, col);
            check_line(n, 2, kind, "K", "column");
            j.cols.push_back(col);
          end
          t.jobs.push_back(j);
        end
        "E": tests.push_back(t);
        default: unknown_record(kind);
      endcase
    end
    $fclose(fd);
  endtask

  // Reset events: the drivers see them at the edge that ends the clear or the reset
  logic resetting;
  logic after_reset;
  longint reset_cycle;

  assign resetting = !rst_n || srst_clear;

  always @(posedge clk) begin
    after_reset <= resetting;
  end

  // A job still running when a reset hits is cut and expects nothing more
  function automatic bit job_open(job_c j);
    return !j.cut && !(j.done_seen && j.blocks_seen == j.c);
  endfunction

  // Mark the cut jobs between the edges of the first reset cycle, after every handshake
  // before the reset is counted and before any driver reacts to it
  job_c ar_jobs[$];
  int ar_left;
  bit cut_marked;

  always @(negedge clk) begin
    if (running && resetting && !cut_marked) begin
      foreach (cur.jobs[k]) begin
        if (cur.jobs[k].accepted && job_open(cur.jobs[k])) cur.jobs[k].cut = 1'b1;
      end
      ar_jobs.delete();
      ar_left = 0;
      cut_marked = 1'b1;
    end else if (!resetting) begin
      cut_marked = 1'b0;
    end
  end

  // Transport-block records in order
  int rec_next;

  task automatic present_record(int idx);
    job_c jj;
    jj = cur.jobs[idx];
    tb_valid <= 1'b1;
    tb_rec <= '0;
    tb_rec.job.tag <= TAG_W'(jj.tag);
    tb_rec.job.harq_addr <= 64'(jj.addr);
    tb_rec.job.tbs <= TBS_W'(jj.a);
    tb_rec.job.bg2 <= jj.bg2[0];
    tb_rec.job.qm <= 4'd2;
    tb_rec.job.nl <= 3'd1;
    tb_rec.num_cb <= CB_IDX_W'(jj.c);
    tb_rec.kprime <= KP_W'(jj.kprime);
    tb_rec.zc <= ZC_W'(jj.zc);
    tb_rec.tb_crc24 <= jj.crc24[0];
  endtask

  job_c blk_q[$];
  job_c done_q[$];

  always @(posedge clk) begin
    if (!running) begin
      tb_valid <= 1'b0;
    end else if (resetting) begin
      tb_valid <= 1'b0;
      while (rec_next < cur.jobs.size() && cur.jobs[rec_next].accepted) rec_next++;
      if (rec_next < cur.jobs.size()) present_record(rec_next);
    end else begin
      int idx;
      idx = rec_next;
      if (tb_valid && tb_ready) begin
        cur.jobs[rec_next].accepted = 1'b1;
        ar_jobs.push_back(cur.jobs[rec_next]);
        blk_q.push_back(cur.jobs[rec_next]);
        done_q.push_back(cur.jobs[rec_next]);
        tb_valid <= 1'b0;
        rec_next++;
        idx++;
      end
      if ((!tb_valid || tb_ready) && idx < cur.jobs.size() && !srst_quiesce && (after_reset || chance(
              70
          ))) begin
        present_record(idx);
      end
    end
  end

  // An access in the first cycle after each reset ends
  int first_takes;

  always @(posedge clk) begin
    if (running && rst_n && after_reset && !srst_clear && tb_valid) begin
      if (tb_ready) first_takes++;
      else fail("record not taken in the first cycle after a reset");
    end
  end

  // Block contexts in order, those of cut jobs dropped
  int cb_job;
  int cb_blk;

  task automatic present_cb();
    job_c jj;
    jj = cur.jobs[cb_job];
    cb_valid <= 1'b1;
    cb_rec <= '0;
    cb_rec.tag <= TAG_W'(jj.tag);
    cb_rec.cb_idx <= CB_IDX_W'(cb_blk);
    cb_rec.num_cb <= CB_IDX_W'(jj.c);
    cb_rec.cb_last <= (cb_blk == jj.c - 1);
    cb_rec.bg2 <= jj.bg2[0];
    cb_rec.zc <= ZC_W'(jj.zc);
    cb_rec.kprime <= KP_W'(jj.kprime);
    cb_rec.ncb <= NCB_W'((jj.bg2 ? 50 : 66) * jj.zc);
    cb_rec.e <= E_W'(1000 + cb_blk);
    cb_rec.qm <= 4'd2;
    cb_rec.tb_crc24 <= jj.crc24[0];
  endtask

  always @(posedge clk) begin
    if (!running) begin
      cb_valid <= 1'b0;
    end else if (resetting) begin
      cb_valid <= 1'b0;
      while (cb_job < cur.jobs.size() && !job_open(cur.jobs[cb_job])) cb_job++;
      cb_blk = 0;
    end else begin
      if (cb_valid && cb_ready) begin
        cb_valid <= 1'b0;
        cb_blk++;
        if (cb_blk == cur.jobs[cb_job].c) begin
          cb_job++;
          cb_blk = 0;
        end
      end
      if ((!cb_valid || cb_ready) && cb_job < cur.jobs.size() && chance(cur.cb_pct)) present_cb();
    end
  end

  // AXI read slave: whole bursts in order with random latency, error responses as listed
  burst_c r_q[$];
  longint ar_addr;
  int outstanding;
  int r_beats;
  logic ar_rand;
  logic arvalid_prev;
  logic quiesce_prev;

  assign arready = ar_rand && !srst_quiesce;

  always @(posedge clk) begin
    arvalid_prev <= arvalid && rst_n;
    quiesce_prev <= srst_quiesce;
    if (!rst_n || !running) begin
      ar_rand <= 1'b0;
      rvalid <= 1'b0;
      if (!rst_n) begin
        r_q.delete();
        outstanding = 0;
      end
    end else begin
      // A request may still rise in the first quiesce cycle, from the cycle before it
      if (quiesce_prev && arvalid && !arvalid_prev) fail("new burst requested during the soft reset");

      // Address channel
      if (arvalid && arready) begin
        burst_c br;
        job_c jj;
        int expect_len;
        if (ar_jobs.size() == 0) begin
          fail($sformatf("burst %h without a job", araddr));
        end else begin
          jj = ar_jobs[0];
          if (ar_left == 0) begin
            ar_addr = jj.addr;
            ar_left = jj.beats;
          end
          expect_len = 16 - int'(ar_addr[9:6]);
          if (expect_len > ar_left) expect_len = ar_left;
          if (longint'(araddr) != ar_addr || int'(arlen) + 1 != expect_len) begin
            fail($sformatf(
                 "burst %h len %0d, expected %h len %0d (tag %0d)",
                 araddr,
                 int'(arlen) + 1,
                 ar_addr,
                 expect_len,
                 jj.tag
                 ));
          end
          br = new();
          br.job = jj;
          br.first = int'((ar_addr - jj.addr) >> 6);
          br.len = expect_len;
          br.err_beat = -1;
          foreach (jj.err_burst[k]) if (jj.err_burst[k] == jj.bursts_seen) br.err_beat = jj.err_beat[k];
          br.due = cycle + $urandom_range(cur.lat_max, cur.lat_min);
          br.sent = 0;
          jj.bursts_seen++;
          r_q.push_back(br);
          outstanding++;
          if (outstanding > MAX_OUT) fail($sformatf("%0d bursts outstanding", outstanding));
          ar_addr += 64 * expect_len;
          ar_left -= expect_len;
          if (ar_left == 0) void'(ar_jobs.pop_front());
        end
      end
      ar_rand <= chance(cur.ar_pct);

      // Data channel; the DUT must take every beat of an outstanding burst at once
      if (rvalid) begin
        if (!rready) fail("read data not taken");
        r_beats++;
      end
      rvalid <= 1'b0;
      if (r_q.size() != 0 && r_q[0].due <= cycle && chance(cur.r_pct)) begin
        burst_c br;
        int beat;
        br = r_q[0];
        beat = br.first + br.sent;
        rvalid <= 1'b1;
        rlast <= (br.sent == br.len - 1);
        if (br.sent == br.err_beat) begin
          rdata <= {16{$urandom}};
          rresp <= AXI_RESP_SLVERR;
        end else begin
          rdata <= br.job.mem[beat];
          rresp <= AXI_RESP_OKAY;
        end
        br.sent++;
        if (beat == br.job.beats - 1) br.job.last_beat_cycle = cycle + 1;
        if (br.sent == br.len) begin
          void'(r_q.pop_front());
          outstanding--;
        end
      end
    end
  end

  // Information buffer model and core: take a complete side, check it, release it later
  logic [Z_MAX-1:0] info_mem[2][BG1_INFO_COLS];
  int info_count[2][BG1_INFO_COLS];
  bit held[2];
  longint rel_due[$];
  bit rel_side[$];
  int blk_idx;
  longint blk_cycles[$];

  task automatic clear_side(int s);
    for (int c = 0; c < int'(BG1_INFO_COLS); c++) info_count[s][c] = 0;
  endtask

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (!running || resetting) begin
      blk_ready <= 1'b0;
      rel_due.delete();
      rel_side.delete();
      held[0] = 1'b0;
      held[1] = 1'b0;
      clear_side(0);
      clear_side(1);
    end else begin
      if (info_we) begin
        if (held[info_side])
          fail($sformatf("column %0d written to side %0d held by the core", info_col, info_side));
        info_mem[info_side][info_col] = info_data;
        info_count[info_side][info_col]++;
      end

      if (blk_valid && blk_ready) begin
        job_c jj;
        int r;
        while (blk_q.size() != 0 && blk_q[0].cut) begin
          void'(blk_q.pop_front());
          blk_idx = 0;
        end
        if (blk_q.size() == 0) begin
          fail($sformatf("block %0d of tag %0d without a job", blk.cb_idx, blk.tag));
        end else begin
          int bad;
          jj = blk_q[0];
          r = blk_idx;
          if (int'(blk.tag) != jj.tag || int'(blk.cb_idx) != r || blk.cb_last != (r == jj.c - 1)
              || int'(blk.zc) != jj.zc || blk.e != E_W'(1000 + r)) begin
            fail($sformatf(
                 "block tag %0d index %0d, expected tag %0d index %0d", blk.tag, blk.cb_idx, jj.tag, r));
          end
          bad = 0;
          for (int c = 0; c < int'(BG1_INFO_COLS); c++) begin
            if (c < jj.ncols) begin
              if (info_count[blk_side][c] != 1) begin
                fail($sformatf(
                     "tag %0d block %0d column %0d written %0d times", jj.tag, r, c, info_count[blk_side][c]
                     ));
              end else if (info_mem[blk_side][c] !== jj.cols[r*jj.ncols+c]) begin
                if (bad < 3) begin
                  fail($sformatf(
                       "tag %0d block %0d column %0d is\n  %h, expected\n  %h",
                       jj.tag,
                       r,
                       c,
                       info_mem[blk_side][c],
                       jj.cols[r*jj.ncols+c]
                       ));
                end
                bad++;
              end
            end else if (info_count[blk_side][c] != 0) begin
              fail($sformatf("tag %0d block %0d writes column %0d past the graph", jj.tag, r, c));
            end
          end
          if (bad != 0) $display("tag %0d block %0d: %0d of %0d columns wrong", jj.tag, r, bad, jj.ncols);
          jj.blocks_seen++;
          blk_idx++;
          if (blk_idx == jj.c) begin
            void'(blk_q.pop_front());
            blk_idx = 0;
          end
        end
        blk_cycles.push_back(cycle);
        clear_side(blk_side);
        held[blk_side] = 1'b1;
        rel_due.push_back(cycle + $urandom_range(cur.hold_max, cur.hold_min));
        rel_side.push_back(blk_side);
      end
      blk_ready <= chance(cur.blk_pct);

      if (rel_due.size() != 0 && rel_due[0] <= cycle) begin
        release_valid <= 1'b1;
        release_side <= rel_side[0];
        held[rel_side[0]] = 1'b0;
        void'(rel_due.pop_front());
        void'(rel_side.pop_front());
      end
    end
  end

  // Outcomes in order, each after the last beat of its transport block

  always @(posedge clk) begin
    if (!running || resetting) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        while (done_q.size() != 0 && done_q[0].cut) void'(done_q.pop_front());
        if (done_q.size() == 0) begin
          fail($sformatf("outcome of tag %0d without a job", done.tag));
        end else begin
          job_c jj;
          jj = done_q.pop_front();
          if (int'(done.tag) != jj.tag) fail($sformatf("outcome tag %0d, expected %0d", done.tag, jj.tag));
          if (done.err != jj.exp_err)
            fail($sformatf("tag %0d err %0d, expected %0d", jj.tag, done.err, jj.exp_err));
          if (done.tb_crc_ok) fail($sformatf("tag %0d outcome with tb_crc_ok", jj.tag));
          if (jj.last_beat_cycle == 0 || jj.last_beat_cycle > cycle)
            fail($sformatf("tag %0d outcome before its last beat", jj.tag));
          jj.done_seen = 1'b1;
        end
      end
      done_ready <= chance(70);
    end
  end

  // Nothing valid or ready while in reset
  always @(posedge clk) begin
    if (!rst_n && !after_reset) begin
      // first reset cycle: registered outputs may still show the old state
    end else if (!rst_n) begin
      if (arvalid || info_we || blk_valid || done_valid || tb_ready || cb_ready || rready)
        fail("a valid or ready output is high in reset");
    end
    if (srst_clear && (tb_ready || cb_ready || rready)) fail("a port takes a transfer in the clear cycle");
  end

  // Soft reset: quiesce, wait for the bursts, clear for one cycle
  task automatic soft_reset();
    @(posedge clk);
    srst_quiesce <= 1'b1;
    repeat (2) @(posedge clk);
    while (!axi_idle) @(posedge clk);
    srst_clear <= 1'b1;
    @(posedge clk);
    srst_clear <= 1'b0;
    srst_quiesce <= 1'b0;
    reset_cycle = cycle;
  endtask

  task automatic hard_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    reset_cycle = cycle;
  endtask

  task automatic run_test(test_c t);
    longint start;
    int cut;
    cur = t;
    rec_next = 0;
    cb_job = 0;
    cb_blk = 0;
    blk_idx = 0;
    ar_left = 0;
    r_beats = 0;
    first_takes = 0;
    ar_jobs.delete();
    blk_q.delete();
    done_q.delete();
    blk_cycles.delete();
    $display("test %s: %0d transport blocks", t.name, t.jobs.size());
    start = cycle;
    running = 1'b1;

    if (t.srst_beats >= 0 || t.rst_beats >= 0) begin
      while (r_beats < ((t.srst_beats >= 0) ? t.srst_beats : t.rst_beats)) @(posedge clk);
      if (t.srst_beats >= 0) soft_reset();
      else hard_reset();
      cut = 0;
      foreach (t.jobs[k]) if (t.jobs[k].cut) cut++;
      $display("test %s: %s reset at cycle %0d after %0d beats, %0d transport blocks cut", t.name,
               (t.srst_beats >= 0) ? "soft" : "hard", cycle, r_beats, cut);
      if (cut == 0) fail("the reset cut no transport block");
    end

    forever begin
      bit open;
      open = 1'b0;
      foreach (t.jobs[k]) if (job_open(t.jobs[k])) open = 1'b1;
      if (!open) break;
      @(posedge clk);
      if (cycle - start > TEST_TIMEOUT) begin
        $fatal(1, "test %s: no progress after %0d cycles", t.name, TEST_TIMEOUT);
      end
    end
    repeat (20) @(posedge clk);
    running = 1'b0;
    if (blk_valid || done_valid || r_q.size() != 0) fail("output or read left at the end of the test");
    $display("test %s: %0d cycles, %0d read beats", t.name, cycle - start, r_beats);
    if ((t.srst_beats >= 0 || t.rst_beats >= 0) && first_takes != 1) begin
      fail($sformatf("%0d records taken in the first cycle after the reset, expected 1", first_takes));
    end

    if (t.name.substr(0, 9) == "throughput") begin
      longint per_block;
      per_block = (blk_cycles[blk_cycles.size()-1] - blk_cycles[0]) / (blk_cycles.size() - 1);
      $display("test %s: %0d cycles per code block (BG1, Zc 384, 8 blocks per transport block, latency %0d)",
               t.name, per_block, t.lat_max);
      if (per_block > BLOCK_BUDGET)
        fail($sformatf("%0d cycles per block exceed %0d", per_block, BLOCK_BUDGET));
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/unit/ym_enc_in";
    load_vectors({dir, "/ym_enc_in_vectors.txt"});
    $display("loaded %0d tests", tests.size());
    running = 1'b0;
    tb_rec = '0;
    cb_rec = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    release_side = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    foreach (tests[k]) run_test(tests[k]);
    if (errors == 0) $display("PASS ym_enc_in");
    else $display("FAIL ym_enc_in: %0d errors", errors);
    $finish;
  end

endmodule
