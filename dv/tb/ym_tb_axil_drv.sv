// AXI4-Lite register driver

module ym_tb_axil_drv
  import ym_pkg::*;
  import ym_tb_pkg::*;
(
  input  logic i_clk,

  output logic o_awvalid,
  input  logic i_awready,
  output logic [AXIL_ADDR_W-1:0] o_awaddr,
  output logic o_wvalid,
  input  logic i_wready,
  output logic [AXIL_DATA_W-1:0] o_wdata,
  output logic [AXIL_DATA_W/8-1:0] o_wstrb,
  input  logic i_bvalid,
  output logic o_bready,
  input  logic [1:0] i_bresp,
  output logic o_arvalid,
  input  logic i_arready,
  output logic [AXIL_ADDR_W-1:0] o_araddr,
  input  logic i_rvalid,
  output logic o_rready,
  input  logic [AXIL_DATA_W-1:0] i_rdata,
  input  logic [1:0] i_rresp
);

  // Settings
  int unsigned delay_max = 3;
  int unsigned rng = 32'h9E37_79B9;

  // Cycle counter and the cycles of the last handshakes
  longint unsigned cycle = 0;
  longint unsigned last_ar_cycle = 0;
  longint unsigned last_aw_cycle = 0;
  longint unsigned last_w_cycle = 0;
  longint unsigned last_b_cycle = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;
  bit write_busy = 0;
  bit read_busy = 0;

  initial begin
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
    o_awaddr = '0;
    o_wdata = '0;
    o_wstrb = '0;
    o_araddr = '0;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned delay();
    return delay_max == 0 ? 0 : next_rand() % (delay_max + 1);
  endfunction

  // Drop every transfer in progress, used around a hard reset
  function automatic void reset_outputs();
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    o_bready <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready <= 1'b0;
    write_busy = 0;
    read_busy = 0;
  endfunction

  // Write with AW, W and BREADY each after its own random delay
  task automatic write32(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                         output logic [1:0] resp, input bit immediate = 0,
                         input logic [AXIL_DATA_W/8-1:0] strb = '1);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned b_delay;
    logic [1:0] resp_seen;
    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    aw_delay = immediate ? 0 : delay();
    w_delay = immediate ? 0 : delay();
    b_delay = immediate ? 0 : delay();
    if (!immediate) @(posedge i_clk);
    fork
      begin
        repeat (aw_delay) @(posedge i_clk);
        o_awvalid <= 1'b1;
        o_awaddr <= addr;
        do @(posedge i_clk); while (i_awready !== 1'b1);
        last_aw_cycle = cycle;
        o_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge i_clk);
        o_wvalid <= 1'b1;
        o_wdata <= data;
        o_wstrb <= strb;
        do @(posedge i_clk); while (i_wready !== 1'b1);
        last_w_cycle = cycle;
        o_wvalid <= 1'b0;
      end
      begin
        repeat (b_delay) @(posedge i_clk);
        o_bready <= 1'b1;
        do @(posedge i_clk); while (i_bvalid !== 1'b1);
        resp_seen = i_bresp;
        last_b_cycle = cycle;
        o_bready <= 1'b0;
      end
    join
    resp = resp_seen;
    writes++;
    write_busy = 0;
  endtask

  // Read with AR and RREADY each after its own random delay
  task automatic read32(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                        output logic [1:0] resp, input bit immediate = 0);
    int unsigned ar_delay;
    int unsigned r_delay;
    logic [AXIL_DATA_W-1:0] data_seen;
    logic [1:0] resp_seen;
    while (read_busy) @(posedge i_clk);
    read_busy = 1;
    ar_delay = immediate ? 0 : delay();
    r_delay = immediate ? 0 : delay();
    if (!immediate) @(posedge i_clk);
    fork
      begin
        repeat (ar_delay) @(posedge i_clk);
        o_arvalid <= 1'b1;
        o_araddr <= addr;
        do @(posedge i_clk); while (i_arready !== 1'b1);
        last_ar_cycle = cycle;
        o_arvalid <= 1'b0;
      end
      begin
        repeat (r_delay) @(posedge i_clk);
        o_rready <= 1'b1;
        do @(posedge i_clk); while (i_rvalid !== 1'b1);
        data_seen = i_rdata;
        resp_seen = i_rresp;
        o_rready <= 1'b0;
      end
    join
    data = data_seen;
    resp = resp_seen;
    reads++;
    read_busy = 0;
  endtask

  // Write three registers back to back with BREADY low for hold cycles after the first address.
  // The slave holds the second write, so it must stall the third on AW and W until the first
  // response is taken.
  task automatic write3_held_b(input logic [AXIL_ADDR_W-1:0] addr[3], input logic [AXIL_DATA_W-1:0] data[3],
                               input int unsigned hold);
    int unsigned answered;
    bit started;
    longint unsigned first_cycle;
    longint unsigned aw_taken[3];
    longint unsigned w_taken[3];
    longint unsigned first_b;
    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    started = 0;
    first_cycle = 0;
    first_b = 0;
    @(posedge i_clk);
    fork
      begin
        for (int i = 0; i < 3; i++) begin
          o_awvalid <= 1'b1;
          o_awaddr <= addr[i];
          do @(posedge i_clk); while (i_awready !== 1'b1);
          last_aw_cycle = cycle;
          aw_taken[i] = cycle;
          if (i == 0) begin
            first_cycle = cycle;
            started = 1;
          end
        end
        o_awvalid <= 1'b0;
      end
      begin
        for (int i = 0; i < 3; i++) begin
          o_wvalid <= 1'b1;
          o_wdata <= data[i];
          o_wstrb <= '1;
          do @(posedge i_clk); while (i_wready !== 1'b1);
          last_w_cycle = cycle;
          w_taken[i] = cycle;
        end
        o_wvalid <= 1'b0;
      end
      begin
        answered = 0;
        while (!started || cycle < first_cycle + hold) @(posedge i_clk);
        o_bready <= 1'b1;
        while (answered < 3) begin
          @(posedge i_clk);
          if (i_bvalid === 1'b1) begin
            if (i_bresp !== AXI_RESP_OKAY)
              note_error($sformatf(
                         "register write %h of a held triple got response %0d", addr[answered], i_bresp));
            if (answered == 0) first_b = cycle;
            answered++;
            last_b_cycle = cycle;
          end
        end
        o_bready <= 1'b0;
      end
    join

    // The slave holds one write besides the answered one, so the third must wait for the first B
    if (aw_taken[2] <= first_b || w_taken[2] <= first_b)
      note_error($sformatf(
                 "third held write taken in cycles %0d/%0d, not after the first response in cycle %0d",
                 aw_taken[2],
                 w_taken[2],
                 first_b
                 ));
    writes += 3;
    write_busy = 0;
  endtask

  // Checked variants
  task automatic write_ok(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    write32(addr, data, resp);
    if (resp !== AXI_RESP_OKAY)
      note_error($sformatf("register write %h = %h got response %0d", addr, data, resp));
  endtask

  task automatic read_ok(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data);
    logic [1:0] resp;
    read32(addr, data, resp);
    if (resp !== AXI_RESP_OKAY) note_error($sformatf("register read %h got response %0d", addr, resp));
  endtask

  // Offer a first write and then the same second write in every cycle, with BREADY high, until
  // stream_stop is set. Every write that completes both handshakes is noted with its cycle, and
  // every response with its cycle.
  bit stream_stop = 0;
  longint unsigned stream_taken[$];
  longint unsigned stream_answered[$];

  task automatic write_stream(input logic [AXIL_ADDR_W-1:0] first_addr,
                              input logic [AXIL_DATA_W-1:0] first_data, input logic [AXIL_ADDR_W-1:0] addr,
                              input logic [AXIL_DATA_W-1:0] data);
    int unsigned aw_count;
    int unsigned w_count;
    bit aw_now;
    bit w_now;
    while (write_busy) @(posedge i_clk);
    write_busy = 1;
    stream_taken.delete();
    stream_answered.delete();
    aw_count = 0;
    w_count = 0;
    @(posedge i_clk);
    o_awaddr <= first_addr;
    o_wdata <= first_data;
    o_wstrb <= '1;
    o_awvalid <= 1'b1;
    o_wvalid <= 1'b1;
    o_bready <= 1'b1;
    do begin
      @(posedge i_clk);
      aw_now = o_awvalid && i_awready === 1'b1;
      w_now = o_wvalid && i_wready === 1'b1;
      aw_count += 32'(aw_now);
      w_count += 32'(w_now);
      if (aw_now) o_awaddr <= addr;
      if (w_now) o_wdata <= data;
      if ((aw_now || w_now) && stream_taken.size() < (aw_count < w_count ? aw_count : w_count)) begin
        stream_taken.push_back(cycle);
        last_aw_cycle = cycle;
        last_w_cycle = cycle;
      end
      if (i_bvalid === 1'b1) begin
        stream_answered.push_back(cycle);
        last_b_cycle = cycle;
      end

      // Once stopped, end each channel after a handshake that leaves it even with the other, because
      // an offer may not be withdrawn, then collect the remaining responses
      o_awvalid <= !(stream_stop && (aw_now || !o_awvalid) && aw_count >= w_count);
      o_wvalid <= !(stream_stop && (w_now || !o_wvalid) && w_count >= aw_count);
    end while (!stream_stop || aw_count != w_count || stream_answered.size() < stream_taken.size());
    o_awvalid <= 1'b0;
    o_wvalid <= 1'b0;
    o_bready <= 1'b0;
    writes += stream_taken.size();
    write_busy = 0;
  endtask

  // A write and a read whose addresses are offered in the same cycle
  task automatic write_read_together(
      input logic [AXIL_ADDR_W-1:0] write_addr, input logic [AXIL_DATA_W-1:0] write_data,
      input logic [AXIL_ADDR_W-1:0] read_addr, output logic [AXIL_DATA_W-1:0] read_data);
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    while (write_busy || read_busy) @(posedge i_clk);
    @(posedge i_clk);
    fork
      write32(write_addr, write_data, write_resp, 1'b1);
      read32(read_addr, read_data, read_resp, 1'b1);
    join
    if (write_resp != AXI_RESP_OKAY || read_resp != AXI_RESP_OKAY)
      note_error($sformatf(
                 "paired access %h/%h got responses %0d/%0d", write_addr, read_addr, write_resp, read_resp));
  endtask

endmodule
