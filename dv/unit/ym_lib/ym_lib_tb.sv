// Library module testbench

module ym_lib_tb;
  import ym_pkg::*;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int errors = 0;

  always #1.5 clk = ~clk;

  // FIFO, skid buffer and RAM wrapper instances
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic [WIDTH-1:0] fifo_in_data;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [WIDTH-1:0] fifo_out_data;
  logic [2:0] fifo_count;
  logic skid_out_valid;
  logic skid_out_ready;
  logic [WIDTH-1:0] skid_out_data;

  ym_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(5)
  ) u_fifo (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_clr(1'b0),
    .i_valid(fifo_in_valid),
    .o_ready(fifo_in_ready),
    .i_data(fifo_in_data),
    .o_valid(fifo_out_valid),
    .i_ready(fifo_out_ready),
    .o_data(fifo_out_data),
    .o_count(fifo_count)
  );

  ym_skid #(
    .WIDTH(WIDTH)
  ) u_skid (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_clr(1'b0),
    .i_valid(fifo_out_valid),
    .o_ready(fifo_out_ready),
    .i_data(fifo_out_data),
    .o_valid(skid_out_valid),
    .i_ready(skid_out_ready),
    .o_data(skid_out_data)
  );

  logic ram_we;
  logic ram_re;
  logic [6:0] ram_waddr;
  logic [6:0] ram_raddr;
  logic [99:0] ram_wdata;
  logic [99:0] ram_rdata;
  logic [99:0] ram_ref [100];
  logic [99:0] ram_expect;
  logic ram_check;
  logic sp_en;
  logic sp_we;
  logic [6:0] sp_addr;
  logic [299:0] sp_wdata;
  logic [299:0] sp_rdata;
  logic [299:0] sp_ref [100];
  logic [299:0] sp_expect;
  logic sp_check;

  ym_ram_1r1w #(
    .WIDTH(100),
    .DEPTH(100)
  ) u_ram (
    .i_clk(clk),
    .i_we(ram_we),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_re(ram_re),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata)
  );

  ym_ram_1rw #(
    .WIDTH(300),
    .DEPTH(100)
  ) u_sp_ram (
    .i_clk(clk),
    .i_en(sp_en),
    .i_we(sp_we),
    .i_addr(sp_addr),
    .i_wdata(sp_wdata),
    .o_rdata(sp_rdata)
  );

  // Drive a counting stream through FIFO and skid buffer
  logic [WIDTH-1:0] next_out;
  int received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_in_valid <= 1'b0;
      fifo_in_data <= '0;
      skid_out_ready <= 1'b0;
    end else begin
      if (fifo_in_valid && fifo_in_ready) fifo_in_data <= fifo_in_data + 1'b1;
      if (!fifo_in_valid || fifo_in_ready) fifo_in_valid <= ($urandom_range(0, 3) != 0);
      skid_out_ready <= ($urandom_range(0, 2) != 0);
    end
  end

  // Check order of the data stream
  always @(posedge clk) begin
    if (!rst_n) begin
      next_out <= '0;
      received <= 0;
    end else if (skid_out_valid && skid_out_ready) begin
      if (skid_out_data != next_out) begin
        $error("stream out of order: %0d, expected %0d", skid_out_data, next_out);
        errors++;
      end
      next_out <= skid_out_data + 1'b1;
      received <= received + 1;
    end
  end

  // Random RAM traffic against a reference array
  always @(posedge clk) begin
    if (!rst_n) begin
      ram_we <= 1'b0;
      ram_re <= 1'b0;
      ram_check <= 1'b0;
      sp_en <= 1'b0;
      sp_check <= 1'b0;
    end else begin
      ram_we <= ($urandom_range(0, 1) != 0);
      ram_waddr <= 7'($urandom_range(0, 99));
      ram_wdata <= {$urandom(), $urandom(), $urandom(), $urandom()};
      ram_re <= ($urandom_range(0, 1) != 0);
      ram_raddr <= 7'($urandom_range(0, 99));
      if (ram_we) ram_ref[ram_waddr] <= ram_wdata;
      ram_check <= ram_re && !(ram_we && ram_waddr == ram_raddr) && !$isunknown(ram_ref[ram_raddr]);
      ram_expect <= ram_ref[ram_raddr];
      if (ram_check && ram_rdata !== ram_expect) begin
        $error("1r1w read mismatch");
        errors++;
      end
      sp_en <= ($urandom_range(0, 3) != 0);
      sp_we <= ($urandom_range(0, 1) != 0);
      sp_addr <= 7'($urandom_range(0, 99));
      sp_wdata <= {10{$urandom()}};
      if (sp_en && sp_we) sp_ref[sp_addr] <= sp_wdata;
      sp_check <= sp_en && !sp_we && !$isunknown(sp_ref[sp_addr]);
      sp_expect <= sp_ref[sp_addr];
      if (sp_check && sp_rdata !== sp_expect) begin
        $error("1rw read mismatch");
        errors++;
      end
    end
  end

  // Host write arbiter with five sources and the AXI IDs of the encoder's two. Each source holds
  // every beat of a burst it asks for, so its data runs without a pause from the first beat to the last.
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SRC_PENDING = 6;
  localparam int unsigned ARB_CYCLES = 8000;
  localparam logic [AXI_ID_W-1:0] SRC_IDS[SOURCES] = '{4'd1, 4'd2, 4'd3, 4'd6, 4'd7};

  logic [SOURCES-1:0] src_block;
  logic [SOURCES-1:0] src_awvalid;
  logic [SOURCES-1:0] src_awready;
  logic [AXI_ADDR_W-1:0] src_awaddr[SOURCES];
  logic [AXI_LEN_W-1:0] src_awlen[SOURCES];
  logic [SOURCES-1:0] src_wvalid;
  logic [SOURCES-1:0] src_wready;
  logic [AXI_DATA_W-1:0] src_wdata[SOURCES];
  logic [AXI_STRB_W-1:0] src_wstrb[SOURCES];
  logic [SOURCES-1:0] src_wlast;
  logic [SOURCES-1:0] src_bvalid;
  logic [SOURCES-1:0] src_bready;
  logic [1:0] src_bresp[SOURCES];

  logic m_awvalid;
  logic m_awready;
  logic [AXI_ID_W-1:0] m_awid;
  logic [AXI_ADDR_W-1:0] m_awaddr;
  logic [AXI_LEN_W-1:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_DATA_W-1:0] m_wdata;
  logic [AXI_STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [AXI_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;

  ym_host_wr_arb #(
    .SOURCES(SOURCES),
    .SOURCE_IDS(SRC_IDS)
  ) u_arb (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_block(src_block),
    .i_awvalid(src_awvalid),
    .o_awready(src_awready),
    .i_awaddr(src_awaddr),
    .i_awlen(src_awlen),
    .i_wvalid(src_wvalid),
    .o_wready(src_wready),
    .i_wdata(src_wdata),
    .i_wstrb(src_wstrb),
    .i_wlast(src_wlast),
    .o_bvalid(src_bvalid),
    .i_bready(src_bready),
    .o_bresp(src_bresp),
    .o_m_axi_host_awvalid(m_awvalid),
    .i_m_axi_host_awready(m_awready),
    .o_m_axi_host_awid(m_awid),
    .o_m_axi_host_awaddr(m_awaddr),
    .o_m_axi_host_awlen(m_awlen),
    .o_m_axi_host_awsize(m_awsize),
    .o_m_axi_host_awburst(m_awburst),
    .o_m_axi_host_awcache(m_awcache),
    .o_m_axi_host_awprot(m_awprot),
    .o_m_axi_host_wvalid(m_wvalid),
    .i_m_axi_host_wready(m_wready),
    .o_m_axi_host_wdata(m_wdata),
    .o_m_axi_host_wstrb(m_wstrb),
    .o_m_axi_host_wlast(m_wlast),
    .i_m_axi_host_bvalid(m_bvalid),
    .o_m_axi_host_bready(m_bready),
    .i_m_axi_host_bid(m_bid),
    .i_m_axi_host_bresp(m_bresp)
  );

  typedef struct {
    int source;
    int index;
    int len;
    logic [AXI_ADDR_W-1:0] addr;
  } burst_t;

  // Source-side state: bursts asked for and not dropped, beats sent, responses taken
  int req_pct = 50;
  int bp_pct = 20;
  bit arb_run = 1'b0;
  bit withdraw_blocked = 1'b0;
  int src_made[SOURCES];
  int src_granted[SOURCES];
  int src_withdrawn[SOURCES];
  int src_beats_sent[SOURCES];
  int src_beat[SOURCES];
  int src_resp[SOURCES];
  burst_t src_q[SOURCES][$];
  logic [1:0] resp_expect[SOURCES][$];
  int grants[SOURCES];
  int blocked_grants = 0;
  int waits[SOURCES][SOURCES];
  int full_rotations = 0;

  function automatic int source_of(input logic [AXI_ID_W-1:0] id);
    for (int k = 0; k < SOURCES; k++) begin
      if (SRC_IDS[k] == id) return k;
    end
    return -1;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_data(input int source, input int index, input int beat);
    return {16{source[7:0], index[15:0], beat[7:0]}};
  endfunction

  function automatic logic [AXI_STRB_W-1:0] beat_strobes(input int source, input int index);
    return AXI_STRB_W'(index * 7 + source);
  endfunction

  function automatic logic [AXI_DATA_W+AXI_STRB_W:0] expect_beat(input burst_t b, input int beat);
    return {beat == b.len - 1, beat_strobes(b.source, b.index), beat_data(b.source, b.index, beat)};
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Source models. A blocked source keeps its request waiting, or drops it as its clear would.
  always @(posedge clk) begin
    if (!rst_n) begin
      src_awvalid <= '0;
      src_bready <= '0;
      for (int k = 0; k < SOURCES; k++) begin
        src_made[k] = 0;
        src_granted[k] = 0;
        src_withdrawn[k] = 0;
        src_beat[k] = 0;
        src_resp[k] = 0;
        src_q[k].delete();
        resp_expect[k].delete();
      end
    end else begin
      for (int k = 0; k < SOURCES; k++) begin
        // Ask for a new burst once the last one is granted
        if (src_awvalid[k] && src_awready[k]) begin
          src_granted[k]++;
          src_awvalid[k] <= 1'b0;
        end else if (src_awvalid[k] && src_block[k] && withdraw_blocked) begin
          void'(src_q[k].pop_back());
          src_made[k]--;
          src_withdrawn[k]++;
          src_awvalid[k] <= 1'b0;
        end else if (!src_awvalid[k] && arb_run && src_q[k].size() < SRC_PENDING && chance(req_pct)) begin
          burst_t b;
          b.source = k;
          b.index = src_made[k];
          b.len = $urandom_range(16, 1);
          b.addr = {32'(k), 20'($urandom), 12'd0};
          src_q[k].push_back(b);
          src_made[k]++;
          src_awvalid[k] <= 1'b1;
          src_awaddr[k] <= b.addr;
          src_awlen[k] <= AXI_LEN_W'(b.len - 1);
        end

        // Send the beats of the granted bursts in order
        if (src_wvalid[k] && src_wready[k]) begin
          src_beats_sent[k]++;
          if (src_wlast[k]) begin
            void'(src_q[k].pop_front());
            src_beat[k] = 0;
          end else begin
            src_beat[k]++;
          end
        end

        // Take responses
        if (src_bvalid[k] && src_bready[k]) begin
          if (resp_expect[k].size() == 0) begin
            $error("source %0d: response without a burst", k);
            errors++;
          end else begin
            if (src_bresp[k] != resp_expect[k][0]) begin
              $error("source %0d: response %0d, expected %0d", k, src_bresp[k], resp_expect[k][0]);
              errors++;
            end
            void'(resp_expect[k].pop_front());
          end
          src_resp[k]++;
        end
        src_bready[k] <= 1'b1;
      end
    end
  end

  // Offer the beats of granted bursts only; a burst still asked for is the last in its queue
  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      int granted;
      granted = src_q[k].size() - int'(src_awvalid[k]);
      src_wvalid[k] = rst_n && granted > 0;
      src_wdata[k] = '0;
      src_wstrb[k] = '1;
      src_wlast[k] = 1'b0;
      if (granted > 0) begin
        src_wdata[k] = beat_data(k, src_q[k][0].index, src_beat[k]);
        src_wstrb[k] = beat_strobes(k, src_q[k][0].index);
        src_wlast[k] = (src_beat[k] == src_q[k][0].len - 1);
      end
    end
  end

  // Round robin: while an unblocked source waits, every other source is granted at most once
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < SOURCES; t++) begin
        grants[t] = 0;
        for (int k = 0; k < SOURCES; k++) waits[t][k] = 0;
      end
    end else begin
      if ((src_awvalid & src_awready) != '0) begin
        if (!$onehot(src_awvalid & src_awready)) begin
          $error("several grants in one cycle: %b", src_awvalid & src_awready);
          errors++;
        end
        if ((src_awready & src_block) != '0) begin
          $error("grant to a blocked source: %b", src_awready & src_block);
          errors++;
        end
        if ((src_awvalid & ~src_block) == '1) full_rotations++;
        if (src_block != '0) blocked_grants++;
        for (int k = 0; k < SOURCES; k++) begin
          if (src_awready[k]) begin
            grants[k]++;
            for (int t = 0; t < SOURCES; t++) begin
              waits[k][t] = 0;
              if (t != k && src_awvalid[t] && !src_block[t]) begin
                waits[t][k]++;
                if (waits[t][k] > 1) begin
                  $error("source %0d granted twice while source %0d waited", k, t);
                  errors++;
                end
              end
            end
          end
        end
      end
      for (int t = 0; t < SOURCES; t++) begin
        if (src_block[t]) begin
          for (int k = 0; k < SOURCES; k++) waits[t][k] = 0;
        end
      end
    end
  end

  // Host memory: random ready, responses reordered across IDs and kept in order per ID
  burst_t aw_seen[$];
  logic [AXI_DATA_W+AXI_STRB_W:0] w_seen[$];
  longint b_due[SOURCES][$];
  logic [1:0] b_resp[SOURCES][$];
  longint arb_cycle = 0;
  bit b_rst_last = 1'b0;
  int b_stage = -1;
  logic [1:0] b_stage_resp;
  int b_routed = 0;
  int bready_samples = 0;
  int m_beat = 0;
  int m_granted[SOURCES];
  int beats_checked = 0;
  bit in_burst = 1'b0;

  always @(posedge clk) begin
    arb_cycle <= arb_cycle + 1;
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready <= 1'b0;
      m_bvalid <= 1'b0;
      b_stage = -1;
      if (b_rst_last && m_bready !== 1'b0) begin
        $error("host BREADY %b during reset", m_bready);
        errors++;
      end
      aw_seen.delete();
      w_seen.delete();
      m_beat = 0;
      in_burst = 1'b0;
      for (int k = 0; k < SOURCES; k++) begin
        m_granted[k] = 0;
        b_due[k].delete();
        b_resp[k].delete();
      end
    end else begin
      // Match each address with the next burst of its source
      if (m_awvalid && m_awready) begin
        int k;
        burst_t b;
        k = source_of(m_awid);
        if (k < 0) begin
          $error("unknown AWID %0d", m_awid);
          errors++;
        end else begin
          b.source = k;
          b.index = m_granted[k];
          b.len = int'(m_awlen) + 1;
          b.addr = m_awaddr;
          if (m_awaddr[AXI_ADDR_W-1:32] != 32'(k) || m_awsize != AXI_SIZE_64B || m_awburst != AXI_BURST_INCR) begin
            $error("source %0d burst %0d: address %h or attributes", k, b.index, m_awaddr);
            errors++;
          end
          m_granted[k]++;
          aw_seen.push_back(b);
        end
      end

      // Beats of one burst never pause once the first one is out
      if (in_burst && !m_wvalid) begin
        $error("host write data paused inside a burst");
        errors++;
      end
      if (m_wvalid && m_wready) begin
        w_seen.push_back({m_wlast, m_wstrb, m_wdata});
        in_burst = !m_wlast;
      end

      // Pair beats with addresses in order
      while (aw_seen.size() != 0 && w_seen.size() != 0) begin
        burst_t b;
        b = aw_seen[0];
        if (w_seen[0] != expect_beat(b, m_beat)) begin
          $error("source %0d burst %0d beat %0d: data, strobes or last differ", b.source, b.index, m_beat);
          errors++;
        end
        void'(w_seen.pop_front());
        beats_checked++;
        m_beat++;
        if (m_beat == b.len) begin
          logic [1:0] resp;
          m_beat = 0;
          resp = ($urandom_range(9) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          b_due[b.source].push_back(arb_cycle + $urandom_range(60, 2));
          b_resp[b.source].push_back(resp);
          resp_expect[b.source].push_back(resp);
          void'(aw_seen.pop_front());
        end
      end

      // BREADY is high from the second cycle after reset, and each response reaches its source
      // from the register stage at the next edge
      if (!b_rst_last && m_bready !== 1'b1) begin
        $error("host BREADY %b outside reset", m_bready);
        errors++;
      end
      if (src_bvalid !== ((b_stage >= 0) ? SOURCES'(1) << b_stage : '0)) begin
        $error("source BVALID %b, expected source %0d from the last edge", src_bvalid, b_stage);
        errors++;
      end else if (b_stage >= 0) begin
        b_routed++;
        if (src_bresp[b_stage] !== b_stage_resp) begin
          $error("source %0d: BRESP %0d, expected %0d", b_stage, src_bresp[b_stage], b_stage_resp);
          errors++;
        end
      end
      b_stage = (m_bvalid && m_bready) ? source_of(m_bid) : -1;
      b_stage_resp = m_bresp;

      // Send one due response, picking the ID at random
      if (m_bvalid && m_bready) m_bvalid <= 1'b0;
      if (!m_bvalid || m_bready) begin
        int first;
        first = $urandom_range(SOURCES - 1);
        for (int n = 0; n < SOURCES; n++) begin
          int k;
          k = (first + n) % SOURCES;
          if (b_due[k].size() != 0 && b_due[k][0] <= arb_cycle) begin
            m_bvalid <= 1'b1;
            m_bid <= SRC_IDS[k];
            m_bresp <= b_resp[k][0];
            void'(b_due[k].pop_front());
            void'(b_resp[k].pop_front());
            break;
          end
        end
      end
      m_awready <= ($urandom_range(99) >= bp_pct);
      m_wready <= ($urandom_range(99) >= bp_pct);
    end
    b_rst_last = !rst_n;
  end

  task automatic arb_phase(input string name, input int cycles, input int req, input int bp);
    $display("ym_lib_tb: arbiter, %s", name);
    req_pct = req;
    bp_pct = bp;
    arb_run = 1'b1;
    repeat (cycles) @(posedge clk);
    arb_run = 1'b0;
    bp_pct = 0;
    repeat (400) @(posedge clk);
  endtask

  // Change BVALID and BID several times inside each cycle while no burst is open, and put them
  // back before the edge. BREADY may change only at an edge, so every sample inside the cycle
  // and the one just before the next edge must equal the one after the edge.
  task automatic bready_steady(input int count);
    logic ready_edge;
    $display("ym_lib_tb: arbiter, BVALID and BID changing inside the cycle, no burst open");
    repeat (count) begin
      @(posedge clk);
      #0.1;
      ready_edge = m_bready;
      if (ready_edge !== 1'b1) begin
        $error("host BREADY %b after the edge", ready_edge);
        errors++;
      end
      for (int step = 0; step < 6; step++) begin
        m_bvalid = ($urandom_range(99) < 60);
        m_bid = ($urandom_range(1) == 0) ? SRC_IDS[$urandom_range(SOURCES - 1)] : AXI_ID_W'($urandom);
        m_bresp = 2'($urandom);
        src_bready = SOURCES'($urandom);
        #0.2;
        bready_samples++;
        if (m_bready !== ready_edge) begin
          $error("host BREADY %b inside the cycle, BVALID %b BID %0d", m_bready, m_bvalid, m_bid);
          errors++;
        end
      end
      m_bvalid = 1'b0;
      src_bready = '1;
      #0.1;
      if (m_bready !== ready_edge) begin
        $error("host BREADY %b before the edge", m_bready);
        errors++;
      end
    end
    repeat (2) @(posedge clk);
    if (src_bvalid !== '0) begin
      $error("source BVALID %b after the changes inside the cycle", src_bvalid);
      errors++;
    end
  endtask

  task automatic arb_check();
    int total;
    total = 0;
    for (int k = 0; k < SOURCES; k++) begin
      total += src_made[k];
      if (src_made[k] != src_granted[k] || src_granted[k] != m_granted[k]
          || src_granted[k] != src_resp[k] || src_q[k].size() != 0) begin
        $error("source %0d: %0d bursts asked, %0d granted, %0d on the master, %0d responses", k, src_made[k],
               src_granted[k], m_granted[k], src_resp[k]);
        errors++;
      end
      $display("ym_lib_tb: arbiter, source %0d (ID %0d): %0d bursts, %0d withdrawn", k, SRC_IDS[k],
               grants[k], src_withdrawn[k]);
    end
    $display("ym_lib_tb: arbiter, %0d bursts, %0d beats", total, beats_checked);
    $display("ym_lib_tb: arbiter, %0d responses routed", b_routed);
    $display("ym_lib_tb: arbiter, %0d samples of BREADY inside a cycle", bready_samples);
    if (b_routed != total) begin
      $error("%0d responses routed for %0d bursts", b_routed, total);
      errors++;
    end
    $display("ym_lib_tb: arbiter, %0d grants with every source waiting, %0d while some were blocked",
             full_rotations, blocked_grants);
    if (full_rotations < 100 || blocked_grants < 100 || grants[SOURCES-1] == 0) begin
      $error("too few contended grants");
      errors++;
    end
    for (int k = 0; k < SOURCES; k++) begin
      if (src_withdrawn[k] == 0) begin
        $error("source %0d never dropped a blocked request", k);
        errors++;
      end
    end
  endtask

  initial begin
    src_block = '0;
    $display("ym_lib_tb: reset");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("ym_lib_tb: running %0d cycles of random traffic", CYCLES);
    repeat (CYCLES) @(posedge clk);
    if (received < CYCLES / 4) begin
      $error("too few transfers: %0d", received);
      errors++;
    end

    bready_steady(300);
    arb_phase("five saturated sources", ARB_CYCLES, 100, 0);
    arb_phase("random requests and backpressure", ARB_CYCLES, 30, 30);

    // Block two sources in mid-traffic, as a soft reset of one direction does: their granted
    // bursts complete, their waiting requests get no grant and are dropped, and the others run on
    $display("ym_lib_tb: arbiter, sources 3 and 4 blocked under traffic");
    req_pct = 60;
    bp_pct = 20;
    arb_run = 1'b1;
    repeat (300) @(posedge clk);
    src_block = 5'b11000;
    repeat (2000) @(posedge clk);
    withdraw_blocked = 1'b1;
    @(posedge clk);
    withdraw_blocked = 1'b0;
    src_block = '0;
    repeat (1000) @(posedge clk);

    $display("ym_lib_tb: arbiter, sources 0 to 2 blocked under traffic");
    src_block = 5'b00111;
    repeat (2000) @(posedge clk);
    withdraw_blocked = 1'b1;
    @(posedge clk);
    withdraw_blocked = 1'b0;
    src_block = '0;
    repeat (1000) @(posedge clk);
    arb_run = 1'b0;
    bp_pct = 0;
    repeat (400) @(posedge clk);

    // No grant while every source is blocked; waiting requests are granted afterwards
    $display("ym_lib_tb: arbiter, every source blocked with requests waiting");
    req_pct = 100;
    arb_run = 1'b1;
    repeat (50) @(posedge clk);
    src_block = '1;
    arb_run = 1'b0;
    repeat (200) @(posedge clk);
    src_block = '0;
    repeat (600) @(posedge clk);
    arb_check();
    if (errors == 0) $display("PASS ym_lib");
    else $fatal(1, "FAIL ym_lib: %0d errors", errors);
    $finish;
  end

endmodule
