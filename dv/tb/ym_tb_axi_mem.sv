// AXI4 slave memory model

module ym_tb_axi_mem
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter string NAME = "mem"
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Write address
  input  logic i_awvalid,
  output logic o_awready,
  input  logic [AXI_ID_W-1:0] i_awid,
  input  logic [AXI_ADDR_W-1:0] i_awaddr,
  input  logic [AXI_LEN_W-1:0] i_awlen,
  input  logic [2:0] i_awsize,
  input  logic [1:0] i_awburst,

  // Write data
  input  logic i_wvalid,
  output logic o_wready,
  input  logic [AXI_DATA_W-1:0] i_wdata,
  input  logic [AXI_STRB_W-1:0] i_wstrb,
  input  logic i_wlast,

  // Write response
  output logic o_bvalid,
  input  logic i_bready,
  output logic [AXI_ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,

  // Read address
  input  logic i_arvalid,
  output logic o_arready,
  input  logic [AXI_ID_W-1:0] i_arid,
  input  logic [AXI_ADDR_W-1:0] i_araddr,
  input  logic [AXI_LEN_W-1:0] i_arlen,
  input  logic [2:0] i_arsize,
  input  logic [1:0] i_arburst,

  // Read data
  output logic o_rvalid,
  input  logic i_rready,
  output logic [AXI_ID_W-1:0] o_rid,
  output logic [AXI_DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast
);

  // Settings, written by the testbench before traffic starts
  int unsigned lat_min = 1;
  int unsigned lat_max = 1;
  int write_lat_min = -1;
  int write_lat_max = -1;
  int unsigned backpressure = 0;
  int unsigned write_backpressure = 0;
  int unsigned max_outstanding = 32;
  int unsigned rng = 32'h2545_F491;
  int unsigned bresp_err_at[$];
  int unsigned soft_bresp_err_at[$];
  int unsigned rresp_err_at[$];
  int rresp_err_id = -1;
  int soft_id = -1;
  bit trace = 0;

  // Holds ARREADY low while set, on top of backpressure
  bit ar_hold = 0;

  // IDs whose bursts are counted apart, each with its own error list, and the percent of
  // choices in which a read beat or write response of another ID overtakes the oldest one
  bit id_apart[2**AXI_ID_W];
  int unsigned id_bresp_err_at[2**AXI_ID_W][$];
  int unsigned id_rresp_err_at[2**AXI_ID_W][$];
  int unsigned reorder = 0;

  // Statistics since the last model reset
  longint unsigned cycle = 0;
  int unsigned write_bursts = 0;
  int unsigned counted_writes = 0;
  int unsigned soft_writes = 0;
  int unsigned read_bursts = 0;
  int unsigned counted_reads = 0;
  int unsigned write_beats = 0;
  int unsigned read_beats = 0;
  int unsigned reads_open = 0;
  int unsigned error_responses = 0;
  int unsigned id_writes[2**AXI_ID_W];
  int unsigned id_reads[2**AXI_ID_W];
  int unsigned reordered = 0;

  logic [AXI_DATA_W-1:0] mem[logic [AXI_ADDR_W-1:0]];

  ym_tb_aw_t aw_queue[$];
  ym_tb_wbeat_t w_queue[$];
  ym_tb_wbeat_t w_pending[$];
  ym_tb_bresp_t b_queue[$];
  ym_tb_rbeat_t r_queue[$];

  // Memory access for the testbench
  function automatic void clear();
    mem.delete();
  endfunction

  function automatic void put_beat(logic [AXI_ADDR_W-1:0] addr, logic [AXI_DATA_W-1:0] data);
    mem[{addr[AXI_ADDR_W-1:6], 6'b0}] = data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] get_beat(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] key;
    key = {addr[AXI_ADDR_W-1:6], 6'b0};
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void load(ym_tb_beat_file image);
    for (int i = 0; i < image.size(); i++) put_beat(image.addr[i], image.data[i]);
  endfunction

  // A write address or its data or response is still open
  function automatic bit writes_open();
    return aw_queue.size() != 0 || w_queue.size() != 0 || b_queue.size() != 0 || o_bvalid;
  endfunction

  // Cycle in which the first queued response of an ID will be issued, or -1. It holds while
  // backpressure is off and the responses are taken at once.
  function automatic longint response_cycle(logic [AXI_ID_W-1:0] id);
    longint unsigned at;
    at = cycle;
    foreach (b_queue[i]) begin
      at = b_queue[i].due > at ? b_queue[i].due : at + 1;
      if (b_queue[i].id == id) return longint'(at);
    end
    return -1;
  endfunction

  function automatic int unsigned beats_stored();
    return mem.num();
  endfunction

  // Nothing accepted is still waiting for an answer
  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && b_queue.size() == 0 &&
        r_queue.size() == 0 && !o_bvalid && !o_rvalid;
  endfunction

  // Random helpers, own generator so that every simulator sees the same sequence
  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit withhold();
    return backpressure != 0 && (next_rand() % 100) < backpressure;
  endfunction

  // Extra hold of the write address and data readies, on top of backpressure
  function automatic bit withhold_write();
    return write_backpressure != 0 && (next_rand() % 100) < write_backpressure;
  endfunction

  function automatic int unsigned latency();
    if (lat_max <= lat_min) return lat_min;
    return lat_min + next_rand() % (lat_max - lat_min + 1);
  endfunction

  // Write responses take their own latency when one is set
  function automatic int unsigned write_latency();
    if (write_lat_min < 0) return latency();
    if (write_lat_max <= write_lat_min) return write_lat_min;
    return write_lat_min + next_rand() % (write_lat_max - write_lat_min + 1);
  endfunction

  function automatic bit listed(int unsigned list[$], int unsigned index);
    foreach (list[i]) if (list[i] == index) return 1;
    return 0;
  endfunction

  // Check the burst rules of the specification
  function automatic void check_burst(string channel, logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (burst != AXI_BURST_INCR)
      note_error($sformatf("%s %s: burst type %0d is not INCR", NAME, channel, burst));
    if (size != AXI_SIZE_64B) note_error($sformatf("%s %s: size %0d is not 64 bytes", NAME, channel, size));
    if (len >= AXI_MAX_BURST)
      note_error($sformatf("%s %s: length %0d beats above 16", NAME, channel, len + 1));
    if (addr[5:0] != 0) note_error($sformatf("%s %s: address %h not 64-byte aligned", NAME, channel, addr));
    if (int'(addr[11:0]) + (int'(len) + 1) * BEAT_BYTES > 4096)
      note_error($sformatf("%s %s: burst at %h of %0d beats crosses 4 KB", NAME, channel, addr, len + 1));
  endfunction

  // Drop every transaction in flight
  function automatic void reset_state();
    aw_queue.delete();
    w_queue.delete();
    w_pending.delete();
    b_queue.delete();
    r_queue.delete();
    write_bursts = 0;
    counted_writes = 0;
    soft_writes = 0;
    read_bursts = 0;
    counted_reads = 0;
    write_beats = 0;
    read_beats = 0;
    reads_open = 0;
    error_responses = 0;
    reordered = 0;
    foreach (id_writes[i]) id_writes[i] = 0;
    foreach (id_reads[i]) id_reads[i] = 0;
  endfunction

  // Apply one answered write burst, whose beats start at the given place of the pending beats
  function automatic void commit_write(ym_tb_bresp_t response, int unsigned first);
    ym_tb_wbeat_t beat;
    logic [AXI_DATA_W-1:0] mask;
    for (int i = 0; i < int'(response.beats); i++) begin
      beat = w_pending[first];
      w_pending.delete(first);
      if (response.resp == AXI_RESP_OKAY) begin
        mask = byte_mask(beat.strb);
        put_beat(beat.addr, (get_beat(beat.addr) & ~mask) | (beat.data & mask));
      end
    end
  endfunction

  // Oldest due entry of an ID other than the head's that has no older entry of its own ID, or -1
  function automatic int overtaker_b();
    bit older[2**AXI_ID_W];
    foreach (older[i]) older[i] = 0;
    if (b_queue.size() < 2) return -1;
    older[b_queue[0].id] = 1;
    for (int i = 1; i < b_queue.size(); i++) begin
      if (!older[b_queue[i].id] && b_queue[i].due <= cycle) return i;
      older[b_queue[i].id] = 1;
    end
    return -1;
  endfunction

  function automatic int overtaker_r();
    bit older[2**AXI_ID_W];
    foreach (older[i]) older[i] = 0;
    if (r_queue.size() < 2) return -1;
    older[r_queue[0].id] = 1;
    for (int i = 1; i < r_queue.size(); i++) begin
      if (!older[r_queue[i].id] && r_queue[i].due <= cycle) return i;
      older[r_queue[i].id] = 1;
    end
    return -1;
  endfunction

  function automatic bit take_other();
    return reorder != 0 && (next_rand() % 100) < reorder;
  endfunction

  always @(posedge i_clk) begin
    ym_tb_aw_t aw;
    ym_tb_wbeat_t beat;
    ym_tb_bresp_t response;
    ym_tb_rbeat_t read_beat;
    logic [1:0] resp;
    logic [AXI_LEN_W-1:0] len;
    int pick;
    int unsigned first;

    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rlast <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_rid <= '0;
      o_rresp <= '0;
      o_rdata <= '0;
    end else begin
      cycle++;

      // Accept write addresses and data
      if (i_awvalid && o_awready) begin
        check_burst("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
        len = i_awlen < AXI_MAX_BURST ? i_awlen : AXI_LEN_W'(AXI_MAX_BURST - 1);
        aw_queue.push_back('{id: i_awid, addr: i_awaddr, len: len});
        if (trace)
          $display(
              "[tb] %s: cycle %0d write %0d at %h, %0d beats, ID %0d",
              NAME,
              cycle,
              write_bursts + aw_queue.size(),
              i_awaddr,
              i_awlen + 1,
              i_awid
          );
      end
      if (i_wvalid && o_wready) begin
        w_queue.push_back('{addr: '0, data: i_wdata, strb: i_wstrb, last: i_wlast});
        write_beats++;
      end

      // Pair each address with its data beats
      while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
        aw = aw_queue.pop_front();
        write_bursts++;
        for (int i = 0; i <= int'(aw.len); i++) begin
          beat = w_queue.pop_front();
          if (beat.last != (i == int'(aw.len)))
            note_error($sformatf(
                       "%s W: WLAST %0d on beat %0d of a %0d-beat burst at %h",
                       NAME,
                       beat.last,
                       i,
                       aw.len + 1,
                       aw.addr
                       ));
          beat.addr = aw.addr + AXI_ADDR_W'(i * BEAT_BYTES);
          w_pending.push_back(beat);
        end

        // Soft-output bursts are counted apart, because they interleave with the others by timing,
        // and so are the bursts of every ID marked apart
        id_writes[aw.id]++;
        if (soft_id >= 0 && int'(aw.id) == soft_id) begin
          soft_writes++;
          resp = listed(soft_bresp_err_at, soft_writes) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end else if (id_apart[aw.id]) begin
          resp = listed(id_bresp_err_at[aw.id], id_writes[aw.id]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end else begin
          counted_writes++;
          resp = listed(bresp_err_at, counted_writes) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
        if (resp != AXI_RESP_OKAY) begin
          error_responses++;
          $display("[tb] %s: SLVERR on write burst %0d at %h, ID %0d", NAME, write_bursts, aw.addr, aw.id);
        end
        b_queue.push_back('{id: aw.id, resp: resp, due: cycle + write_latency(), beats: aw.len + 1});
      end

      // Write responses, the data becomes visible when its response is issued. Responses of one ID
      // keep their order, those of different IDs may pass each other.
      if (!o_bvalid || i_bready) begin
        pick = (b_queue.size() > 0 && take_other()) ? overtaker_b() : -1;
        if (pick < 0 && b_queue.size() > 0 && b_queue[0].due <= cycle) pick = 0;
        if (pick >= 0 && !withhold()) begin
          first = 0;
          for (int i = 0; i < pick; i++) first += int'(b_queue[i].beats);
          if (pick != 0) reordered++;
          response = b_queue[pick];
          b_queue.delete(pick);
          commit_write(response, first);
          o_bvalid <= 1'b1;
          o_bid <= response.id;
          o_bresp <= response.resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Accept read addresses, data is taken when the address is accepted
      if (i_arvalid && o_arready) begin
        check_burst("AR", i_araddr, i_arlen, i_arsize, i_arburst);
        len = i_arlen < AXI_MAX_BURST ? i_arlen : AXI_LEN_W'(AXI_MAX_BURST - 1);
        read_bursts++;
        reads_open++;
        if (trace)
          $display(
              "[tb] %s: cycle %0d read %0d at %h, %0d beats, ID %0d",
              NAME,
              cycle,
              read_bursts,
              i_araddr,
              i_arlen + 1,
              i_arid
          );
        id_reads[i_arid]++;
        if (rresp_err_id < 0 || int'(i_arid) == rresp_err_id) counted_reads++;
        resp = ((rresp_err_id < 0 || int'(i_arid) == rresp_err_id) && listed(rresp_err_at, counted_reads)) ?
            AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (id_apart[i_arid] && listed(id_rresp_err_at[i_arid], id_reads[i_arid])) resp = AXI_RESP_SLVERR;
        if (resp != AXI_RESP_OKAY) begin
          error_responses++;
          $display("[tb] %s: SLVERR on read burst %0d at %h", NAME, counted_reads, i_araddr);
        end
        response.due = cycle + latency();
        for (int i = 0; i <= int'(len); i++) begin
          read_beat.data = resp == AXI_RESP_OKAY ?
              get_beat(i_araddr + AXI_ADDR_W'(i * BEAT_BYTES)) : READ_POISON;
          read_beat.id = i_arid;
          read_beat.resp = resp;
          read_beat.last = (i == int'(len));
          read_beat.due = response.due;
          r_queue.push_back(read_beat);
        end
      end

      // Read data in order of the addresses within an ID; beats of different IDs may interleave
      if (o_rvalid && i_rready) begin
        read_beats++;
        if (o_rlast) reads_open--;
      end
      if (!o_rvalid || i_rready) begin
        pick = (r_queue.size() > 0 && take_other()) ? overtaker_r() : -1;
        if (pick < 0 && r_queue.size() > 0 && r_queue[0].due <= cycle) pick = 0;
        if (pick >= 0 && !withhold()) begin
          if (pick != 0) reordered++;
          read_beat = r_queue[pick];
          r_queue.delete(pick);
          o_rvalid <= 1'b1;
          o_rdata <= read_beat.data;
          o_rid <= read_beat.id;
          o_rresp <= read_beat.resp;
          o_rlast <= read_beat.last;
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Ready outputs for the next cycle
      o_awready <= (aw_queue.size() + b_queue.size() < int'(max_outstanding)) && !withhold() &&
          !withhold_write();
      o_wready <= (w_queue.size() < int'(max_outstanding * AXI_MAX_BURST)) && !withhold() &&
          !withhold_write();
      o_arready <= (reads_open < max_outstanding) && !withhold() && !ar_hold;
    end
  end

endmodule
