// Soft-output export unit testbench

module ym_soft_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;
  import ym_unit_mem_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned DEC_CORES = 2;
  localparam int unsigned CORE_W = 1;
  localparam int unsigned GRANT_TO_COLUMN = 2;
  localparam longint WATCHDOG = 3_000_000;
  localparam longint TEST_TIMEOUT = 200_000;

  // Transport block with its expected soft stream
  class job_c;
    int tag;
    longint addr;
    int g;
    int qm;
    int num_cb;
    bit cut;
    bit after_reset;
    bit exp_err;
    bit done_seen;
    longint done_cycle;
    byte unsigned exp_bytes[];
  endclass

  // Code block in dispatch order, plain or with a drain
  class blk_c;
    int core;
    bit is_soft;
    int job;
    ym_cb_ctx_t ctx;
    int col_index[$];
    logic [Z_MAX*LLR_W-1:0] col_data[$];
    longint grant_cycle;
    longint perf_cycle;
  endclass

  class test_c;
    string name;
    int aw_pct;
    int w_pct;
    int b_lat;
    int gap_pct;
    int err_burst;
    int srst_beats;
    int done_pct;
    int dec_max;
    job_c jobs[$];
    blk_c blocks[$];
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
  logic order_push;
  logic [CORE_W-1:0] order_core;
  logic order_soft;
  logic soft_full;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb_rec;
  logic [DEC_CORES-1:0] soft_req;
  ym_cb_ctx_t soft_ctx [DEC_CORES];
  logic [DEC_CORES-1:0] soft_grant;
  logic [DEC_CORES-1:0] col_valid;
  logic [Z_MAX*LLR_W-1:0] col_data [DEC_CORES];
  logic [COL_W-1:0] col_index [DEC_CORES];
  logic [DEC_CORES-1:0] col_last;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;
  logic perf_block;
  logic awvalid;
  logic awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;

  ym_soft #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_order_push(order_push),
    .i_order_core(order_core),
    .i_order_soft(order_soft),
    .o_soft_full(soft_full),
    .i_tb_soft_valid(tb_valid),
    .o_tb_soft_ready(tb_ready),
    .i_tb_soft(tb_rec),
    .i_soft_req(soft_req),
    .i_soft_ctx(soft_ctx),
    .o_soft_grant(soft_grant),
    .i_soft_col_valid(col_valid),
    .i_soft_col_data(col_data),
    .i_soft_col_index(col_index),
    .i_soft_col_last(col_last),
    .o_soft_done_valid(done_valid),
    .i_soft_done_ready(done_ready),
    .o_soft_done(done),
    .o_perf_soft_block(perf_block),
    .o_soft_awvalid(awvalid),
    .i_soft_awready(awready),
    .o_soft_awaddr(awaddr),
    .o_soft_awlen(awlen),
    .o_soft_wvalid(wvalid),
    .i_soft_wready(wready),
    .o_soft_wdata(wdata),
    .o_soft_wstrb(wstrb),
    .o_soft_wlast(wlast),
    .i_soft_bvalid(bvalid),
    .o_soft_bready(bready),
    .i_soft_bresp(bresp)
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
    blk_c b;
    int beat;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "T": begin
          t = new();
          n = $fscanf(fd, "%s %d %d %d %d %d %d %d %d", t.name, t.aw_pct, t.w_pct, t.b_lat, t.gap_pct,
                      t.err_burst, t.srst_beats, t.done_pct, t.dec_max);
          check_fields(n, 9, "test");
        end
        "J": begin
          j = new();
          n = $fscanf(fd, "%d %h %d %d %d %d", j.tag, j.addr, j.g, j.qm, j.num_cb, j.cut);
          check_fields(n, 6, "job");
          j.exp_bytes = new[(j.g + 63) / 64 * 64];
          j.after_reset = (t.srst_beats >= 0) && !j.cut;
          beat = 0;
          t.jobs.push_back(j);
        end
        "X": begin
          logic [AXI_DATA_W-1:0] line;
          n = $fscanf(fd, "%h", line);
          put_beat(j.exp_bytes, beat, line);
          beat++;
        end
        "B": begin
          int f[12];
          b = new();
          n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %d %d %d", f[0], f[1], f[2], f[3], f[4], f[5],
                      f[6], f[7], f[8], f[9], f[10], f[11]);
          check_fields(n, 12, "block");
          b.core = f[0];
          b.is_soft = f[1][0];
          b.ctx = '0;
          b.ctx.bg2 = f[2][0];
          b.ctx.zc = ZC_W'(f[3]);
          b.ctx.kprime = KP_W'(f[4]);
          b.ctx.ncb = NCB_W'(f[5]);
          b.ctx.k0 = NCB_W'(f[6]);
          b.ctx.e = E_W'(f[7]);
          b.ctx.cb_idx = CB_IDX_W'(f[8]);
          b.ctx.cb_last = f[9][0];
          b.ctx.soft_en = b.is_soft;
          b.ctx.tag = TAG_W'(f[11]);
          b.job = t.jobs.size() - 1;
          b.ctx.num_cb = CB_IDX_W'(t.jobs[b.job].num_cb);
          for (int c = 0; c < f[10]; c++) begin
            int index;
            logic [Z_MAX*LLR_W-1:0] data;
            n = $fscanf(fd, "%s %d %h", kind, index, data);
            check_line(n, 3, kind, "K", "column");
            b.col_index.push_back(index);
            b.col_data.push_back(data);
          end
          t.blocks.push_back(b);
        end
        "E": tests.push_back(t);
        default: unknown_record(kind);
      endcase
    end
    $fclose(fd);
  endtask

  // Host memory: every byte of the current test, with a write count
  ym_unit_wr_mem host = new();
  int perf_count;
  longint clear_cycle;

  bit w_in_burst;

  // Run of the job that holds an address
  function automatic int job_of(longint addr);
    foreach (cur.jobs[k]) begin
      if (addr >= cur.jobs[k].addr && addr < cur.jobs[k].addr + (cur.jobs[k].g + 63) / 64 * 64) return k;
    end
    return -1;
  endfunction

  // AXI write slave with random backpressure and response latency
  logic aw_rand;

  // The arbiter takes no address while the soft reset quiesces
  assign awready = aw_rand && !srst_quiesce;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_rand <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= AXI_RESP_OKAY;
    end else if (running) begin
      // Address channel
      if (awvalid && awready) begin
        string problems[$];
        longint addr;
        int len;
        int jk;
        addr = longint'(awaddr);
        len = int'(awlen) + 1;
        host.take_aw(addr, len, problems);
        foreach (problems[i]) fail(problems[i]);
        jk = job_of(addr);
        if (jk < 0 || job_of(addr + 64 * len - 1) != jk) begin
          fail($sformatf("burst %h len %0d outside every run", awaddr, len));
        end
      end
      aw_rand <= chance(cur.aw_pct);

      // Data channel, for accepted addresses only
      if (wvalid && wready) begin
        string problems[$];
        longint addr;
        int jk;
        int last_byte;
        addr = host.beat_addr();
        jk = job_of(addr);
        host.w_beats++;
        if (jk >= 0) begin
          job_c jj;
          jj = cur.jobs[jk];
          if (jj.cut && clear_cycle >= 0)
            fail($sformatf("beat %h of a cut job written after the soft reset", addr));
          last_byte = (addr - jj.addr + 64 >= jj.g) ? (jj.g - 1) % 64 : 63;
          for (int k = 0; k < 64; k++) begin
            if (wstrb[k] != (k <= last_byte)) begin
              fail($sformatf("strobe %0d of beat %h is %0d", k, addr, wstrb[k]));
              break;
            end
          end
        end
        host.take_w(wdata, wstrb, wlast, wlast ? cycle + longint'($urandom_range(cur.b_lat)) : 0, problems);
        foreach (problems[i]) fail(problems[i]);
        w_in_burst <= !wlast;
      end else if (w_in_burst && !wvalid) begin
        fail("write data of a started burst waits for its source");
      end
      wready <= chance(cur.w_pct) && (host.aw_q.size() != 0);

      // Response channel, in order
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        host.take_b();
      end else if (!bvalid && host.response_due(cycle)) begin
        bvalid <= 1'b1;
        bresp <= (host.b_wait[0].index == cur.err_burst) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (host.b_wait[0].index == cur.err_burst) begin
          int jk;
          jk = job_of(host.b_wait[0].addr);
          if (jk >= 0) cur.jobs[jk].exp_err = 1'b1;
        end
      end
    end
  end

  // Offer the transport-block records in order, holding the jobs that follow a soft reset
  int rec_next;
  int disp_next;
  bit first_after_clear;
  blk_c core_q[DEC_CORES][$];

  always @(posedge clk) begin
    first_after_clear <= srst_clear;
  end

  function automatic bit job_ready(int k);
    if (cur.jobs[k].after_reset && clear_cycle < 0 && !srst_clear) return 1'b0;
    if (cur.jobs[k].cut && (clear_cycle >= 0 || srst_clear)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic present_record(int idx);
    job_c jj;
    jj = cur.jobs[idx];
    tb_valid <= 1'b1;
    tb_rec <= '0;
    tb_rec.job.tag <= TAG_W'(jj.tag);
    tb_rec.job.soft_en <= 1'b1;
    tb_rec.job.soft_addr <= 64'(jj.addr);
    tb_rec.job.g <= G_W'(jj.g);
    tb_rec.job.qm <= 4'(jj.qm);
    tb_rec.num_cb <= CB_IDX_W'(jj.num_cb);
  endtask

  // The records and blocks of the cut job are dropped at the clear, and the next ones are
  // offered in the first cycle after it
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      tb_valid <= 1'b0;
    end else if (srst_clear) begin
      clear_cycle = cycle;
      tb_valid <= 1'b0;
      while (rec_next < cur.jobs.size() && cur.jobs[rec_next].cut) rec_next++;
      if (rec_next < cur.jobs.size()) present_record(rec_next);
    end else begin
      int idx;
      idx = rec_next;
      if (tb_valid && tb_ready) begin
        tb_valid <= 1'b0;
        rec_next++;
        idx++;
      end
      if ((!tb_valid || tb_ready) && idx < cur.jobs.size() && !srst_quiesce && job_ready(
              idx
          ) && chance(
              70
          )) begin
        present_record(idx);
      end
    end
  end

  // Dispatch one block per push, held while the soft-order queue is full
  always @(posedge clk) begin
    order_push <= 1'b0;
    if (srst_clear) begin
      for (int c = 0; c < DEC_CORES; c++) core_q[c].delete();
      while (disp_next < cur.blocks.size() && cur.jobs[cur.blocks[disp_next].job].cut) disp_next++;
    end
    if (rst_n && running && (!srst_quiesce || srst_clear) && disp_next < cur.blocks.size()
        && (!soft_full || srst_clear) && (srst_clear || chance(
            60
        ))) begin
      blk_c b;
      b = cur.blocks[disp_next];
      if (core_q[b.core].size() < 2 && job_ready(b.job)) begin
        order_push <= 1'b1;
        order_core <= CORE_W'(b.core);
        order_soft <= b.is_soft;
        core_q[b.core].push_back(b);
        disp_next++;
      end
    end
  end

  // Transfers in the first cycle after a soft reset
  always @(posedge clk) begin
    if (first_after_clear && running) begin
      if (!tb_valid) fail("no record offered in the first cycle after the soft reset");
      else if (!tb_ready) fail("record not taken in the first cycle after the soft reset");
    end
  end

  // Model the decoder cores, which decode for a while, ask for the drain and stream the columns.
  // Core 1 decodes faster, so that it often ends a later block before core 0 ends the head.
  typedef enum {
    CORE_IDLE,
    CORE_DECODE,
    CORE_REQ,
    CORE_WAIT,
    CORE_STREAM
  } core_state_e;

  core_state_e core_state[DEC_CORES];
  int core_timer[DEC_CORES];
  int core_col[DEC_CORES];

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    always @(posedge clk) begin
      col_valid[c] <= 1'b0;
      col_last[c] <= 1'b0;
      if (!rst_n || !running || srst_clear) begin
        core_state[c] = CORE_IDLE;
        soft_req[c] <= 1'b0;
      end else begin
        case (core_state[c])
          CORE_IDLE: begin
            if (core_q[c].size() != 0) begin
              core_state[c] = CORE_DECODE;
              core_timer[c] = $urandom_range((c == 0) ? cur.dec_max : cur.dec_max / 4);
            end
          end
          CORE_DECODE: begin
            if (core_timer[c] == 0) begin
              if (core_q[c][0].is_soft) begin
                core_state[c] = CORE_REQ;
                soft_req[c] <= 1'b1;
                soft_ctx[c] <= core_q[c][0].ctx;
              end else begin
                void'(core_q[c].pop_front());
                core_state[c] = CORE_IDLE;
              end
            end else begin
              core_timer[c]--;
            end
          end
          CORE_REQ: begin
            if (soft_grant[c]) begin
              soft_req[c] <= 1'b0;
              core_q[c][0].grant_cycle = cycle;
              core_state[c] = CORE_WAIT;
              core_timer[c] = GRANT_TO_COLUMN - 1;
              core_col[c] = 0;
            end
          end
          CORE_WAIT: begin
            if (core_timer[c] == 0) core_state[c] = CORE_STREAM;
            else core_timer[c]--;
          end
          CORE_STREAM: begin
            if (!chance(cur.gap_pct)) begin
              blk_c b;
              b = core_q[c][0];
              col_valid[c] <= 1'b1;
              col_data[c] <= b.col_data[core_col[c]];
              col_index[c] <= COL_W'(b.col_index[core_col[c]]);
              col_last[c] <= (core_col[c] == b.col_index.size() - 1);
              core_col[c]++;
              if (core_col[c] == b.col_index.size()) begin
                void'(core_q[c].pop_front());
                core_state[c] = CORE_IDLE;
              end
            end
          end
          default: core_state[c] = CORE_IDLE;
        endcase
      end
    end
  end

  // Grants and read-out ends, for the buffer time
  blk_c granted_q[$];
  longint buf_cycles[$];
  int held_grants;

  always @(posedge clk) begin
    if (rst_n && running) begin
      for (int c = 0; c < DEC_CORES; c++) begin
        if (soft_grant[c]) begin
          granted_q.push_back(core_q[c][0]);
          if (soft_req[1-c]) held_grants++;
        end
      end
      if (perf_block) begin
        perf_count++;
        if (granted_q.size() == 0) begin
          fail("block count pulse without a granted block");
        end else begin
          granted_q[0].perf_cycle = cycle;
          buf_cycles.push_back(cycle - granted_q[0].grant_cycle);
          void'(granted_q.pop_front());
        end
      end
      if (srst_clear) granted_q.delete();
    end
  end

  // Outcomes in order
  int done_next;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid && done_ready) begin
        while (done_next < cur.jobs.size() && cur.jobs[done_next].cut) done_next++;
        if (done_next >= cur.jobs.size()) begin
          fail($sformatf("outcome of tag %0d without a job", done.tag));
        end else begin
          job_c jj;
          jj = cur.jobs[done_next];
          if (int'(done.tag) != jj.tag) fail($sformatf("outcome tag %0d, expected %0d", done.tag, jj.tag));
          if (done.err != jj.exp_err)
            fail($sformatf("tag %0d err %0d, expected %0d", jj.tag, done.err, jj.exp_err));
          if (done.tb_crc_ok) fail("soft outcome with tb_crc_ok");
          // Every response of the job must have come
          foreach (host.b_wait[k]) begin
            if (job_of(host.b_wait[k].addr) == done_next)
              fail($sformatf("tag %0d done before its responses", jj.tag));
          end
          foreach (host.aw_q[k]) begin
            if (job_of(host.aw_q[k].addr) == done_next)
              fail($sformatf("tag %0d done before its writes", jj.tag));
          end
          jj.done_seen = 1'b1;
          jj.done_cycle = cycle;
          done_next++;
        end
      end
      done_ready <= chance(cur.done_pct);
    end
  end

  // No port takes a transfer while in reset
  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      if (tb_ready || soft_grant != '0 || bready) fail("a port accepts a transfer in reset");
    end
    if (!rst_n) begin
      if (awvalid || wvalid || done_valid || perf_block) fail("a valid output is high in reset");
    end
  end

  // Soft reset after a number of written beats
  task automatic soft_reset();
    @(posedge clk);
    srst_quiesce <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    while (!axi_idle) @(posedge clk);
    srst_clear <= 1'b1;
    @(posedge clk);
    srst_clear <= 1'b0;
    srst_quiesce <= 1'b0;
  endtask

  // Memory check of one test
  task automatic check_memory();
    foreach (cur.jobs[k]) begin
      job_c jj;
      int bad;
      jj = cur.jobs[k];
      if (jj.cut) continue;
      if (!jj.done_seen) fail($sformatf("tag %0d got no outcome", jj.tag));
      bad = 0;
      for (int n = 0; n < jj.g; n++) begin
        longint a;
        a = jj.addr + n;
        if (!host.mem_writes.exists(a) || host.mem_writes[a] != 1) begin
          if (bad < 4)
            fail($sformatf(
                 "tag %0d byte %0d written %0d times",
                 jj.tag,
                 n,
                 host.mem_writes.exists(
                     a
                 ) ? host.mem_writes[a] : 0
                 ));
          bad++;
        end else if (host.mem[a] != jj.exp_bytes[n]) begin
          if (bad < 4)
            fail($sformatf(
                 "tag %0d byte %0d is %0d, expected %0d",
                 jj.tag,
                 n,
                 $signed(
                     host.mem[a]
                 ),
                 $signed(
                     jj.exp_bytes[n]
                 )
                 ));
          bad++;
        end
      end
      if (bad != 0) $display("tag %0d: %0d of %0d bytes wrong", jj.tag, bad, jj.g);
    end
  endtask

  // Run one test to its last outcome
  task automatic run_test(test_c t);
    int soft_blocks;
    longint start;
    cur = t;
    host.clear();
    buf_cycles.delete();
    granted_q.delete();
    perf_count = 0;
    held_grants = 0;
    rec_next = 0;
    disp_next = 0;
    done_next = 0;
    clear_cycle = -1;
    soft_blocks = 0;
    foreach (t.blocks[k]) if (t.blocks[k].is_soft && !t.jobs[t.blocks[k].job].cut) soft_blocks++;
    $display("test %s: %0d transport blocks, %0d blocks", t.name, t.jobs.size(), t.blocks.size());
    start = cycle;
    running = 1'b1;

    if (t.srst_beats >= 0) begin
      // Reset in mid-write of the cut job, and start the next job at once
      while (host.w_beats < t.srst_beats) @(posedge clk);
      soft_reset();
      if (host.aw_q.size() != 0 || host.b_wait.size() != 0) fail("bursts outstanding after the soft reset");
      perf_count = 0;
      $display("test %s: soft reset at cycle %0d after %0d beats", t.name, cycle, host.w_beats);
    end

    while (done_next < t.jobs.size()) begin
      @(posedge clk);
      if (cycle - start > TEST_TIMEOUT)
        $fatal(
            1,
            "test %s: no progress after %0d cycles, %0d of %0d outcomes",
            t.name,
            TEST_TIMEOUT,
            done_next,
            t.jobs.size()
        );
    end
    repeat (50) @(posedge clk);
    running = 1'b0;

    check_memory();
    if (perf_count != soft_blocks) fail($sformatf("%0d block counts, expected %0d", perf_count, soft_blocks));
    if (host.aw_q.size() != 0 || host.b_wait.size() != 0) fail("bursts left at the end of the test");
    if (buf_cycles.size() != 0) begin
      longint total;
      longint worst;
      total = 0;
      worst = 0;
      foreach (buf_cycles[k]) begin
        total += buf_cycles[k];
        if (buf_cycles[k] > worst) worst = buf_cycles[k];
      end
      $display("test %s: %0d cycles, %0d bursts, buffer time per block mean %0d worst %0d cycles", t.name,
               cycle - start, host.aw_bursts, total / buf_cycles.size(), worst);
      $display("test %s: %0d grants while the other core waited with its request", t.name, held_grants);
    end
    begin
      longint worst_tail;
      worst_tail = 0;
      foreach (t.blocks[k]) begin
        blk_c b;
        b = t.blocks[k];
        if (b.is_soft && b.ctx.cb_last && !t.jobs[b.job].cut
            && t.jobs[b.job].done_cycle - b.perf_cycle > worst_tail) begin
          worst_tail = t.jobs[b.job].done_cycle - b.perf_cycle;
        end
      end
      $display("test %s: outcome at most %0d cycles after the read-out of the last block", t.name,
               worst_tail);
    end
    if (t.name == "throughput") begin
      longint first;
      longint last;
      first = t.blocks[0].grant_cycle;
      last = t.blocks[t.blocks.size()-1].grant_cycle;
      $display("test throughput: grant to grant %0d cycles per block (Zc 384, E 9600, Qm 8)",
               (last - first) / (t.blocks.size() - 1));
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/unit/ym_soft";
    load_vectors({dir, "/ym_soft_vectors.txt"});
    $display("loaded %0d tests", tests.size());
    running = 1'b0;
    order_push = 1'b0;
    order_core = '0;
    order_soft = 1'b0;
    tb_rec = '0;
    soft_req = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      soft_ctx[c] = '0;
      col_data[c] = '0;
      col_index[c] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    foreach (tests[k]) run_test(tests[k]);
    if (errors == 0) $display("PASS ym_soft");
    else $display("FAIL ym_soft: %0d errors", errors);
    $finish;
  end

endmodule
