// Encoder rate matcher and output unit testbench

module ym_enc_rm_tb;
  import ym_pkg::*;
  import ym_unit_vec_pkg::*;
  import ym_unit_mem_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned LANES = ENC_SEG_BITS;
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned WORDS = CB_COLS * Z_MAX / LANES;
  localparam longint WATCHDOG = 5_000_000;
  localparam longint TEST_TIMEOUT = 400_000;

  // Transport block with its expected run
  class job_c;
    int tag;
    longint addr;
    int g;
    int num_cb;
    bit cut;
    bit after_reset;
    bit exp_err;
    bit done_seen;
    longint done_cycle;
    int first_block;
    byte unsigned exp_bytes[];
  endclass

  // Code block with the circular buffer that the core would write
  class blk_c;
    int job;
    ym_enc_cb_t ctx;
    logic [LANES-1:0] image[WORDS];
    longint take_cycle;
    longint release_cycle;
  endclass

  class test_c;
    string name;
    int link_pct;
    int aw_pct;
    int w_pct;
    int b_lat;
    int err_burst;
    int srst_beats;
    int core_lat;
    int core_jitter;
    int done_pct;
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

  // Rate matcher ports
  logic cw_valid;
  logic cw_ready;
  ym_enc_cb_t cw;
  logic cw_side;
  logic cw_release;
  logic cw_release_side;
  logic cw_rd_en;
  logic cw_rd_side;
  logic [7:0] cw_rd_word;
  logic [2*LANES-1:0] cw_rd_data;
  logic rm_bits_valid;
  logic rm_bits_ready;
  logic [LANES-1:0] bits_data;
  logic [COUNT_W-1:0] bits_count;
  logic bits_blk_last;
  logic bits_tb_last;
  logic perf_block;

  // Output unit ports
  logic axi_idle;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb_rec;
  logic out_bits_valid;
  logic out_bits_ready;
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
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;

  ym_enc_rm #(
    .Z_MAX(Z_MAX)
  ) u_rm (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_cw_valid(cw_valid),
    .o_cw_ready(cw_ready),
    .i_cw(cw),
    .i_cw_side(cw_side),
    .o_cw_release(cw_release),
    .o_cw_release_side(cw_release_side),
    .o_cw_rd_en(cw_rd_en),
    .o_cw_rd_side(cw_rd_side),
    .o_cw_rd_word(cw_rd_word),
    .i_cw_rd_data(cw_rd_data),
    .o_bits_valid(rm_bits_valid),
    .i_bits_ready(rm_bits_ready),
    .o_bits_data(bits_data),
    .o_bits_count(bits_count),
    .o_bits_blk_last(bits_blk_last),
    .o_bits_tb_last(bits_tb_last),
    .o_perf_block(perf_block)
  );

  ym_enc_out u_out (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_tb_valid(tb_valid),
    .o_tb_ready(tb_ready),
    .i_tb(tb_rec),
    .i_bits_valid(out_bits_valid),
    .o_bits_ready(out_bits_ready),
    .i_bits_data(bits_data),
    .i_bits_count(bits_count),
    .i_bits_blk_last(bits_blk_last),
    .i_bits_tb_last(bits_tb_last),
    .o_awvalid(awvalid),
    .i_awready(awready),
    .o_awaddr(awaddr),
    .o_awlen(awlen),
    .o_wvalid(wvalid),
    .i_wready(wready),
    .o_wdata(wdata),
    .o_wstrb(wstrb),
    .o_wlast(wlast),
    .i_bvalid(bvalid),
    .o_bready(bready),
    .i_bresp(bresp),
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
    blk_c b;
    int beat;
    fd = open_vectors(path);
    while (next_record(
        fd, kind
    )) begin
      case (kind)
        "T": begin
          t = new();
          n = $fscanf(fd, "%s %d %d %d %d %d %d %d %d %d", t.name, t.link_pct, t.aw_pct, t.w_pct, t.b_lat,
                      t.err_burst, t.srst_beats, t.core_lat, t.core_jitter, t.done_pct);
          check_fields(n, 10, "test");
        end
        "J": begin
          j = new();
          n = $fscanf(fd, "%d %h %d %d %d", j.tag, j.addr, j.g, j.num_cb, j.cut);
          check_fields(n, 5, "job");
          j.exp_bytes = new[(j.g + 511) / 512 * 64];
          j.after_reset = (t.srst_beats >= 0) && !j.cut;
          j.first_block = t.blocks.size();
          beat = 0;
          t.jobs.push_back(j);
        end
        "X": begin
          logic [AXI_DATA_W-1:0] line;
          n = $fscanf(fd, "%h", line);
          check_fields(n, 1, "beat");
          put_beat(j.exp_bytes, beat, line);
          beat++;
        end
        "B": begin
          int f[9];
          b = new();
          n = $fscanf(fd, "%d %d %d %d %d %d %d %d %d", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8]);
          check_fields(n, 9, "block");
          b.ctx = '0;
          b.ctx.bg2 = f[0][0];
          b.ctx.zc = ZC_W'(f[1]);
          b.ctx.kprime = KP_W'(f[2]);
          b.ctx.ncb = NCB_W'(f[3]);
          b.ctx.k0 = NCB_W'(f[4]);
          b.ctx.e = E_W'(f[5]);
          b.ctx.qm = 4'(f[6]);
          b.ctx.cb_last = f[7][0];
          b.ctx.cb_idx = CB_IDX_W'(f[8]);
          b.ctx.tag = TAG_W'(j.tag);
          b.ctx.num_cb = CB_IDX_W'(j.num_cb);
          b.job = t.jobs.size() - 1;
          for (int w = 0; w < WORDS; w++) begin
            n = $fscanf(fd, "%s %h", kind, b.image[w]);
            check_line(n, 2, kind, "W", "word");
          end
          t.blocks.push_back(b);
        end
        "E": tests.push_back(t);
        default: unknown_record(kind);
      endcase
    end
    $fclose(fd);
  endtask

  // Jobs that wait for the soft reset, and jobs that it cuts
  longint clear_cycle;

  function automatic bit job_ready(int k);
    if (cur.jobs[k].after_reset && clear_cycle < 0 && !srst_clear) return 1'b0;
    if (cur.jobs[k].cut && (clear_cycle >= 0 || srst_clear)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int first_after_cut();
    foreach (cur.jobs[k]) if (!cur.jobs[k].cut) return cur.jobs[k].first_block;
    return cur.blocks.size();
  endfunction

  // Core model: loads blocks into free sides in order and offers each complete side
  typedef enum {
    SIDE_FREE,
    SIDE_LOADING,
    SIDE_READY,
    SIDE_RM
  } side_state_e;

  side_state_e side_state[2];
  logic [LANES-1:0] side_mem[2][WORDS];
  int side_block[2];
  bit loading;
  int load_side;
  int load_timer;
  int core_next;
  int present_q[$];
  int rm_q[$];

  task automatic scribble(int s);
    for (int w = 0; w < WORDS; w++) side_mem[s][w] = {$urandom, $urandom, $urandom, $urandom};
  endtask

  task automatic fill_side(int s, int k);
    for (int w = 0; w < WORDS; w++) side_mem[s][w] = cur.blocks[k].image[w];
    side_block[s] = k;
  endtask

  task automatic core_reset();
    loading = 1'b0;
    present_q.delete();
    rm_q.delete();
    for (int s = 0; s < 2; s++) begin
      side_state[s] = SIDE_FREE;
      scribble(s);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      cw_valid <= 1'b0;
    end else if (srst_clear) begin
      // The cut job's sides are dropped, and the next block is offered in the first cycle after
      core_reset();
      core_next = first_after_cut();
      if (core_next < cur.blocks.size()) begin
        fill_side(0, core_next);
        side_state[0] = SIDE_READY;
        present_q.push_back(0);
        core_next++;
      end
      cw_valid <= (present_q.size() != 0);
      if (present_q.size() != 0) begin
        cw <= cur.blocks[side_block[0]].ctx;
        cw_side <= 1'b0;
      end
    end else begin
      if (cw_valid && cw_ready) begin
        int s;
        s = present_q.pop_front();
        side_state[s] = SIDE_RM;
        rm_q.push_back(s);
        cur.blocks[side_block[s]].take_cycle = cycle;
      end
      if (cw_release) begin
        int s;
        s = int'(cw_release_side);
        if (rm_q.size() == 0 || rm_q[0] != s) begin
          fail($sformatf("release of side %0d out of order", s));
        end else begin
          void'(rm_q.pop_front());
          cur.blocks[side_block[s]].release_cycle = cycle;
          scribble(s);
          side_state[s] = SIDE_FREE;
        end
      end
      if (loading) begin
        if (load_timer == 0) begin
          fill_side(load_side, side_block[load_side]);
          side_state[load_side] = SIDE_READY;
          present_q.push_back(load_side);
          loading = 1'b0;
        end else begin
          load_timer--;
        end
      end
      if (!loading && core_next < cur.blocks.size() && job_ready(cur.blocks[core_next].job)) begin
        for (int s = 0; s < 2; s++) begin
          if (!loading && side_state[s] == SIDE_FREE) begin
            loading = 1'b1;
            load_side = s;
            load_timer = cur.core_lat + ((cur.core_jitter > 0) ? $urandom_range(cur.core_jitter) : 0);
            side_state[s] = SIDE_LOADING;
            side_block[s] = core_next;
            core_next++;
          end
        end
      end
      cw_valid <= (present_q.size() != 0);
      if (present_q.size() != 0) begin
        cw <= cur.blocks[side_block[present_q[0]]].ctx;
        cw_side <= 1'(present_q[0]);
      end
    end
  end

  // Codeword buffer read port: the pair of words two cycles after the request, read from
  // the side as it is then, so that a read after the release sees scribbled data
  logic rd_pending_r;
  logic rd_side_r;
  logic [7:0] rd_word_r;

  function automatic logic [LANES-1:0] side_word(int s, int w);
    if (w >= WORDS) return {$urandom, $urandom, $urandom, $urandom};
    return side_mem[s][w];
  endfunction

  always @(posedge clk) begin
    rd_pending_r <= cw_rd_en;
    rd_side_r <= cw_rd_side;
    rd_word_r <= cw_rd_word;
    if (rd_pending_r) begin
      cw_rd_data <= {side_word(rd_side_r, int'(rd_word_r) + 1), side_word(rd_side_r, int'(rd_word_r))};
    end else begin
      cw_rd_data <= {8{$urandom}};
    end
    if (rst_n && running && !srst_clear && cw_rd_en && side_state[cw_rd_side] != SIDE_RM) begin
      fail($sformatf("read of side %0d, which the rate matcher does not hold", cw_rd_side));
    end
    if (rst_n && running && cw_rd_en && int'(cw_rd_word) >= WORDS) begin
      fail($sformatf("read of word %0d past the buffer", cw_rd_word));
    end
  end

  // Link between the units, with its own backpressure
  logic link_gate;

  assign rm_bits_ready = out_bits_ready && link_gate;
  assign out_bits_valid = rm_bits_valid && link_gate;

  always @(posedge clk) link_gate <= !running || chance(cur.link_pct);

  // Check every chunk against the expected run, and the block and transport-block ends
  int mon_blk;
  int mon_blk_bits;
  int mon_job_bits;
  int mon_bad;

  function automatic bit exp_bit(job_c jj, int n);
    return jj.exp_bytes[n/8][7-n%8];
  endfunction

  always @(posedge clk) begin
    if (rst_n && running && srst_clear) begin
      mon_blk = first_after_cut();
      mon_blk_bits = 0;
      mon_job_bits = 0;
    end else if (rst_n && running && out_bits_valid && out_bits_ready) begin
      if (mon_blk >= cur.blocks.size()) begin
        fail("chunk after the last block");
      end else begin
        blk_c b;
        job_c jj;
        int count;
        b = cur.blocks[mon_blk];
        jj = cur.jobs[b.job];
        count = int'(bits_count);
        if (count < 1 || count > LANES) fail($sformatf("chunk count %0d", count));
        for (int t = 0; t < count; t++) begin
          if (bits_data[LANES-1-t] !== exp_bit(jj, mon_job_bits + t)) begin
            if (mon_bad < 4) begin
              fail($sformatf(
                   "tag %0d block %0d bit %0d of the block is %b",
                   jj.tag,
                   b.ctx.cb_idx,
                   mon_blk_bits + t,
                   bits_data[LANES-1-t]
                   ));
            end
            mon_bad++;
            break;
          end
        end
        mon_blk_bits += count;
        mon_job_bits += count;
        if (mon_blk_bits > int'(b.ctx.e)) fail($sformatf("block %0d longer than E", b.ctx.cb_idx));
        if (bits_blk_last != (mon_blk_bits == int'(b.ctx.e)))
          fail($sformatf("blk_last %0d after %0d of %0d bits", bits_blk_last, mon_blk_bits, b.ctx.e));
        if (bits_tb_last != (mon_job_bits == jj.g))
          fail($sformatf("tb_last %0d after %0d of %0d bits", bits_tb_last, mon_job_bits, jj.g));
        if (bits_blk_last) begin
          mon_blk++;
          mon_blk_bits = 0;
        end
        if (bits_tb_last) mon_job_bits = 0;
      end
    end
  end

  // Host memory: every byte of the current test, with a write count
  ym_unit_wr_mem host = new();
  int perf_count;
  longint perf_cycles[$];

  bit w_in_burst;

  function automatic int job_of(longint addr);
    foreach (cur.jobs[k]) begin
      if (addr >= cur.jobs[k].addr && addr < cur.jobs[k].addr + (cur.jobs[k].g + 511) / 512 * 64) return k;
    end
    return -1;
  endfunction

  // Write slave with random backpressure and response latency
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

      if (wvalid && wready) begin
        string problems[$];
        longint addr;
        int jk;
        addr = host.beat_addr();
        jk = job_of(addr);
        host.w_beats++;
        if (jk >= 0) begin
          job_c jj;
          int bytes;
          int last_byte;
          jj = cur.jobs[jk];
          if (jj.cut && clear_cycle >= 0)
            fail($sformatf("beat %h of a cut job written after the soft reset", addr));
          bytes = (jj.g + 7) / 8;
          last_byte = (addr - jj.addr + 64 >= bytes) ? (bytes - 1) % 64 : 63;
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

  // Offer the transport-block records in order, the first after a soft reset in its first cycle
  int rec_next;
  bit first_after_clear;

  always @(posedge clk) begin
    first_after_clear <= srst_clear;
  end

  task automatic present_record(int idx);
    job_c jj;
    jj = cur.jobs[idx];
    tb_valid <= 1'b1;
    tb_rec <= '0;
    tb_rec.job.tag <= TAG_W'(jj.tag);
    tb_rec.job.out_addr <= 64'(jj.addr);
    tb_rec.job.g <= G_W'(jj.g);
    tb_rec.num_cb <= CB_IDX_W'(jj.num_cb);
  endtask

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

  // Transfers in the first cycle after a soft reset
  always @(posedge clk) begin
    if (first_after_clear && running) begin
      if (!tb_valid || !tb_ready) fail("record not taken in the first cycle after the soft reset");
      if (!cw_valid || !cw_ready) fail("codeword side not taken in the first cycle after the soft reset");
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

  // Block count pulses
  always @(posedge clk) begin
    if (rst_n && running && perf_block) begin
      perf_count++;
      perf_cycles.push_back(cycle);
    end
  end

  // No port takes a transfer in reset, and no valid is high
  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      if (cw_ready || tb_ready || out_bits_ready || bready) fail("a port accepts a transfer in reset");
    end
    if (!rst_n) begin
      if (awvalid || wvalid || done_valid || rm_bits_valid || cw_rd_en || cw_release || perf_block)
        fail("a valid output is high in reset");
    end
  end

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

  task automatic check_memory();
    foreach (cur.jobs[k]) begin
      job_c jj;
      int bad;
      jj = cur.jobs[k];
      if (jj.cut) continue;
      if (!jj.done_seen) fail($sformatf("tag %0d got no outcome", jj.tag));
      bad = 0;
      for (int n = 0; n < (jj.g + 7) / 8; n++) begin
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
            fail($sformatf("tag %0d byte %0d is %h, expected %h", jj.tag, n, host.mem[a], jj.exp_bytes[n]));
          bad++;
        end
      end
      if (bad != 0) $display("tag %0d: %0d of %0d bytes wrong", jj.tag, bad, (jj.g + 7) / 8);
    end
  endtask

  // Cycles per block between count pulses, from the second block on
  task automatic report_rate(test_c t, longint start);
    longint hold_total;
    longint hold_worst;
    int blocks;
    blocks = 0;
    hold_total = 0;
    hold_worst = 0;
    foreach (t.blocks[k]) begin
      blk_c b;
      b = t.blocks[k];
      if (t.jobs[b.job].cut) continue;
      blocks++;
      hold_total += b.release_cycle - b.take_cycle;
      if (b.release_cycle - b.take_cycle > hold_worst) hold_worst = b.release_cycle - b.take_cycle;
    end
    $display("test %s: %0d cycles, %0d blocks, %0d bursts, side held from take to release mean %0d worst %0d",
             t.name, cycle - start, blocks, host.aw_bursts, hold_total / blocks, hold_worst);
    if (perf_cycles.size() > 2) begin
      $display("test %s: %0d cycles per block between block counts (%0d blocks)", t.name,
               (perf_cycles[perf_cycles.size()-1] - perf_cycles[0]) / (perf_cycles.size() - 1),
               perf_cycles.size());
    end
  endtask

  task automatic run_test(test_c t);
    int live_blocks;
    longint start;
    cur = t;
    host.clear();
    perf_cycles.delete();
    core_reset();
    perf_count = 0;
    rec_next = 0;
    done_next = 0;
    core_next = 0;
    mon_blk = 0;
    mon_blk_bits = 0;
    mon_job_bits = 0;
    mon_bad = 0;
    clear_cycle = -1;
    live_blocks = 0;
    foreach (t.blocks[k]) if (!t.jobs[t.blocks[k].job].cut) live_blocks++;
    $display("test %s: %0d transport blocks, %0d blocks", t.name, t.jobs.size(), t.blocks.size());
    start = cycle;
    running = 1'b1;

    if (t.srst_beats >= 0) begin
      while (host.w_beats < t.srst_beats) @(posedge clk);
      soft_reset();
      if (host.aw_q.size() != 0 || host.b_wait.size() != 0) fail("bursts outstanding after the soft reset");
      perf_count = 0;
      perf_cycles.delete();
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
    if (perf_count != live_blocks) fail($sformatf("%0d block counts, expected %0d", perf_count, live_blocks));
    if (host.aw_q.size() != 0 || host.b_wait.size() != 0) fail("bursts left at the end of the test");
    if (rm_q.size() != 0 || present_q.size() != 0) fail("sides left with the rate matcher at the end");
    if (mon_blk != t.blocks.size())
      fail($sformatf("%0d of %0d blocks seen on the link", mon_blk, t.blocks.size()));
    report_rate(t, start);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec_dir=%s", dir)) dir = "build/unit/ym_enc_rm";
    load_vectors({dir, "/ym_enc_rm_vectors.txt"});
    $display("loaded %0d tests", tests.size());
    running = 1'b0;
    cw = '0;
    cw_side = 1'b0;
    tb_rec = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    foreach (tests[k]) run_test(tests[k]);
    if (errors == 0) $display("PASS ym_enc_rm");
    else $display("FAIL ym_enc_rm: %0d errors", errors);
    $finish;
  end

endmodule
