// Output unit and host write arbiter testbench

module ym_out_tb;
  import ym_pkg::*;

  parameter int unsigned DEC_CORES = 2;
  parameter string NAME = "ym_out";

  localparam int unsigned Z_MAX = 384;
  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int unsigned ORDER_DEPTH = 2 * DEC_CORES;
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
  logic [DEC_CORES-1:0] res_valid;
  logic [DEC_CORES-1:0] res_ready;
  ym_cb_result_t res [DEC_CORES];
  logic [DEC_CORES-1:0] col_valid;
  logic [DEC_CORES-1:0] col_ready;
  logic [Z_MAX-1:0] col_data [DEC_CORES];
  logic [4:0] col_index [DEC_CORES];
  logic [DEC_CORES-1:0] col_last;
  logic order_push;
  logic [CORE_W-1:0] order_core;
  logic order_full;
  logic status_valid;
  logic status_ready;
  ym_cb_status_t status;
  logic done_valid;
  logic done_ready;
  ym_tb_done_t done;
  logic [TIME_W-1:0] time_now;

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
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_time(time_now),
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
    .i_order_push(order_push),
    .i_order_core(order_core),
    .o_order_full(order_full),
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

  // Output and completion writes share the master through the arbiter
  localparam logic [AXI_ID_W-1:0] ARB_IDS[2] = '{HOST_ID_OUT, HOST_ID_CMPL};

  logic [AXI_ADDR_W-1:0] arb_awaddr[2];
  logic [AXI_LEN_W-1:0] arb_awlen[2];
  logic [AXI_DATA_W-1:0] arb_wdata[2];
  logic [AXI_STRB_W-1:0] arb_wstrb[2];
  logic [1:0] arb_bresp[2];

  assign arb_awaddr = '{out_awaddr, cmpl_awaddr};
  assign arb_awlen = '{out_awlen, cmpl_awlen};
  assign arb_wdata = '{out_wdata, cmpl_wdata};
  assign arb_wstrb = '{out_wstrb, cmpl_wstrb};
  assign out_bresp = arb_bresp[0];
  assign cmpl_bresp = arb_bresp[1];

  ym_host_wr_arb #(
    .SOURCES(2),
    .SOURCE_IDS(ARB_IDS)
  ) u_arb (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_block({2{srst_quiesce}}),
    .i_awvalid({cmpl_awvalid, out_awvalid}),
    .o_awready({cmpl_awready, out_awready}),
    .i_awaddr(arb_awaddr),
    .i_awlen(arb_awlen),
    .i_wvalid({cmpl_wvalid, out_wvalid}),
    .o_wready({cmpl_wready, out_wready}),
    .i_wdata(arb_wdata),
    .i_wstrb(arb_wstrb),
    .i_wlast({cmpl_wlast, out_wlast}),
    .o_bvalid({cmpl_bvalid, out_bvalid}),
    .i_bready({cmpl_bready, out_bready}),
    .o_bresp(arb_bresp),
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

  ym_unit_axi_mem #(
    .READ(1'b0),
    .MULTI_ID(1'b1),
    .FULL_STROBES(1'b0),
    .FILL(8'hA5),
    .LAT_MAX(30)
  ) u_mem (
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
    .o_bresp(bresp),
    .i_arvalid(1'b0),
    .o_arready(),
    .i_arid('0),
    .i_araddr('0),
    .i_arlen('0),
    .i_arsize('0),
    .i_arburst('0),
    .o_rvalid(),
    .i_rready(1'b0),
    .o_rid(),
    .o_rdata(),
    .o_rresp(),
    .o_rlast()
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

  // One code block on its way through a core
  typedef struct {
    int unsigned seq;
    int unsigned blk;
    int unsigned core;
    longint ready_at;
    bit budget_en;
    bit budget_stop;
    logic [TIME_W-1:0] deadline;
    job_t job;
  } blk_t;

  // Count time from near the wrap, or hold a set value
  bit time_hold = 1'b0;

  always @(posedge clk) begin
    if (!time_hold) time_now <= time_now + 1'b1;
  end

  initial time_now = 32'hFFFF_E000;

  // Offsets of the deadline from the end time in the held-time phase
  bit edge_deadlines = 1'b0;
  int unsigned edge_pick = 0;
  logic [TIME_W-1:0] edge_diffs [8] = '{
      32'h0000_0000,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h8000_0001,
      32'h0000_0100,
      32'hFFFF_FF00
  };

  logic [TIME_W-1:0] held_times [3] = '{32'hFFFF_FFFE, 32'h0000_0001, 32'h8000_0000};

  // Late when budget_en and the signed difference is above 0
  function automatic bit late_rule(bit budget_en, logic [TIME_W-1:0] end_time, logic [TIME_W-1:0] deadline);
    return budget_en && ($signed(end_time - deadline) > 0);
  endfunction

  job_t job_q [$];
  blk_t dec_q [$];
  blk_t core_q [DEC_CORES][$];
  job_t done_q [$];
  job_t status_q [$];
  job_t all_jobs [$];
  int unsigned next_tag = 1;
  int col_gap_pct = 20;
  bit abort = 1'b0;
  int done_ready_pct = 70;
  int dispatch_pct = 50;
  int core_cap = (DEC_CORES > 1) ? 2 : 3;
  bit alternate = 1'b0;
  int unsigned turn = 0;
  int unsigned dec_lat_min [DEC_CORES];
  int unsigned dec_lat_max [DEC_CORES];
  int unsigned next_seq = 0;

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
      for (int unsigned r = 0; r < j.num_cb; r++) begin
        blk_t b;
        b.seq = 0;
        b.blk = r;
        b.core = 0;
        b.ready_at = 0;
        b.job = j;
        dec_q.push_back(b);
      end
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

  // Give every core the same decoding time range
  function automatic void set_latency(int unsigned lo, int unsigned hi);
    for (int c = 0; c < DEC_CORES; c++) begin
      dec_lat_min[c] = lo;
      dec_lat_max[c] = hi;
    end
  endfunction

  // Cores: per block the result, then the information columns. Each core drives
  // its own variables, because a simulator may merge nonblocking writes to
  // different bits of one vector from two processes.
  for (genvar g = 0; g < DEC_CORES; g++) begin : g_core
    logic res_valid_q;
    ym_cb_result_t res_q;
    logic col_valid_q;
    logic [Z_MAX-1:0] col_data_q;
    logic [4:0] col_index_q;
    logic col_last_q;

    assign res_valid[g] = res_valid_q;
    assign res[g] = res_q;
    assign col_valid[g] = col_valid_q;
    assign col_data[g] = col_data_q;
    assign col_index[g] = col_index_q;
    assign col_last[g] = col_last_q;

    task automatic decode_block(blk_t b);
      int unsigned per_blk;
      int unsigned ncols;
      ym_cb_result_t rr;
      job_t j;
      j = b.job;
      per_blk = (j.num_cb > 1) ? j.kprime - 24 : j.kprime;
      ncols = j.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS;
      while (cycle < b.ready_at) begin
        @(posedge clk);
        if (abort) return;
      end
      rr = '0;
      rr.ctx.tag = TAG_W'(j.tag);
      rr.ctx.cb_idx = CB_IDX_W'(b.blk);
      rr.ctx.num_cb = CB_IDX_W'(j.num_cb);
      rr.ctx.cb_last = (b.blk == j.num_cb - 1);
      rr.crc_ok = (b.blk % 2 == 0);
      rr.iters = ITER_CNT_W'(b.blk + 1);
      rr.budget_stop = b.budget_stop;
      rr.ctx.budget_en = b.budget_en;
      rr.ctx.deadline = b.deadline;
      res_q <= rr;
      res_valid_q <= 1'b1;
      note_offer(b.seq);
      do begin
        @(posedge clk);
        if (abort) return;
      end while (!res_ready[g]);
      res_valid_q <= 1'b0;
      for (int unsigned col = 0; col < ncols; col++) begin
        logic [Z_MAX-1:0] d;
        while ($urandom_range(
            0, 99
        ) < col_gap_pct) begin
          col_valid_q <= 1'b0;
          @(posedge clk);
          if (abort) return;
        end
        d = '0;
        for (int unsigned l = 0; l < j.zc; l++) begin
          int unsigned k;
          k = col * j.zc + l;
          if (k < per_blk) d[l] = j.stream[b.blk*per_blk+k];
          else if (k < j.kprime) d[l] = $urandom_range(0, 1);
          if (j.corrupt && b.blk == 0 && k == 3) d[l] = !d[l];
        end
        col_data_q <= d;
        col_index_q <= 5'(col);
        col_last_q <= (col == ncols - 1);
        col_valid_q <= 1'b1;
        do begin
          @(posedge clk);
          if (abort) return;
        end while (!col_ready[g]);
      end
      col_valid_q <= 1'b0;
    endtask

    // Drop the block in hand at an abort, as a reset of the core does
    initial begin
      res_valid_q = 1'b0;
      col_valid_q = 1'b0;
      forever begin
        @(posedge clk);
        if (core_q[g].size() > 0 && !abort) begin
          decode_block(core_q[g][0]);
          if (!abort) void'(core_q[g].pop_front());
        end
        if (abort) begin
          res_valid_q <= 1'b0;
          col_valid_q <= 1'b0;
        end
      end
    end
  end

  // Blocks offered by a core before an older block was offered
  int unsigned next_offer = 0;
  bit offered [int unsigned];
  int unsigned early_offers = 0;

  function automatic void note_offer(int unsigned seq);
    if (offered.exists(seq)) return;
    if (seq != next_offer) early_offers++;
    offered[seq] = 1'b1;
    while (offered.exists(
        next_offer
    )) begin
      offered.delete(next_offer);
      next_offer++;
    end
  endfunction

  initial set_latency(2, 60);

  // Dispatch order reference: blocks dispatched and not yet left, oldest first
  typedef struct {
    int unsigned seq;
    int unsigned tag;
    int unsigned blk;
    int unsigned core;
    bit budget_en;
    bit budget_stop;
    logic [TIME_W-1:0] deadline;
  } order_t;

  // Expected budget fields of each block status, in output order
  typedef struct {
    bit budget_stop;
    bit late;
    logic [TIME_W-1:0] end_time;
    logic [TIME_W-1:0] deadline;
    bit budget_en;
  } end_t;

  end_t end_q [$];

  order_t order_ref [$];
  order_t push_order;
  int unsigned held [DEC_CORES];
  int unsigned full_cycles = 0;
  int unsigned full_holds = 0;
  int unsigned head_waits = 0;
  int unsigned left_blocks = 0;

  // Check the order at the core ports, then dispatch the next block
  always @(posedge clk) begin
    if (!rst_n || srst_clear) begin
      order_push <= 1'b0;
    end else begin
      if (order_full != (DEC_CORES > 1 && order_ref.size() == ORDER_DEPTH)) begin
        $error("order_full %0d with %0d blocks dispatched", order_full, order_ref.size());
        errors++;
      end
      if (order_full) full_cycles++;
      for (int c = 0; c < DEC_CORES; c++) begin
        bit is_head;
        is_head = order_ref.size() != 0 && order_ref[0].core == c;
        if ((res_ready[c] || col_ready[c]) && !is_head) begin
          $error("core %0d got ready while not at the head of the order", c);
          errors++;
        end
        if (res_valid[c] && !is_head) head_waits++;
        if (res_valid[c] && res_ready[c]) begin
          if (!is_head || res[c].ctx.tag != TAG_W'(order_ref[0].tag)
              || res[c].ctx.cb_idx != CB_IDX_W'(order_ref[0].blk)) begin
            $error("core %0d delivered tag %0d block %0d out of dispatch order", c, res[c].ctx.tag,
                   res[c].ctx.cb_idx);
            errors++;
          end
        end
        if (col_valid[c] && col_ready[c] && col_last[c] && is_head) begin
          end_t e;
          e.budget_stop = order_ref[0].budget_stop;
          e.budget_en = order_ref[0].budget_en;
          e.deadline = order_ref[0].deadline;
          e.end_time = time_now;
          e.late = late_rule(e.budget_en, e.end_time, e.deadline);
          end_q.push_back(e);
          void'(order_ref.pop_front());
          held[c]--;
          left_blocks++;
        end
      end
      if (order_push) begin
        order_ref.push_back(push_order);
        held[push_order.core]++;
      end

      // Pick a core with room, at random or in turn
      order_push <= 1'b0;
      if (dec_q.size() > 0 && !abort && !srst_quiesce && (DEC_CORES == 1 || order_ref.size() < ORDER_DEPTH)
          && $urandom_range(
              0, 99
          ) < dispatch_pct) begin
        int pick;
        pick = -1;
        for (int c = 0; c < DEC_CORES; c++) begin
          if (held[c] < core_cap && (pick < 0 || $urandom_range(0, 1) == 1)) pick = c;
        end
        if (alternate) pick = (held[turn] < core_cap) ? int'(turn) : -1;
        if (pick >= 0) begin
          blk_t b;
          longint start;
          b = dec_q.pop_front();
          b.seq = next_seq;
          next_seq++;
          b.core = pick;
          b.budget_en = edge_deadlines || ($urandom_range(0, 3) != 0);
          b.budget_stop = ($urandom_range(0, 3) == 0);
          if (edge_deadlines) begin
            b.deadline = time_now - edge_diffs[edge_pick%8];
            edge_pick++;
          end else begin
            b.deadline = time_now + TIME_W'($urandom_range(0, 4000)) - TIME_W'(1500);
          end
          start = cycle;
          foreach (core_q[pick][k]) if (core_q[pick][k].ready_at > start) start = core_q[pick][k].ready_at;
          b.ready_at = start + $urandom_range(dec_lat_min[pick], dec_lat_max[pick]);
          core_q[pick].push_back(b);
          push_order.seq = b.seq;
          push_order.tag = b.job.tag;
          push_order.blk = b.blk;
          push_order.core = pick;
          push_order.budget_en = b.budget_en;
          push_order.budget_stop = b.budget_stop;
          push_order.deadline = b.deadline;
          order_core <= CORE_W'(pick);
          order_push <= 1'b1;
          turn = (turn + 1) % DEC_CORES;
        end
      end else if (dec_q.size() > 0 && order_full) begin
        full_holds++;
      end
    end
  end

  // Drop every block in flight, as a reset of the cores does
  task automatic drop_blocks();
    dec_q.delete();
    for (int c = 0; c < DEC_CORES; c++) begin
      core_q[c].delete();
      held[c] = 0;
    end
    order_ref.delete();
    end_q.delete();
    offered.delete();
    next_offer = next_seq;
  endtask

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
  int unsigned late_count = 0;
  int unsigned ontime_count = 0;
  int unsigned unbudgeted_past = 0;
  int unsigned wrap_late = 0;
  int unsigned wrap_ontime = 0;
  int unsigned stop_count = 0;

  // End time and deadline on opposite sides of the counter wrap
  function automatic bit straddles(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    return (a[TIME_W-1:TIME_W-4] == 4'hF && b[TIME_W-1:TIME_W-4] == 4'h0)
        || (a[TIME_W-1:TIME_W-4] == 4'h0 && b[TIME_W-1:TIME_W-4] == 4'hF);
  endfunction

  // Check the budget fields of a status against its last column
  function automatic void check_end(ym_cb_status_t st);
    end_t e;
    if (end_q.size() == 0) begin
      $error("cb_status before the last column of its block");
      errors++;
      return;
    end
    e = end_q.pop_front();
    if (st.end_time != e.end_time || st.late != e.late || st.budget_stop != e.budget_stop) begin
      $error("cb_status end %08h late %0d stop %0d, expected end %08h late %0d stop %0d (deadline %08h)",
             st.end_time, st.late, st.budget_stop, e.end_time, e.late, e.budget_stop, e.deadline);
      errors++;
    end
    if (e.budget_en && e.late) late_count++;
    if (e.budget_en && !e.late) ontime_count++;
    if (!e.budget_en && late_rule(1'b1, e.end_time, e.deadline)) unbudgeted_past++;
    if (e.budget_en && straddles(e.end_time, e.deadline)) begin
      if (e.late) wrap_late++;
      else wrap_ontime++;
    end
    if (e.budget_stop) stop_count++;
  endfunction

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
        check_end(status);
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
      if (u_mem.peek_byte(j.out_addr + n) != expected) begin
        if (bad < 5)
          $error("tag %0d byte %0d: %h, expected %h", j.tag, n, u_mem.peek_byte(j.out_addr + n), expected);
        bad++;
      end
    end
    for (int unsigned n = bytes; n < ((bytes + 63) / 64) * 64; n++) begin
      if (u_mem.peek_byte(j.out_addr + n) != 8'hA5) begin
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

  // Wait for a column taken in mid-block with a later block already dispatched
  task automatic wait_mid_block();
    longint start;
    bit mid;
    start = cycle;
    mid = 1'b0;
    while (!mid) begin
      @(posedge clk);
      for (int c = 0; c < DEC_CORES; c++) begin
        if (col_valid[c] && col_ready[c] && !col_last[c] && order_ref.size() >= 2) mid = 1'b1;
      end
      if (cycle - start > 100000) $fatal(1, "no column was taken in mid-block");
    end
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

    $display("%s: one block at each of the 51 lifting sizes", NAME);
    foreach (lifts[i]) begin
      job_t j;
      j = single_job(lifts[i], (lifts[i] <= 64) && (i % 2 == 0));
      submit(j);
    end
    wait_all();

    $display("%s: multi-block transport blocks with completion traffic", NAME);
    cmpl_target = 12;
    for (int c = 2; c <= 5; c++) begin
      job_t j;
      int unsigned kp;
      kp = 8448 - 8 * $urandom_range(0, 60);
      j = make_job(c * (kp - 24) - 24, c, kp, 384, 1'b0, place(c * (kp - 24)));
      submit(j);
    end
    wait_all();

    $display("%s: blocks that finish out of order on the cores, dispatched in turn", NAME);
    dec_lat_min[0] = 400;
    dec_lat_max[0] = 700;
    dispatch_pct = 100;
    alternate = 1'b1;
    turn = 0;
    for (int c = 5; c <= 6; c++) begin
      job_t j;
      int unsigned kp;
      kp = 8448 - 8 * $urandom_range(0, 60);
      j = make_job(c * (kp - 24) - 24, c, kp, 384, 1'b0, place(c * (kp - 24)));
      submit(j);
    end
    wait_all();
    if (DEC_CORES > 1 && (early_offers == 0 || head_waits == 0 || full_cycles == 0)) begin
      $error("no block overtook the slow core, or the order queue never filled");
      errors++;
    end
    alternate = 1'b0;
    dispatch_pct = 50;
    set_latency(2, 60);

    $display("%s: failing transport-block CRC and a descriptor error in line", NAME);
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

    $display("%s: error response on an output write", NAME);
    begin
      job_t j;
      j = make_job(3 * 8400 - 24, 3, 8424, 384, 1'b0, place(3 * 8400));
      j.exp_err = 1'b1;
      u_mem.err_wr_beat = (j.out_addr >> 6) + 20;
      submit(j);
    end
    wait_all();

    $display("%s: soft reset in mid-block with writes in flight", NAME);
    begin
      job_t j;
      int unsigned left_before;
      left_before = left_blocks;
      set_latency(20, 120);
      j = make_job(5 * 8400 - 24, 5, 8424, 384, 1'b0, place(5 * 8400));
      submit(j);
      wait (left_blocks > left_before);
      wait_mid_block();
      srst_quiesce <= 1'b1;
      abort = 1'b1;
      @(posedge clk);
      while (!axi_idle) @(posedge clk);
      srst_clear <= 1'b1;
      @(posedge clk);
      srst_clear <= 1'b0;
      srst_quiesce <= 1'b0;
      job_q.delete();
      done_q.delete();
      status_q.delete();
      end_q.delete();
      status_blk = 0;
      drop_blocks();
      @(posedge clk);
      abort = 1'b0;
      if (done_valid || status_valid || out_awvalid || out_wvalid || order_full || res_ready || col_ready) begin
        $error("outputs active after the soft reset");
        errors++;
      end
      j = make_job(8 * 300, 1, 2416, 112, 1'b0, place(2400));
      submit(j);
      j = make_job(3 * 8400 - 24, 3, 8424, 384, 1'b0, place(3 * 8400));
      submit(j);
      wait_all();
      set_latency(2, 60);
    end

    $display("%s: reset in mid-traffic, then a job in the first cycle after it", NAME);
    begin
      job_t j;
      j = make_job(4 * 8400 - 24, 4, 8424, 384, 1'b0, place(4 * 8400));
      submit(j);
      repeat (300) @(posedge clk);
      wait (cmpl_acked == cmpl_sent && !cmpl_awvalid && !cmpl_wvalid);
      abort = 1'b1;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      if (tb_ready || res_ready || col_ready || out_awvalid || out_wvalid || done_valid
          || status_valid || awvalid || wvalid || bready || out_awready || out_wready || order_full) begin
        $error("valid or ready high during reset");
        errors++;
      end
      job_q.delete();
      drop_blocks();
      done_q.delete();
      status_q.delete();
      end_q.delete();
      status_blk = 0;
      rst_n <= 1'b1;
      abort = 1'b0;
      j = make_job(8 * 200, 1, 1616, 88, 1'b0, place(1600));
      submit(j);
      wait_all();
    end

    $display("%s: held time, deadlines at the edges of the signed difference", NAME);
    begin
      foreach (held_times[h]) begin
        time_hold = 1'b1;
        time_now <= held_times[h];
        @(posedge clk);
        edge_deadlines = 1'b1;
        edge_pick = 0;
        for (int i = 0; i < 3; i++) begin
          job_t j;
          j = make_job(8 * 40, 1, 336, 16, 1'b0, place(320));
          submit(j);
          j = make_job(3 * 8400 - 24, 3, 8424, 384, 1'b0, place(3 * 8400));
          submit(j);
        end
        wait_all();
        edge_deadlines = 1'b0;
      end
      time_hold = 1'b0;
      time_now <= 32'hFFFF_F000;
    end

    $display("%s: random jobs", NAME);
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

    $display("%s: %0d outcomes, %0d block statuses, %0d completion bursts", NAME, done_count, status_count,
             cmpl_acked);
    $display("%s: %0d blocks left in dispatch order, %0d offered early, %0d cycles waiting, %0d cycles full",
             NAME, left_blocks, early_offers, head_waits, full_cycles);
    if (DEC_CORES > 1 && (early_offers == 0 || head_waits == 0 || full_cycles == 0 || full_holds == 0)) begin
      $error("out-of-order finishes, waiting cores or a full order queue were not reached");
      errors++;
    end
    $display(
        "%s: %0d late and %0d timely budgeted blocks, %0d across the wrap late and %0d timely, %0d budget stops",
        NAME, late_count, ontime_count, wrap_late, wrap_ontime, stop_count);
    if (late_count == 0 || ontime_count == 0 || wrap_late == 0 || wrap_ontime == 0 || unbudgeted_past == 0
        || stop_count == 0) begin
      $error(
          "late and timely blocks, both across the wrap, an unbudgeted past deadline or a budget stop missing");
      errors++;
    end
    if (DEC_CORES == 1 && full_cycles != 0) begin
      $error("order queue full in the one-core build");
      errors++;
    end
    if (errors != 0) $fatal(1, "%s: %0d errors", NAME, errors);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
