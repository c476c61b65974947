// Testbench model self-test

module tb_models_tb;
  timeunit 1ns; timeprecision 1ps;

  import ym_pkg::*;
  import ym_tb_pkg::*;

  localparam int unsigned MAX_CYCLES = 200_000;
  localparam int unsigned NUM_BURSTS = 40;
  localparam int unsigned NUM_REGS = 16;

  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned rng = 32'h1234_5679;

  initial clk = 1'b0;
  always #1.5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (cycle == MAX_CYCLES) begin
      note_error($sformatf(
                 "watchdog expired: %0d read beats, %0d write responses seen", r_seen.size(), b_seen.size()));
      $fatal(1, "FAIL tb_models: %s", first_error);
    end
  end

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // AXI4 master side
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  ym_tb_axi_mem #(
    .NAME("loopback")
  ) u_mem (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awid(awid),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(AXI_SIZE_64B),
    .i_awburst(AXI_BURST_INCR),
    .i_wvalid(wvalid),
    .o_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .o_bvalid(bvalid),
    .i_bready(bready),
    .o_bid(bid),
    .o_bresp(bresp),
    .i_arvalid(arvalid),
    .o_arready(arready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arsize(AXI_SIZE_64B),
    .i_arburst(AXI_BURST_INCR),
    .o_rvalid(rvalid),
    .i_rready(rready),
    .o_rid(rid),
    .o_rdata(rdata),
    .o_rresp(rresp),
    .o_rlast(rlast)
  );

  ym_tb_axi_check #(
    .NAME("loopback"),
    .MAX_BURSTS(0)
  ) u_check (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_awvalid(awvalid),
    .i_awready(awready),
    .i_awid(awid),
    .i_awaddr(awaddr),
    .i_awlen(awlen),
    .i_awsize(AXI_SIZE_64B),
    .i_awburst(AXI_BURST_INCR),
    .i_wvalid(wvalid),
    .i_wready(wready),
    .i_wdata(wdata),
    .i_wstrb(wstrb),
    .i_wlast(wlast),
    .i_bvalid(bvalid),
    .i_bready(bready),
    .i_bid(bid),
    .i_bresp(bresp),
    .i_arvalid(arvalid),
    .i_arready(arready),
    .i_arid(arid),
    .i_araddr(araddr),
    .i_arlen(arlen),
    .i_arsize(AXI_SIZE_64B),
    .i_arburst(AXI_BURST_INCR),
    .i_rvalid(rvalid),
    .i_rready(rready),
    .i_rid(rid),
    .i_rdata(rdata),
    .i_rresp(rresp),
    .i_rlast(rlast)
  );

  // Responses collected with random ready
  logic [1:0] b_seen[$];
  logic [AXI_ID_W-1:0] b_id_seen[$];
  ym_tb_rbeat_t r_seen[$];
  longint unsigned first_r_cycle;
  int unsigned ready_gap = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready <= 1'b0;
      rready <= 1'b0;
    end else begin
      if (bvalid && bready) begin
        b_seen.push_back(bresp);
        b_id_seen.push_back(bid);
      end
      if (rvalid && rready) begin
        if (r_seen.size() == 0) first_r_cycle = cycle;
        r_seen.push_back('{data: rdata, id: rid, resp: rresp, last: rlast, due: cycle});
      end
      bready <= (next_rand() % 100) >= ready_gap;
      rready <= (next_rand() % 100) >= ready_gap;
    end
  end

  // Reference image of the memory
  logic [AXI_DATA_W-1:0] expected[logic [AXI_ADDR_W-1:0]];

  function automatic logic [AXI_DATA_W-1:0] expected_beat(logic [AXI_ADDR_W-1:0] addr);
    return expected.exists(addr) ? expected[addr] : '0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] beat;
    for (int i = 0; i < AXI_DATA_W / 32; i++) beat[32*i+:32] = next_rand();
    return beat;
  endfunction

  // One write burst, address and data in a random order
  task automatic write_burst(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, int unsigned beats,
                             bit update_expected);
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int unsigned aw_delay;
    int unsigned w_delay;
    for (int i = 0; i < int'(beats); i++) begin
      data.push_back(random_beat());
      strb.push_back((next_rand() % 4 == 0) ? {next_rand(), next_rand()} : '1);
      if (update_expected) begin
        logic [AXI_ADDR_W-1:0] a;
        logic [AXI_DATA_W-1:0] mask;
        a = addr + AXI_ADDR_W'(64 * i);
        mask = byte_mask(strb[i]);
        expected[a] = (expected_beat(a) & ~mask) | (data[i] & mask);
      end
    end
    aw_delay = next_rand() % 4;
    w_delay = next_rand() % 4;

    // Start on a fresh edge, because nonblocking writes to one signal from two forked
    // processes in one time step are not ordered in every simulator
    @(posedge clk);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        awvalid <= 1'b1;
        awid <= id;
        awaddr <= addr;
        awlen <= AXI_LEN_W'(beats - 1);
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        for (int i = 0; i < int'(beats); i++) begin
          wvalid <= 1'b1;
          wdata <= data[i];
          wstrb <= strb[i];
          wlast <= (i == int'(beats) - 1);
          do @(posedge clk); while (!wready);
        end
        wvalid <= 1'b0;
      end
    join
  endtask

  task automatic read_address(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr, int unsigned beats);
    @(posedge clk);
    arvalid <= 1'b1;
    arid <= id;
    araddr <= addr;
    arlen <= AXI_LEN_W'(beats - 1);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
  endtask

  // Random burst inside one 4 KB page
  task automatic random_burst(output logic [AXI_ADDR_W-1:0] addr, output int unsigned beats);
    int unsigned offset;
    beats = 1 + next_rand() % AXI_MAX_BURST;
    offset = next_rand() % (64 - beats + 1);
    addr = {32'h0000_0001, 20'(next_rand() % 8), 12'(offset * 64)};
  endtask

  // Register slave behind the driver
  logic s_awvalid;
  logic s_awready;
  logic [AXIL_ADDR_W-1:0] s_awaddr;
  logic s_wvalid;
  logic s_wready;
  logic [AXIL_DATA_W-1:0] s_wdata;
  logic [AXIL_DATA_W/8-1:0] s_wstrb;
  logic s_bvalid;
  logic s_bready;
  logic [1:0] s_bresp;
  logic s_arvalid;
  logic s_arready;
  logic [AXIL_ADDR_W-1:0] s_araddr;
  logic s_rvalid;
  logic s_rready;
  logic [AXIL_DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;

  ym_tb_axil_drv u_regs (
    .i_clk(clk),
    .o_awvalid(s_awvalid),
    .i_awready(s_awready),
    .o_awaddr(s_awaddr),
    .o_wvalid(s_wvalid),
    .i_wready(s_wready),
    .o_wdata(s_wdata),
    .o_wstrb(s_wstrb),
    .i_bvalid(s_bvalid),
    .o_bready(s_bready),
    .i_bresp(s_bresp),
    .o_arvalid(s_arvalid),
    .i_arready(s_arready),
    .o_araddr(s_araddr),
    .i_rvalid(s_rvalid),
    .o_rready(s_rready),
    .i_rdata(s_rdata),
    .i_rresp(s_rresp)
  );

  logic [AXIL_DATA_W-1:0] regs[NUM_REGS];
  logic aw_held;
  logic w_held;
  logic [AXIL_ADDR_W-1:0] aw_addr_held;
  logic [AXIL_DATA_W-1:0] w_data_held;
  int unsigned same_cycle_pairs = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_awready <= 1'b0;
      s_wready <= 1'b0;
      s_bvalid <= 1'b0;
      s_arready <= 1'b0;
      s_rvalid <= 1'b0;
      s_bresp <= '0;
      s_rresp <= '0;
      s_rdata <= '0;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      for (int i = 0; i < int'(NUM_REGS); i++) regs[i] <= '0;
    end else begin
      if (s_awvalid && s_arvalid) same_cycle_pairs++;

      // Address and data accepted independently
      if (s_awvalid && s_awready) begin
        aw_held <= 1'b1;
        aw_addr_held <= s_awaddr;
      end
      if (s_wvalid && s_wready) begin
        w_held <= 1'b1;
        w_data_held <= s_wdata;
      end
      s_awready <= !aw_held && !(s_awvalid && s_awready) && next_rand() % 3 != 0;
      s_wready <= !w_held && !(s_wvalid && s_wready) && next_rand() % 3 != 0;
      if (aw_held && w_held && !s_bvalid) begin
        regs[aw_addr_held[5:2]] <= w_data_held;
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_bvalid <= 1'b1;
        s_bresp <= AXI_RESP_OKAY;
      end else if (s_bvalid && s_bready) begin
        s_bvalid <= 1'b0;
      end

      // Reads
      if (s_arvalid && s_arready) begin
        s_rvalid <= 1'b1;
        s_rdata <= regs[s_araddr[5:2]];
        s_rresp <= AXI_RESP_OKAY;
        s_arready <= 1'b0;
      end else begin
        if (s_rvalid && s_rready) s_rvalid <= 1'b0;
        s_arready <= !s_rvalid && next_rand() % 2 == 0;
      end
    end
  end

  // Stream source into a sink with random ready
  logic tvalid;
  logic tready;
  logic [AXI_DATA_W-1:0] tdata;
  logic [TAG_W-1:0] tuser;
  logic tlast;
  logic [AXI_DATA_W-1:0] stream_seen[$];
  logic [TAG_W-1:0] user_seen[$];

  ym_tb_stream_src u_src (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .o_tvalid(tvalid),
    .i_tready(tready),
    .o_tdata(tdata),
    .o_tuser(tuser),
    .o_tlast(tlast)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        stream_seen.push_back(tdata);
        user_seen.push_back(tuser);
      end
      tready <= next_rand() % 2 == 0;
    end
  end

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (tvalid && !tready) |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ))
  else note_error("stream beat changed while stalled");

  // Memory model: fixed latency, strobes, error responses, outstanding reads
  task automatic test_memory();
    logic [AXI_ADDR_W-1:0] addr[$];
    int unsigned beats[$];
    logic [AXI_ADDR_W-1:0] a;
    int unsigned n;
    int unsigned total_beats;
    int unsigned index;
    longint unsigned start;

    // Fixed 120-cycle latency, first read beat
    u_mem.lat_min = 120;
    u_mem.lat_max = 120;
    u_mem.put_beat(64'h40, 512'h1234);
    @(posedge clk);
    start = cycle;
    read_address(4'd3, 64'h40, 1);
    while (r_seen.size() == 0) @(posedge clk);
    if (first_r_cycle - start < 120 || first_r_cycle - start > 125)
      note_error($sformatf("fixed latency: read data after %0d cycles", first_r_cycle - start));
    if (r_seen[0].data != 512'h1234 || r_seen[0].id != 4'd3 || !r_seen[0].last)
      note_error("fixed latency: wrong read beat");
    $display("[tb_models] fixed latency: first beat after %0d cycles", first_r_cycle - start);
    r_seen.delete();

    // Random traffic with backpressure, third write and read bursts answered with SLVERR
    u_mem.lat_min = 1;
    u_mem.lat_max = 40;
    u_mem.backpressure = 50;
    ready_gap = 30;
    u_mem.bresp_err_at.push_back(3);
    u_mem.rresp_err_at.push_back(3);
    for (int i = 0; i < int'(NUM_BURSTS); i++) begin
      random_burst(a, n);
      addr.push_back(a);
      beats.push_back(n);
      write_burst(4'(i), a, n, i != 2);
    end
    while (b_seen.size() < NUM_BURSTS) @(posedge clk);
    foreach (b_seen[i]) begin
      if (b_seen[i] != ((i == 2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY))
        note_error($sformatf("write burst %0d: response %0d", i + 1, b_seen[i]));
      if (b_id_seen[i] != 4'(i)) note_error($sformatf("write burst %0d: ID %0d", i + 1, b_id_seen[i]));
    end
    $display("[tb_models] %0d write bursts answered", b_seen.size());

    // Read every burst back, all addresses issued before the data is drained
    total_beats = 0;
    for (int i = 0; i < int'(NUM_BURSTS); i++) begin
      read_address(4'(i), addr[i], beats[i]);
      total_beats += beats[i];
    end
    while (r_seen.size() < total_beats) @(posedge clk);
    index = 0;
    for (int i = 0; i < int'(NUM_BURSTS); i++) begin
      for (int k = 0; k < int'(beats[i]); k++) begin
        a = addr[i] + AXI_ADDR_W'(64 * k);
        if (i == 1) begin
          if (r_seen[index].resp != AXI_RESP_SLVERR || r_seen[index].data != READ_POISON)
            note_error("read burst 3: no injected error response");
        end else if (r_seen[index].resp != AXI_RESP_OKAY || r_seen[index].data != expected_beat(a)) begin
          note_error($sformatf("read %h: data or response differ", a));
        end
        if (r_seen[index].last != (k == int'(beats[i]) - 1) || r_seen[index].id != 4'(i))
          note_error($sformatf("read burst %0d beat %0d: RLAST or ID wrong", i, k));
        index++;
      end
    end
    foreach (expected[key]) begin
      if (u_mem.get_beat(key) != expected[key]) note_error($sformatf("backdoor read %h differs", key));
    end
    if (!u_mem.idle()) note_error("memory model not idle after the traffic");
    $display("[tb_models] %0d beats read back, %0d beats stored", total_beats, u_mem.beats_stored());
  endtask

  // Register driver against the slave above
  task automatic test_registers();
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] values[NUM_REGS];
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < int'(NUM_REGS); i++) begin
        values[i] = next_rand();
        u_regs.write_ok(AXIL_ADDR_W'(4 * i), values[i]);
      end
      for (int i = 0; i < int'(NUM_REGS); i++) begin
        u_regs.read_ok(AXIL_ADDR_W'(4 * i), data);
        if (data != values[i]) note_error($sformatf("register %0d reads %h, written %h", i, data, values[i]));
      end
    end
    u_regs.write_read_together(12'h008, 32'hCAFE_F00D, 12'h00C, data);
    if (data != values[3]) note_error("paired read returned the wrong register");
    u_regs.read_ok(12'h008, data);
    if (data != 32'hCAFE_F00D) note_error("paired write lost");
    if (same_cycle_pairs == 0) note_error("no write and read address offered in one cycle");
    $display("[tb_models] %0d register writes and %0d reads", u_regs.writes, u_regs.reads);
  endtask

  // Stream source with gaps and a pause
  task automatic test_stream();
    ym_tb_beat_file packets;
    int unsigned sent_at_pause;
    packets = new();
    for (int i = 0; i < 50; i++) begin
      packets.user.push_back(TAG_W'(i / 10));
      packets.last.push_back(i % 10 == 9);
      packets.data.push_back(random_beat());
    end
    u_src.gap = 40;
    u_src.pause_at = 23;
    u_src.load(packets);
    while (u_src.sent < 23) @(posedge clk);
    repeat (50) @(posedge clk);
    sent_at_pause = stream_seen.size();
    if (sent_at_pause != 23) note_error($sformatf("stream paused after %0d beats", sent_at_pause));
    u_src.pause_at = -1;
    while (u_src.pending() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    if (stream_seen.size() != 50) note_error($sformatf("%0d stream beats seen", stream_seen.size()));
    foreach (stream_seen[i]) begin
      if (stream_seen[i] != packets.data[i] || user_seen[i] != packets.user[i])
        note_error($sformatf("stream beat %0d differs", i));
    end
    if (u_src.packets != 5) note_error($sformatf("%0d packets counted", u_src.packets));
    $display("[tb_models] %0d stream beats, pause held at %0d", stream_seen.size(), sent_at_pause);
  endtask

  // Case-file parsing
  task automatic test_files();
    ym_tb_config cfg;
    ym_tb_beat_file file;
    string scratch;
    int fd;
    scratch = "build";
    void'($value$plusargs("scratch=%s", scratch));
    fd = $fopen({scratch, "/tb_models_config.txt"}, "w");
    if (fd == 0) begin
      note_error($sformatf("cannot write into %s", scratch));
      return;
    end
    $fdisplay(fd, "desc_base 0x100000000\nnum_jobs 3\ninject harq_bresp_err 3\ndesc_rresp_err 2");
    $fclose(fd);
    cfg = new();
    if (!cfg.load({scratch, "/tb_models_config.txt"})) note_error("config not read");
    if (cfg.get("desc_base", 0) != 64'h1_0000_0000 || cfg.get("num_jobs", 0) != 3)
      note_error("config values wrong");
    if (cfg.inject.size() != 2 || cfg.inject[0].kind != "harq_bresp_err" ||
        cfg.inject[0].index != 3 || cfg.inject[1].kind != "desc_rresp_err" ||
        cfg.inject[1].index != 2)
      note_error("inject lines wrong");
    fd = $fopen({scratch, "/tb_models_expect.hex"}, "w");
    $fdisplay(fd, "1000 000000000000ffff %0128h", {480'h0, 32'hAABB_CCDD});
    $fclose(fd);
    file = new();
    if (file.load(
            {scratch, "/tb_models_expect.hex"}, FILE_EXPECT
        ) != 1 || file.addr[0] != 64'h1000 || file.mask[0] != 64'hFFFF || file.data[0][31:0] != 32'hAABB_CCDD)
      note_error("expectation file read wrong");
    if (file.load({scratch, "/tb_models_absent.hex"}, FILE_EXPECT) != -1) note_error("absent file not seen");
    $display("[tb_models] case files parsed");
  endtask

  initial begin
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    test_files();
    test_memory();
    test_registers();
    test_stream();
    if (error_count != 0) $fatal(1, "FAIL tb_models: %s (%0d errors)", first_error, error_count);
    $display("PASS tb_models");
    $finish;
  end

endmodule
