// Output unit and host write arbiter testbench

module ym_out_tb;
  import ym_pkg::*;

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam longint CMPL_BASE = 64'h10_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_quiesce = 1'b0;
  logic srst_clear = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1.5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // ym_out ports
  logic axi_idle;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb_ctx;
  logic res_valid;
  logic res_ready;
  ym_cb_result_t res;
  logic col_valid;
  logic col_ready;
  logic [Z_MAX-1:0] col_data;
  logic [4:0] col_index;
  logic col_last;
  logic status_valid;
  logic status_ready;
  ym_cb_status_t status;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;

  logic out_awvalid;
  logic out_awready;
  logic [AXI_ADDR_W-1:0] out_awaddr;
  logic [AXI_LEN_W-1:0] out_awlen;
  logic out_wvalid;
  logic out_wready;
  logic [AXI_DATA_W-1:0] out_wdata;
  logic [AXI_STRB_W-1:0] out_wstrb;
  logic out_wlast;
  logic out_bvalid;
  logic out_bready;
  logic [1:0] out_bresp;

  logic cmpl_awvalid;
  logic cmpl_awready;
  logic [AXI_ADDR_W-1:0] cmpl_awaddr;
  logic [AXI_LEN_W-1:0] cmpl_awlen;
  logic cmpl_wvalid;
  logic cmpl_wready;
  logic [AXI_DATA_W-1:0] cmpl_wdata;
  logic [AXI_STRB_W-1:0] cmpl_wstrb;
  logic cmpl_wlast;
  logic cmpl_bvalid;
  logic cmpl_bready;
  logic [1:0] cmpl_bresp;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;

  ym_out #(
    .Z_MAX(Z_MAX)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_tb_out_valid(tb_valid),
    .o_tb_out_ready(tb_ready),
    .i_tb_out(tb_ctx),
    .i_dec_res_valid(res_valid),
    .o_dec_res_ready(res_ready),
    .i_dec_res(res),
    .i_dec_col_valid(col_valid),
    .o_dec_col_ready(col_ready),
    .i_dec_col_data(col_data),
    .i_dec_col_index(col_index),
    .i_dec_col_last(col_last),
    .o_cb_status_valid(status_valid),
    .i_cb_status_ready(status_ready),
    .o_cb_status(status),
    .o_out_done_valid(done_valid),
    .i_out_done_ready(done_ready),
    .o_out_done(done),
    .o_out_awvalid(out_awvalid),
    .i_out_awready(out_awready),
    .o_out_awaddr(out_awaddr),
    .o_out_awlen(out_awlen),
    .o_out_wvalid(out_wvalid),
    .i_out_wready(out_wready),
    .o_out_wdata(out_wdata),
    .o_out_wstrb(out_wstrb),
    .o_out_wlast(out_wlast),
    .i_out_bvalid(out_bvalid),
    .o_out_bready(out_bready),
    .i_out_bresp(out_bresp)
  );

  ym_host_wr_arb u_arb (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_out_awvalid(out_awvalid),
    .o_out_awready(out_awready),
    .i_out_awaddr(out_awaddr),
    .i_out_awlen(out_awlen),
    .i_out_wvalid(out_wvalid),
    .o_out_wready(out_wready),
    .i_out_wdata(out_wdata),
    .i_out_wstrb(out_wstrb),
    .i_out_wlast(out_wlast),
    .o_out_bvalid(out_bvalid),
    .i_out_bready(out_bready),
    .o_out_bresp(out_bresp),
    .i_cmpl_awvalid(cmpl_awvalid),
    .o_cmpl_awready(cmpl_awready),
    .i_cmpl_awaddr(cmpl_awaddr),
    .i_cmpl_awlen(cmpl_awlen),
    .i_cmpl_wvalid(cmpl_wvalid),
    .o_cmpl_wready(cmpl_wready),
    .i_cmpl_wdata(cmpl_wdata),
    .i_cmpl_wstrb(cmpl_wstrb),
    .i_cmpl_wlast(cmpl_wlast),
    .o_cmpl_bvalid(cmpl_bvalid),
    .i_cmpl_bready(cmpl_bready),
    .o_cmpl_bresp(cmpl_bresp),
    .o_m_axi_host_awvalid(awvalid),
    .i_m_axi_host_awready(awready),
    .o_m_axi_host_awid(awid),
    .o_m_axi_host_awaddr(awaddr),
    .o_m_axi_host_awlen(awlen),
    .o_m_axi_host_awsize(awsize),
    .o_m_axi_host_awburst(awburst),
    .o_m_axi_host_awcache(awcache),
    .o_m_axi_host_awprot(awprot),
    .o_m_axi_host_wvalid(wvalid),
    .i_m_axi_host_wready(wready),
    .o_m_axi_host_wdata(wdata),
    .o_m_axi_host_wstrb(wstrb),
    .o_m_axi_host_wlast(wlast),
    .i_m_axi_host_bvalid(bvalid),
    .o_m_axi_host_bready(bready),
    .i_m_axi_host_bid(bid),
    .i_m_axi_host_bresp(bresp)
  );

  ym_out_tb_mem u_mem (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awid(awid),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(awsize),
    .i_awburst(awburst),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .o_bvalid(bvalid),
    .i_bready(bready),
    .o_bid(bid),
    .o_bresp(bresp)
  );

  // Fixed attributes of the master port
  always @(posedge clk) begin
    if (rst_n && awvalid) begin
      if (awcache != 4'b0011 || awprot != '0) $error("AWCACHE or AWPROT wrong");
      if (awid != HOST_ID_OUT && awid != HOST_ID_CMPL) $error("AWID %0d", awid);
    end
  end

  // ---------------------------------------------------------------- jobs

  typedef struct {
    int unsigned tag;
    longint out_addr;
    int unsigned tbs;
    int unsigned num_cb;
    int unsigned kprime;
    int unsigned zc;
    bit bg2;
    bit crc24;
    bit desc_err;
    bit corrupt;
    bit exp_err;
    bit stream [];
  } job_t;

  job_t job_q [$];
  job_t dec_q [$];
  job_t done_q [$];
  job_t status_q [$];
  job_t all_jobs [$];
  int unsigned next_tag = 1;
  int col_gap_pct = 20;
  bit abort = 1'b0;
  int done_ready_pct = 70;

  // CRC of the specification, first bit first
  function automatic logic [23:0] crc_bits(bit bits[], int unsigned count, bit crc24);
    logic [23:0] r;
    r = '0;
    for (int unsigned i = 0; i < count; i++) begin
      bit fb;
      if (crc24) begin
        fb = r[23] ^ bits[i];
        r = {r[22:0], 1'b0} ^ (fb ? 24'h864CFB : 24'h0);
      end else begin
        fb = r[15] ^ bits[i];
        r[15:0] = {r[14:0], 1'b0} ^ (fb ? 16'h1021 : 16'h0);
      end
    end
    return r;
  endfunction

  // Build a job: A random bits followed by their transport-block CRC
  function automatic job_t make_job(int unsigned tbs, int unsigned num_cb, int unsigned kprime,
                                    int unsigned zc, bit bg2, longint out_addr);
    job_t j;
    int unsigned total;
    logic [23:0] parity;
    j.tag = next_tag;
    next_tag++;
    j.out_addr = out_addr;
    j.tbs = tbs;
    j.num_cb = num_cb;
    j.kprime = kprime;
    j.zc = zc;
    j.bg2 = bg2;
    j.crc24 = (tbs > 3824);
    j.desc_err = 1'b0;
    j.corrupt = 1'b0;
    j.exp_err = 1'b0;
    total = tbs + (j.crc24 ? 24 : 16);
    j.stream = new[total];
    for (int unsigned i = 0; i < tbs; i++) j.stream[i] = $urandom_range(0, 1);
    parity = crc_bits(j.stream, tbs, j.crc24);
    for (int unsigned i = 0; i < (j.crc24 ? 24 : 16); i++) begin
      j.stream[tbs+i] = j.crc24 ? parity[23-i] : parity[15-i];
    end
    return j;
  endfunction

  task automatic submit(job_t j);
    job_q.push_back(j);
    if (!j.desc_err) begin
      dec_q.push_back(j);
      status_q.push_back(j);
    end
    done_q.push_back(j);
    all_jobs.push_back(j);
  endtask

  // ---------------------------------------------------------------- drivers

  initial begin
    tb_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (tb_valid && tb_ready) void'(job_q.pop_front());
      if (job_q.size() == 0 || srst_quiesce) begin
        tb_valid <= 1'b0;
      end else begin
        ym_tb_ctx_t c;
        c = '0;
        c.job.tag = TAG_W'(job_q[0].tag);
        c.job.out_addr = job_q[0].out_addr;
        c.job.tbs = TBS_W'(job_q[0].tbs);
        c.job.bg2 = job_q[0].bg2;
        c.desc_err = job_q[0].desc_err;
        c.num_cb = CB_IDX_W'(job_q[0].num_cb);
        c.kprime = KP_W'(job_q[0].kprime);
        c.zc = ZC_W'(job_q[0].zc);
        c.tb_crc24 = job_q[0].crc24;
        tb_ctx <= c;
        tb_valid <= 1'b1;
      end
    end
  end

  // Decoder: per block the result, then the information columns
  task automatic decode_job(job_t j);
    int unsigned per_blk;
    int unsigned ncols;
    per_blk = (j.num_cb > 1) ? j.kprime - 24 : j.kprime;
    ncols = j.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS;
    for (int unsigned r = 0; r < j.num_cb; r++) begin
      ym_cb_result_t rr;
      rr = '0;
      rr.ctx.tag = TAG_W'(j.tag);
      rr.ctx.cb_idx = CB_IDX_W'(r);
      rr.ctx.num_cb = CB_IDX_W'(j.num_cb);
      rr.ctx.cb_last = (r == j.num_cb - 1);
      rr.crc_ok = (r % 2 == 0);
      rr.iters = ITER_CNT_W'(r + 1);
      res <= rr;
      res_valid <= 1'b1;
      do begin
        @(posedge clk);
        if (abort) return;
      end while (!res_ready);
      res_valid <= 1'b0;
      for (int unsigned c = 0; c < ncols; c++) begin
        logic [Z_MAX-1:0] d;
        while ($urandom_range(
            0, 99
        ) < col_gap_pct) begin
          col_valid <= 1'b0;
          @(posedge clk);
          if (abort) return;
        end
        d = '0;
        for (int unsigned l = 0; l < j.zc; l++) begin
          int unsigned k;
          k = c * j.zc + l;
          if (k < per_blk) d[l] = j.stream[r*per_blk+k];
          else if (k < j.kprime) d[l] = $urandom_range(0, 1);
          if (j.corrupt && r == 0 && k == 3) d[l] = !d[l];
        end
        col_data <= d;
        col_index <= 5'(c);
        col_last <= (c == ncols - 1);
        col_valid <= 1'b1;
        do begin
          @(posedge clk);
          if (abort) return;
        end while (!col_ready);
      end
      col_valid <= 1'b0;
    end
  endtask

  initial begin
    res_valid = 1'b0;
    col_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (dec_q.size() > 0 && !abort) begin
        decode_job(dec_q[0]);
        if (!abort) void'(dec_q.pop_front());
      end
    end
  end

  // Completion writer traffic on the second requester
  int cmpl_sent = 0;
  int cmpl_acked = 0;
  int cmpl_target = 0;
  logic [AXI_DATA_W-1:0] cmpl_pattern [4];

  initial begin
    cmpl_awvalid = 1'b0;
    cmpl_wvalid = 1'b0;
    cmpl_bready = 1'b1;
    forever begin
      @(posedge clk);
      if (cmpl_sent < cmpl_target && $urandom_range(0, 99) < 10) begin
        longint base;
        base = CMPL_BASE + longint'(cmpl_sent % 8) * 256;
        cmpl_awaddr <= base;
        cmpl_awlen <= 8'd3;
        cmpl_awvalid <= 1'b1;
        do @(posedge clk); while (!cmpl_awready);
        cmpl_awvalid <= 1'b0;
        for (int b = 0; b < 4; b++) begin
          for (int n = 0; n < 64; n++) cmpl_wdata[8*n+:8] <= 8'(cmpl_sent * 4 + b + n);
          cmpl_wstrb <= '1;
          cmpl_wlast <= (b == 3);
          cmpl_wvalid <= 1'b1;
          do @(posedge clk); while (!cmpl_wready);
        end
        cmpl_wvalid <= 1'b0;
        cmpl_sent++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cmpl_bvalid && cmpl_bready) cmpl_acked++;
  end

  // ---------------------------------------------------------------- checkers

  int unsigned done_count = 0;
  int unsigned status_count = 0;
  int unsigned status_blk = 0;

  always @(posedge clk) begin
    status_ready <= ($urandom_range(0, 99) < 80);
    done_ready <= ($urandom_range(0, 99) < done_ready_pct);
    if (rst_n && !srst_clear && status_valid && status_ready) begin
      if (status_q.size() == 0) begin
        $error("cb_status without a block");
        errors++;
      end else begin
        job_t j;
        j = status_q[0];
        if (status.cb_idx != CB_IDX_W'(status_blk)
            || status.cb_last != (status_blk == j.num_cb - 1)
            || status.crc_ok != (status_blk % 2 == 0)
            || status.iters != ITER_CNT_W'(status_blk + 1)) begin
          $error("cb_status of tag %0d block %0d wrong", j.tag, status_blk);
          errors++;
        end
        status_count++;
        if (status_blk == j.num_cb - 1) begin
          status_blk = 0;
          void'(status_q.pop_front());
        end else begin
          status_blk++;
        end
      end
    end
    if (rst_n && !srst_clear && done_valid && done_ready) begin
      if (done_q.size() == 0) begin
        $error("out_done without a job");
        errors++;
      end else begin
        job_t j;
        j = done_q.pop_front();
        if (done.tag != TAG_W'(j.tag) || done.err != j.exp_err
            || done.tb_crc_ok != (!j.desc_err && !j.corrupt)) begin
          $error("out_done tag %0d err %0d crc %0d, expected tag %0d err %0d crc %0d", done.tag, done.err,
                 done.tb_crc_ok, j.tag, j.exp_err, !j.desc_err && !j.corrupt);
          errors++;
        end
        if (!j.desc_err && !j.exp_err) check_memory(j);
        done_count++;
      end
    end
  end

  // Every byte of the transport block, and nothing past it in the last beat
  function automatic void check_memory(job_t j);
    int unsigned bytes;
    int bad;
    bytes = j.tbs / 8;
    bad = 0;
    for (int unsigned n = 0; n < bytes; n++) begin
      byte unsigned expected;
      for (int k = 0; k < 8; k++) expected[7-k] = j.stream[8*n+k];
      if (j.corrupt && n == 0) expected[7-3] = !expected[7-3];
      if (u_mem.peek(j.out_addr + n) != expected) begin
        if (bad < 5)
          $error("tag %0d byte %0d: %h, expected %h", j.tag, n, u_mem.peek(j.out_addr + n), expected);
        bad++;
      end
    end
    for (int unsigned n = bytes; n < ((bytes + 63) / 64) * 64; n++) begin
      if (u_mem.peek(j.out_addr + n) != 8'hA5) begin
        if (bad < 5) $error("tag %0d byte %0d past the block was written", j.tag, n);
        bad++;
      end
    end
    errors += bad;
  endfunction

  // ---------------------------------------------------------------- scenarios

  task automatic wait_all(int unsigned limit = 300000);
    longint start;
    start = cycle;
    while (done_q.size() > 0 || cmpl_acked < cmpl_target) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "jobs did not finish: %0d outcomes pending", done_q.size());
    end
    repeat (10) @(posedge clk);
  endtask

  // Lifting sizes: a times a power of two, up to Z_MAX
  int unsigned lifts[$];

  function automatic void make_lifts();
    int unsigned bases[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    for (int unsigned z = 2; z <= Z_MAX; z++) begin
      foreach (bases[b]) begin
        int unsigned v;
        v = bases[b];
        while (v < z) v = v * 2;
        if (v == z) begin
          lifts.push_back(z);
          break;
        end
      end
    end
  endfunction

  longint next_addr = 64'h2_0000;

  function automatic longint place(int unsigned tbs);
    longint a;
    a = next_addr;
    next_addr = next_addr + ((longint'(tbs) / 8 + 4095) / 4096 + 1) * 4096;
    if ($urandom_range(0, 1) == 1) a = a + 64 * $urandom_range(1, 60);
    return a;
  endfunction

  // One block at lifting size zc, A as large as the graph allows
  function automatic job_t single_job(int unsigned zc, bit bg2);
    int unsigned room;
    int unsigned tbs;
    if (bg2 && 10 * zc < 24) bg2 = 1'b0;
    room = (bg2 ? 10 : 22) * zc;
    tbs = ((room - 16) / 8) * 8;
    if (tbs > 3824) begin
      tbs = ((room - 24) / 8) * 8;
      if (tbs <= 3824) tbs = 3824;
    end
    if ($urandom_range(0, 1) == 1 && tbs > 64) tbs = 8 * $urandom_range(1, tbs / 8);
    return make_job(tbs, 1, tbs + ((tbs > 3824) ? 24 : 16), zc, bg2, place(tbs));
  endfunction

  initial begin
    make_lifts();
    if (lifts.size() != NUM_LIFT_SIZES) $fatal(1, "%0d lifting sizes", lifts.size());
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    $display("ym_out: one block at each of the 51 lifting sizes");
    foreach (lifts[i]) begin
      job_t j;
      j = single_job(lifts[i], (lifts[i] <= 64) && (i % 2 == 0));
      submit(j);
    end
    wait_all();

    $display("ym_out: multi-block transport blocks with completion traffic");
    cmpl_target = 12;
    for (int c = 2; c <= 5; c++) begin
      job_t j;
      int unsigned kp;
      kp = 8448 - 8 * $urandom_range(0, 60);
      j = make_job(c * (kp - 24) - 24, c, kp, 384, 1'b0, place(c * (kp - 24)));
      submit(j);
    end
    wait_all();

    $display("ym_out: failing transport-block CRC and a descriptor error in line");
    begin
      job_t j;
      j = make_job(8 * 500, 1, 4000 + 24, 208, 1'b0, place(4000));
      j.corrupt = 1'b1;
      submit(j);
      j = make_job(8 * 100, 1, 816, 52, 1'b0, 64'h0);
      j.desc_err = 1'b1;
      submit(j);
      j = make_job(8 * 50, 1, 416, 20, 1'b0, place(400));
      submit(j);
    end
    wait_all();

    $display("ym_out: error response on an output write");
    begin
      job_t j;
      j = make_job(3 * 8400 - 24, 3, 8424, 384, 1'b0, place(3 * 8400));
      j.exp_err = 1'b1;
      u_mem.err_beat = (j.out_addr >> 6) + 20;
      submit(j);
    end
    wait_all();

    $display("ym_out: soft reset with writes in flight");
    begin
      job_t j;
      j = make_job(4 * 8400 - 24, 4, 8424, 384, 1'b0, place(4 * 8400));
      submit(j);
      repeat (200) @(posedge clk);
      srst_quiesce <= 1'b1;
      abort = 1'b1;
      res_valid <= 1'b0;
      col_valid <= 1'b0;
      @(posedge clk);
      while (!axi_idle) @(posedge clk);
      srst_clear <= 1'b1;
      @(posedge clk);
      srst_clear <= 1'b0;
      srst_quiesce <= 1'b0;
      job_q.delete();
      done_q.delete();
      status_q.delete();
      status_blk = 0;
      dec_q.delete();
      @(posedge clk);
      abort = 1'b0;
      if (done_valid || status_valid || out_awvalid || out_wvalid) begin
        $error("outputs active after the soft reset");
        errors++;
      end
      j = make_job(8 * 300, 1, 2416, 112, 1'b0, place(2400));
      submit(j);
      wait_all();
    end

    $display("ym_out: reset in mid-traffic, then a job in the first cycle after it");
    begin
      job_t j;
      j = make_job(4 * 8400 - 24, 4, 8424, 384, 1'b0, place(4 * 8400));
      submit(j);
      repeat (300) @(posedge clk);
      wait (cmpl_acked == cmpl_sent && !cmpl_awvalid && !cmpl_wvalid);
      abort = 1'b1;
      res_valid <= 1'b0;
      col_valid <= 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      if (tb_ready || res_ready || col_ready || out_awvalid || out_wvalid || done_valid
          || status_valid || awvalid || wvalid || bready || out_awready || out_wready) begin
        $error("valid or ready high during reset");
        errors++;
      end
      job_q.delete();
      dec_q.delete();
      done_q.delete();
      status_q.delete();
      status_blk = 0;
      rst_n <= 1'b1;
      abort = 1'b0;
      j = make_job(8 * 200, 1, 1616, 88, 1'b0, place(1600));
      submit(j);
      wait_all();
    end

    $display("ym_out: random jobs");
    cmpl_target = cmpl_target + 20;
    for (int i = 0; i < 30; i++) begin
      job_t j;
      int unsigned zc;
      if ($urandom_range(0, 2) == 0) begin
        int unsigned c;
        int unsigned kp;
        c = $urandom_range(2, 4);
        kp = 8 * $urandom_range(600, 1056);
        j = make_job(c * (kp - 24) - 24, c, kp, 384, 1'b0, place(c * (kp - 24)));
      end else begin
        zc = lifts[$urandom_range(0, lifts.size() - 1)];
        j = single_job(zc, 1'b0);
      end
      if ($urandom_range(0, 9) == 0) j.desc_err = 1'b1;
      if ($urandom_range(0, 9) == 0) j.corrupt = 1'b1;
      submit(j);
    end
    wait_all(1000000);

    $display("ym_out: %0d outcomes, %0d block statuses, %0d completion bursts", done_count, status_count,
             cmpl_acked);
    if (errors != 0) $fatal(1, "ym_out: %0d errors", errors);
    $display("PASS ym_out");
    $finish;
  end

endmodule
