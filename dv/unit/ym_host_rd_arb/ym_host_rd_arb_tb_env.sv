// Host read arbiter test environment

module ym_host_rd_arb_tb_env
  import ym_pkg::*;
#(
  parameter string NAME = "three sources",
  parameter bit DEFAULT_BUILD = 1'b1,
  parameter int unsigned SOURCES = 3,
  parameter logic [AXI_ID_W-1:0] SOURCE_IDS[SOURCES] = '{4'd0, 4'd4, 4'd5},
  parameter int unsigned MAX_BEATS[SOURCES] = '{1, 1, 16}
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned STARVE_CYCLES = 400;
  localparam int unsigned DRAIN_CYCLES = 3000;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    int served;
    longint due;
  } burst_t;

  logic rst_n = 1'b0;
  logic rst_n_last = 1'b1;
  longint cycle = 0;
  int errors = 0;

  // Source side
  logic [SOURCES-1:0] block = '0;
  logic [SOURCES-1:0] arvalid = '0;
  logic [SOURCES-1:0] arready;
  logic [AXI_ADDR_W-1:0] araddr[SOURCES];
  logic [AXI_LEN_W-1:0] arlen[SOURCES];
  logic [SOURCES-1:0] rvalid;
  logic [SOURCES-1:0] rready = '0;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [SOURCES-1:0] held;

  // Master side, with the beat address standing in for the read data
  logic m_arvalid;
  logic m_arready = 1'b0;
  logic [AXI_ID_W-1:0] m_arid;
  logic [AXI_ADDR_W-1:0] m_araddr;
  logic [AXI_LEN_W-1:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic m_rvalid = 1'b0;
  logic m_rready;
  logic [AXI_ID_W-1:0] m_rid = '0;
  logic [AXI_ADDR_W-1:0] m_rtag = '0;
  logic [1:0] m_rresp = '0;
  logic m_rlast = 1'b0;

  // Read data repeats the beat address
  function automatic logic [AXI_DATA_W-1:0] beat_data(input logic [AXI_ADDR_W-1:0] tag);
    return {(AXI_DATA_W / AXI_ADDR_W) {tag}};
  endfunction

  if (DEFAULT_BUILD) begin : g_default
    ym_host_rd_arb u_dut (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_block(block),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast),
      .o_ar_held(held),
      .o_m_axi_host_arvalid(m_arvalid),
      .i_m_axi_host_arready(m_arready),
      .o_m_axi_host_arid(m_arid),
      .o_m_axi_host_araddr(m_araddr),
      .o_m_axi_host_arlen(m_arlen),
      .o_m_axi_host_arsize(m_arsize),
      .o_m_axi_host_arburst(m_arburst),
      .o_m_axi_host_arcache(m_arcache),
      .o_m_axi_host_arprot(m_arprot),
      .i_m_axi_host_rvalid(m_rvalid),
      .o_m_axi_host_rready(m_rready),
      .i_m_axi_host_rid(m_rid),
      .i_m_axi_host_rdata(beat_data(m_rtag)),
      .i_m_axi_host_rresp(m_rresp),
      .i_m_axi_host_rlast(m_rlast)
    );
  end else begin : g_param
    ym_host_rd_arb #(
      .SOURCES(SOURCES),
      .SOURCE_IDS(SOURCE_IDS)
    ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_block(block),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_araddr(araddr),
      .i_arlen(arlen),
      .o_rvalid(rvalid),
      .i_rready(rready),
      .o_rid(rid),
      .o_rdata(rdata),
      .o_rresp(rresp),
      .o_rlast(rlast),
      .o_ar_held(held),
      .o_m_axi_host_arvalid(m_arvalid),
      .i_m_axi_host_arready(m_arready),
      .o_m_axi_host_arid(m_arid),
      .o_m_axi_host_araddr(m_araddr),
      .o_m_axi_host_arlen(m_arlen),
      .o_m_axi_host_arsize(m_arsize),
      .o_m_axi_host_arburst(m_arburst),
      .o_m_axi_host_arcache(m_arcache),
      .o_m_axi_host_arprot(m_arprot),
      .i_m_axi_host_rvalid(m_rvalid),
      .o_m_axi_host_rready(m_rready),
      .i_m_axi_host_rid(m_rid),
      .i_m_axi_host_rdata(beat_data(m_rtag)),
      .i_m_axi_host_rresp(m_rresp),
      .i_m_axi_host_rlast(m_rlast)
    );
  end

  // Knobs, set by the sequence between clock edges
  bit gen = 1'b0;
  bit single_beat = 1'b0;
  int req_pct[SOURCES];
  int ar_pct = 100;
  int rvalid_pct = 100;
  int rerr_pct = 0;
  int unknown_pct = 0;
  int latency_max = 4;
  int block_pct = 0;
  int withdraw_pct = 0;
  logic [SOURCES-1:0] block_set = '0;

  // Reference state of the address channel
  bit lock_valid = 1'b0;
  int lock_src = 0;
  bit last_known = 1'b0;
  int last_src = 0;

  // Source and memory state
  burst_t issued[SOURCES][$];
  int src_beat[SOURCES];
  longint req_since[SOURCES];
  int eligible_age[SOURCES];
  int waits[SOURCES][SOURCES];
  burst_t mem_q[IDS][$];
  int cur_id = 0;
  int prev_rid = -1;
  bit prev_open = 1'b0;
  logic [AXI_ID_W-1:0] unknown_ids[$];
  longint first_cycle = -1;

  // Register stage model: the beat taken at one edge reaches its source at the next
  int stage_src = -1;
  logic [1:0] stage_resp = '0;

  // Statistics
  int made[SOURCES];
  int grants[SOURCES];
  int withdrawn[SOURCES];
  int beats_in[SOURCES];
  int bursts_done[SOURCES];
  int zero_waits[SOURCES];
  longint longest_wait[SOURCES];
  int mem_ars[IDS];
  int rotations = 0;
  int locked_blocked = 0;
  int held_cycles = 0;
  int interleaved = 0;
  int unknown_beats = 0;
  int port_beats = 0;
  int routed_beats = 0;
  int error_beats = 0;
  int reset_beats = 0;
  int ready_samples = 0;
  int resets = 0;
  int first_cycle_grants = 0;
  int blocked_master_cycles = 0;

  assign o_errors = errors;

  task automatic fail(input string msg);
    errors++;
    $error("%s: cycle %0d: %s", NAME, cycle, msg);
    if (errors > ERROR_LIMIT) $fatal(1, "FAIL ym_host_rd_arb: %s: too many errors", NAME);
  endtask

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int source_of(input logic [AXI_ID_W-1:0] id);
    for (int k = 0; k < SOURCES; k++) begin
      if (SOURCE_IDS[k] == id) return k;
    end
    return -1;
  endfunction

  function automatic int rr_next(input logic [SOURCES-1:0] eligible, input int last);
    for (int n = 1; n <= SOURCES; n++) begin
      int k;
      k = (last + n) % SOURCES;
      if (eligible[k]) return k;
    end
    return -1;
  endfunction

  function automatic bit idle();
    if (arvalid != '0 || m_rvalid) return 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      if (issued[k].size() != 0) return 1'b0;
    end
    for (int i = 0; i < IDS; i++) begin
      if (mem_q[i].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int total_grants();
    int sum;
    sum = 0;
    for (int k = 0; k < SOURCES; k++) sum += grants[k];
    return sum;
  endfunction

  // Clear every model on a reset edge
  task automatic clear_state();
    lock_valid = 1'b0;
    last_known = 1'b0;
    prev_open = 1'b0;
    if (stage_src >= 0) reset_beats++;
    stage_src = -1;
    for (int k = 0; k < SOURCES; k++) begin
      issued[k].delete();
      src_beat[k] = 0;
      eligible_age[k] = 0;
      for (int t = 0; t < SOURCES; t++) waits[k][t] = 0;
    end
    for (int i = 0; i < IDS; i++) mem_q[i].delete();
    arvalid <= '0;
    rready <= '0;
    m_arready <= 1'b0;
    m_rvalid <= 1'b0;
    block <= block_set;
  endtask

  // One clock edge: check the cycle that ends, then drive the next one
  always @(posedge i_clk) begin
    logic [SOURCES-1:0] eligible;
    logic [SOURCES-1:0] expect_arready;
    logic [SOURCES-1:0] expect_rvalid;
    logic [SOURCES-1:0] granted;
    bit expect_valid;
    bit r_free;
    int choice;
    int shown;
    int rsrc;

    if (!rst_n) begin
      // Outputs are checked once the reset edge has cleared the registers
      if (!rst_n_last) begin
        if (m_arvalid !== 1'b0) fail("host ARVALID during reset");
        if (arready !== '0) fail($sformatf("source ARREADY %b during reset", arready));
        if (held !== '0) fail($sformatf("o_ar_held %b during reset", held));
        if (rvalid !== '0) fail($sformatf("source RVALID %b during reset", rvalid));
        if (m_rready !== 1'b0) fail("host RREADY during reset");
      end
      clear_state();
    end else begin
      if (!rst_n_last) first_cycle = cycle + 1;

      // Predict the address on the master
      eligible = arvalid & ~block;
      expect_valid = lock_valid || (eligible != '0);
      shown = (m_arvalid === 1'b1) ? source_of(m_arid) : -1;
      if (lock_valid) choice = lock_src;
      else if (eligible == '0) choice = -1;
      else if (last_known) choice = rr_next(eligible, last_src);
      else if (shown >= 0 && eligible[shown]) choice = shown;
      else choice = rr_next(eligible, SOURCES - 1);

      if (m_arvalid !== expect_valid) begin
        fail($sformatf("host ARVALID %b, expected %b (block %b)", m_arvalid, expect_valid, block));
      end else if (expect_valid) begin
        if (shown != choice) begin
          fail($sformatf("ARID %0d on the master, expected source %0d (asking %b)", m_arid, choice, arvalid));
        end
        if (m_araddr !== araddr[choice] || m_arlen !== arlen[choice]) begin
          fail($sformatf("source %0d: ARADDR %h ARLEN %0d", choice, m_araddr, m_arlen));
        end
        if (m_arsize !== AXI_SIZE_64B || m_arburst !== AXI_BURST_INCR || m_arcache !== 4'b0011
            || m_arprot !== 3'b000) begin
          fail($sformatf("ARSIZE %0d ARBURST %0d ARCACHE %b", m_arsize, m_arburst, m_arcache));
        end
      end
      expect_arready = (expect_valid && m_arready) ? SOURCES'(1) << choice : '0;
      if (arready !== expect_arready) begin
        fail($sformatf("source ARREADY %b, expected %b", arready, expect_arready));
      end

      // A request stalled on the master keeps its held flag
      if ($isunknown(held)) fail($sformatf("o_ar_held %b", held));
      for (int k = 0; k < SOURCES; k++) begin
        if (lock_valid && lock_src == k && held[k] !== 1'b1) begin
          fail($sformatf("source %0d stalled on the master without o_ar_held", k));
        end
        if (held[k] === 1'b1 && !(expect_valid && choice == k)) begin
          fail($sformatf("o_ar_held of source %0d with no request of it on the master", k));
        end
      end
      held_cycles += $countones(held);
      if (lock_valid && block[lock_src]) locked_blocked++;
      if (block == '1 && m_arvalid === 1'b1 && !lock_valid) blocked_master_cycles++;

      // Take every beat from the second cycle after reset, and route it to its source one cycle later
      if (rst_n_last && m_rready !== 1'b1) fail($sformatf("host RREADY %b outside reset", m_rready));
      rsrc = (m_rvalid === 1'b1) ? source_of(m_rid) : -1;
      expect_rvalid = (stage_src >= 0) ? SOURCES'(1) << stage_src : '0;
      if (rvalid !== expect_rvalid) begin
        fail($sformatf("source RVALID %b, expected %b from the last edge", rvalid, expect_rvalid));
      end
      if ((rvalid & ~rready) != '0) fail($sformatf("beat routed to a source that is not ready: %b", rvalid));

      // Update the reference after the handshake
      if (expect_valid && m_arready) begin
        last_src = choice;
        last_known = 1'b1;
        lock_valid = 1'b0;
      end else if (expect_valid) begin
        lock_valid = 1'b1;
        lock_src = choice;
      end

      // Fairness: while a source waits unblocked, no other source is granted twice
      granted = arvalid & arready;
      if (!$onehot0(granted)) fail($sformatf("several grants in one cycle: %b", granted));
      for (int g = 0; g < SOURCES; g++) begin
        if (granted[g]) begin
          longint wait_cycles;
          grants[g]++;
          wait_cycles = cycle - req_since[g];
          if (wait_cycles == 0) zero_waits[g]++;
          if (wait_cycles > longest_wait[g]) longest_wait[g] = wait_cycles;
          if (cycle == first_cycle) first_cycle_grants++;
          if (eligible == '1) rotations++;
          for (int t = 0; t < SOURCES; t++) begin
            if (t != g && eligible[t]) begin
              waits[t][g]++;
              if (waits[t][g] > 1) fail($sformatf("source %0d granted twice while source %0d waited", g, t));
            end
          end
          for (int t = 0; t < SOURCES; t++) waits[g][t] = 0;
        end
      end
      for (int k = 0; k < SOURCES; k++) begin
        if (!eligible[k]) begin
          for (int t = 0; t < SOURCES; t++) waits[k][t] = 0;
        end
        if (eligible[k] && !granted[k]) eligible_age[k]++;
        else eligible_age[k] = 0;
        if (eligible_age[k] == STARVE_CYCLES) fail($sformatf("source %0d starved", k));
      end

      // Check each beat a source takes against its oldest read
      for (int k = 0; k < SOURCES; k++) begin
        if (rvalid[k] === 1'b1 && rready[k]) begin
          if (issued[k].size() == 0) begin
            fail($sformatf("source %0d: read beat with no read outstanding", k));
          end else begin
            logic [AXI_ADDR_W-1:0] expect_tag;
            bit expect_last;
            expect_tag = issued[k][0].addr + AXI_ADDR_W'(src_beat[k] * BEAT_BYTES);
            expect_last = (src_beat[k] == issued[k][0].beats - 1);
            if (rdata !== beat_data(expect_tag) || rlast !== expect_last) begin
              fail($sformatf("source %0d: beat %h last %b, expected %h", k, rdata[63:0], rlast, expect_tag));
            end
            if (rid !== SOURCE_IDS[k] || rresp !== stage_resp) begin
              fail($sformatf("source %0d: RID %0d RRESP %0d, expected %0d", k, rid, rresp, stage_resp));
            end
            routed_beats++;
            if (rresp != AXI_RESP_OKAY) error_beats++;
            beats_in[k]++;
            src_beat[k]++;
            if (src_beat[k] == issued[k][0].beats) begin
              void'(issued[k].pop_front());
              src_beat[k] = 0;
              bursts_done[k]++;
            end
          end
        end
      end

      // Memory: take the address
      if (m_arvalid === 1'b1 && m_arready && !$isunknown(m_arid)) begin
        burst_t b;
        b.addr = m_araddr;
        b.beats = int'(m_arlen) + 1;
        b.served = 0;
        b.due = cycle + longint'($urandom_range(latency_max, 1));
        mem_q[m_arid].push_back(b);
        mem_ars[m_arid]++;
      end

      // Memory: inject a burst of an ID that no source owns
      if (unknown_ids.size() != 0 && chance(unknown_pct)) begin
        burst_t b;
        int id;
        id = int'(unknown_ids[$urandom_range(unknown_ids.size() - 1)]);
        b.addr = {$urandom(), $urandom()};
        b.beats = $urandom_range(16, 1);
        b.served = 0;
        b.due = cycle + longint'($urandom_range(latency_max, 1));
        mem_q[id].push_back(b);
      end

      // Memory: retire the beat taken, then offer a beat of a random ID that is due
      r_free = !m_rvalid;
      stage_src = -1;
      if (m_rvalid && m_rready) begin
        stage_src = rsrc;
        stage_resp = m_rresp;
        port_beats++;
        if (prev_open && int'(m_rid) != prev_rid) interleaved++;
        prev_rid = int'(m_rid);
        prev_open = !m_rlast;
        if (rsrc < 0) unknown_beats++;
        mem_q[cur_id][0].served++;
        if (mem_q[cur_id][0].served == mem_q[cur_id][0].beats) void'(mem_q[cur_id].pop_front());
        r_free = 1'b1;
      end
      if (r_free) begin
        int due_ids[$];
        due_ids.delete();
        m_rvalid <= 1'b0;
        for (int i = 0; i < IDS; i++) begin
          if (mem_q[i].size() != 0 && mem_q[i][0].due <= cycle) due_ids.push_back(i);
        end
        if (due_ids.size() != 0 && chance(rvalid_pct)) begin
          burst_t b;
          cur_id = due_ids[$urandom_range(due_ids.size() - 1)];
          b = mem_q[cur_id][0];
          m_rvalid <= 1'b1;
          m_rid <= AXI_ID_W'(cur_id);
          m_rtag <= b.addr + AXI_ADDR_W'(b.served * BEAT_BYTES);
          m_rresp <= chance(rerr_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          m_rlast <= (b.served == b.beats - 1);
        end
      end
      m_arready <= chance(ar_pct);

      // Sources: record grants, drop blocked requests, raise new ones
      for (int k = 0; k < SOURCES; k++) begin
        bit next_valid;
        bit dropped;
        if (granted[k]) begin
          burst_t b;
          b.addr = araddr[k];
          b.beats = int'(arlen[k]) + 1;
          b.served = 0;
          b.due = 0;
          issued[k].push_back(b);
        end
        next_valid = arvalid[k] && !granted[k];
        dropped = next_valid && block[k] && !(expect_valid && choice == k) && chance(withdraw_pct);
        if (dropped) begin
          next_valid = 1'b0;
          withdrawn[k]++;
        end
        if (!next_valid && !dropped && gen && issued[k].size() < OUTSTANDING && chance(req_pct[k])) begin
          int beats;
          logic [AXI_ADDR_W-1:0] addr;
          beats = single_beat ? 1 : $urandom_range(MAX_BEATS[k], 1);
          addr = {$urandom(), $urandom()};
          addr[9:0] = 10'($urandom_range(16 - beats) * BEAT_BYTES);
          araddr[k] <= addr;
          arlen[k] <= AXI_LEN_W'(beats - 1);
          next_valid = 1'b1;
          made[k]++;
          req_since[k] = cycle + 1;
        end
        arvalid[k] <= next_valid;
        rready[k] <= 1'b1;
        if (block_pct != 0) begin
          if (chance(block_pct)) block[k] <= !block[k];
        end else begin
          block[k] <= block_set[k];
        end
      end
    end
    rst_n_last = rst_n;
    cycle++;
  end

  // Sequence helpers
  task automatic log(input string msg);
    $display("ym_host_rd_arb_tb: %s: %s", NAME, msg);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge i_clk);
  endtask

  task automatic quiet_knobs();
    gen = 1'b0;
    single_beat = 1'b0;
    for (int k = 0; k < SOURCES; k++) req_pct[k] = 0;
    ar_pct = 100;
    rvalid_pct = 100;
    rerr_pct = 0;
    unknown_pct = 0;
    latency_max = 4;
    block_pct = 0;
    withdraw_pct = 0;
    block_set = '0;
  endtask

  // Stop new requests and wait until every read has returned
  task automatic drain();
    int count;
    quiet_knobs();
    count = 0;
    while (!idle() && count < DRAIN_CYCLES) begin
      cycles(1);
      count++;
    end
    cycles(2);
    if (!idle()) fail("traffic did not drain");
    for (int k = 0; k < SOURCES; k++) begin
      if (mem_ars[SOURCE_IDS[k]] != grants[k]) begin
        fail($sformatf("source %0d: %0d grants, %0d at the memory", k, grants[k], mem_ars[SOURCE_IDS[k]]));
      end
    end
  endtask

  task automatic all_requesting(input int pct);
    for (int k = 0; k < SOURCES; k++) req_pct[k] = pct;
    gen = 1'b1;
  endtask

  // Each source alone reaches the master in the cycle it asks
  task automatic lone_sources();
    for (int k = 0; k < SOURCES; k++) begin
      int grants_before;
      int zero_before;
      log($sformatf("source %0d alone, memory always ready", k));
      grants_before = grants[k];
      zero_before = zero_waits[k];
      quiet_knobs();
      req_pct[k] = 100;
      latency_max = 2;
      gen = 1'b1;
      cycles(300);
      drain();
      if (grants[k] - grants_before < 20) fail($sformatf("source %0d alone: too few grants", k));
      if (zero_waits[k] - zero_before != grants[k] - grants_before) begin
        fail($sformatf("source %0d alone: a grant took an extra cycle", k));
      end
    end
  endtask

  // Every source asks all the time and the master takes one address a cycle
  task automatic saturated();
    int grants_before[SOURCES];
    int rotations_before;
    int phase_total;
    log("every source asking, one-beat reads, memory always ready");
    for (int k = 0; k < SOURCES; k++) grants_before[k] = grants[k];
    rotations_before = rotations;
    quiet_knobs();
    single_beat = 1'b1;
    latency_max = 1;
    all_requesting(100);
    cycles(1200);
    drain();
    phase_total = 0;
    for (int k = 0; k < SOURCES; k++) phase_total += grants[k] - grants_before[k];
    for (int k = 0; k < SOURCES; k++) begin
      log($sformatf("source %0d: %0d of %0d grants", k, grants[k] - grants_before[k], phase_total));
      if ((grants[k] - grants_before[k]) * SOURCES + SOURCES < phase_total) begin
        fail($sformatf("source %0d got less than its share under constant requests", k));
      end
    end
    if (rotations - rotations_before < phase_total / 2) fail("too few grants with every source asking");
  endtask

  // A stalled request stays on the master after its source is blocked
  task automatic lock_then_block();
    int s;
    int grants_before;
    int shown_cycles;
    s = SOURCES - 1;
    log($sformatf("source %0d stalled on the master, then blocked", s));
    quiet_knobs();
    ar_pct = 0;
    req_pct[s] = 100;
    gen = 1'b1;
    cycles(1);
    gen = 1'b0;
    cycles(3);
    if (!(m_arvalid === 1'b1 && m_arid == SOURCE_IDS[s] && held[s] === 1'b1)) begin
      fail($sformatf("stalled request of source %0d not held on the master", s));
    end
    block_set[s] = 1'b1;
    for (int k = 0; k < s; k++) req_pct[k] = 100;
    gen = 1'b1;
    cycles(2);
    shown_cycles = 0;
    repeat (20) begin
      cycles(1);
      if (m_arvalid === 1'b1 && m_arid == SOURCE_IDS[s] && held[s] === 1'b1) shown_cycles++;
    end
    if (shown_cycles != 20) fail($sformatf("blocked source %0d left the master", s));
    grants_before = grants[s];
    ar_pct = 100;
    cycles(3);
    if (grants[s] != grants_before + 1) fail($sformatf("held request of blocked source %0d not granted", s));

    log($sformatf("source %0d blocked with a new request", s));
    req_pct[s] = 100;
    ar_pct = 70;
    cycles(200);
    if (grants[s] != grants_before + 1) fail($sformatf("blocked source %0d granted", s));
    req_pct[s] = 0;
    withdraw_pct = 100;
    cycles(3);
    if (arvalid[s]) fail($sformatf("blocked request of source %0d not dropped", s));
    drain();
  endtask

  // No address while every source is blocked; waiting requests go on after
  task automatic all_blocked();
    int grants_before;
    int master_before;
    log("every source blocked with requests waiting");
    quiet_knobs();
    ar_pct = 50;
    all_requesting(100);
    cycles(50);
    block_set = '1;
    cycles(40);
    grants_before = total_grants();
    master_before = blocked_master_cycles;
    cycles(150);
    if (total_grants() != grants_before || blocked_master_cycles != master_before) begin
      fail("address granted while every source was blocked");
    end
    if (arvalid == '0) fail("no request waiting while every source was blocked");
    block_set = '0;
    cycles(60);
    if (total_grants() < grants_before + SOURCES) fail("waiting requests not granted after the block");
    drain();
  endtask

  // Random traffic with the given knobs, then drain
  task automatic random_phase(input string name, input int cycles_run, input int req, input int ar,
                              input int rv, input int rerr, input int unknown, input int latency,
                              input int block_change, input int withdraw);
    log(name);
    quiet_knobs();
    all_requesting(req);
    ar_pct = ar;
    rvalid_pct = rv;
    rerr_pct = rerr;
    unknown_pct = unknown;
    latency_max = latency;
    block_pct = block_change;
    withdraw_pct = withdraw;
    cycles(cycles_run);
    drain();
  endtask

  // Change the read channel inputs several times inside each cycle while no read is outstanding,
  // and put them back before the edge. RREADY may change only at an edge, so every sample
  // inside the cycle and the one just before the next edge must equal the one after the edge.
  task automatic ready_steady(input int count);
    logic ready_edge;
    log("RVALID and RID changing inside the cycle, no read outstanding");
    quiet_knobs();
    repeat (count) begin
      @(posedge i_clk);
      #0.1;
      ready_edge = m_rready;
      if (ready_edge !== 1'b1) fail($sformatf("host RREADY %b after the edge", ready_edge));
      for (int step = 0; step < 6; step++) begin
        m_rvalid = chance(60);
        m_rid = chance(50) ? SOURCE_IDS[$urandom_range(SOURCES - 1)] : AXI_ID_W'($urandom);
        m_rlast = chance(50);
        for (int k = 0; k < SOURCES; k++) rready[k] = chance(50);
        #0.2;
        ready_samples++;
        if (m_rready !== ready_edge) begin
          fail($sformatf("host RREADY %b inside the cycle, RVALID %b RID %0d", m_rready, m_rvalid, m_rid));
        end
      end
      m_rvalid = 1'b0;
      m_rlast = 1'b0;
      rready = '1;
      #0.1;
      if (m_rready !== ready_edge) fail($sformatf("host RREADY moved to %b before the edge", m_rready));
    end
    cycles(2);
    if (!idle() || rvalid !== '0) fail("read channel not idle after the changes inside the cycle");
  endtask

  // Reset with a request stalled on the master and reads in flight
  task automatic reset_mid_traffic(input string name, input bit block_stalled, input bit ask_first);
    int count;
    int first_before;
    log(name);
    quiet_knobs();
    all_requesting(100);
    ar_pct = 15;
    rvalid_pct = 60;
    latency_max = 30;
    count = 0;
    while (!(lock_valid && m_rvalid && total_grants() > 0) || count < 100) begin
      cycles(1);
      count++;
      if (count > 5000) break;
    end
    ar_pct = 0;
    cycles(3);
    if (!lock_valid) fail("no stalled request to reset");
    if (block_stalled) begin
      block_set[lock_src] = 1'b1;
      cycles(3);
    end
    rst_n = 1'b0;
    resets++;
    cycles(3);
    quiet_knobs();
    if (ask_first) begin
      all_requesting(100);
      first_before = first_cycle_grants;
    end
    rst_n = 1'b1;
    cycles(ask_first ? 2 : 6);
    if (ask_first && first_cycle_grants != first_before + 1) begin
      fail("no grant in the first cycle after reset");
    end
    if (!ask_first && (m_arvalid !== 1'b0 || held !== '0)) fail("request left on the master after reset");
    cycles(100);
    drain();
  endtask

  initial begin
    o_done = 1'b0;
    for (int i = 0; i < IDS; i++) begin
      if (source_of(AXI_ID_W'(i)) < 0) unknown_ids.push_back(AXI_ID_W'(i));
    end
    quiet_knobs();
    log("reset");
    cycles(4);
    rst_n = 1'b1;
    cycles(2);

    ready_steady(300);
    lone_sources();
    saturated();
    lock_then_block();
    all_blocked();
    random_phase("random requests, AR and R backpressure", 5000, 40, 60, 70, 10, 0, 40, 0, 0);
    reset_mid_traffic("reset with a stalled request and reads in flight, idle after", 1'b0, 1'b0);
    random_phase("random block mask and dropped requests", 5000, 50, 50, 80, 5, 0, 30, 2, 10);
    reset_mid_traffic("reset with a blocked stalled request, requests in the first cycle after", 1'b1, 1'b1);
    random_phase("every source asking, AR stalls", 3000, 100, 30, 90, 0, 0, 20, 0, 0);
    reset_mid_traffic("reset under traffic, requests in the first cycle after", 1'b0, 1'b1);
    random_phase("random traffic after the resets", 2000, 60, 70, 80, 10, 0, 40, 1, 20);
    random_phase("read data of IDs that no source owns", 2000, 50, 70, 80, 5, 6, 30, 1, 10);
    random_phase("back-to-back beats of every ID, memory always ready", 2000, 100, 100, 100, 10, 4, 1, 0, 0);
    ready_steady(100);

    // Totals
    for (int k = 0; k < SOURCES; k++) begin
      log($sformatf("source %0d: %0d reads, %0d beats", k, grants[k], beats_in[k]));
      log($sformatf("source %0d: %0d blocked requests dropped", k, withdrawn[k]));
      if (grants[k] < 200) fail($sformatf("source %0d: too few grants", k));
      if (withdrawn[k] == 0) fail($sformatf("source %0d never dropped a blocked request", k));
    end
    log($sformatf("%0d grants with every source asking, %0d held cycles", rotations, held_cycles));
    log($sformatf("%0d cycles stalled on the master while blocked", locked_blocked));
    log($sformatf("%0d interleaved beats, %0d of unknown IDs", interleaved, unknown_beats));
    log($sformatf("%0d beats taken, %0d routed, %0d with errors", port_beats, routed_beats, error_beats));
    log($sformatf("%0d beats lost to %0d resets", reset_beats, resets));
    log($sformatf("%0d samples of RREADY inside a cycle", ready_samples));
    if (routed_beats + unknown_beats + reset_beats != port_beats) begin
      fail("a beat taken at the port was not routed exactly once");
    end
    if (interleaved < 100) fail("too few interleaved read beats");
    if (unknown_beats < 50) fail("too few read beats of unknown IDs");
    if (error_beats < 50) fail("too few read beats with an error response");
    if (locked_blocked < 20) fail("too few stalled requests of blocked sources");
    if (first_cycle_grants < 2) fail("too few grants in the first cycle after a reset");
    o_done = 1'b1;
  end

endmodule
