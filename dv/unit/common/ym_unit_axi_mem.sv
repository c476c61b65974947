// Unit testbench AXI slave memory

module ym_unit_axi_mem
  import ym_pkg::*;
#(
  parameter bit READ = 1'b1,
  parameter bit MULTI_ID = 1'b0,
  parameter bit FULL_STROBES = 1'b1,
  parameter logic [7:0] FILL = 8'h00,
  parameter int LAT_MAX = 40
) (
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic i_awvalid,
  output logic o_awready,
  input  logic [AXI_ID_W-1:0] i_awid,
  input  logic [AXI_ADDR_W-1:0] i_awaddr,
  input  logic [AXI_LEN_W-1:0] i_awlen,
  input  logic [2:0] i_awsize,
  input  logic [1:0] i_awburst,
  input  logic i_wvalid,
  output logic o_wready,
  input  logic [AXI_DATA_W-1:0] i_wdata,
  input  logic [AXI_STRB_W-1:0] i_wstrb,
  input  logic i_wlast,
  output logic o_bvalid,
  input  logic i_bready,
  output logic [AXI_ID_W-1:0] o_bid,
  output logic [1:0] o_bresp,
  input  logic i_arvalid,
  output logic o_arready,
  input  logic [AXI_ID_W-1:0] i_arid,
  input  logic [AXI_ADDR_W-1:0] i_araddr,
  input  logic [AXI_LEN_W-1:0] i_arlen,
  input  logic [2:0] i_arsize,
  input  logic [1:0] i_arburst,
  output logic o_rvalid,
  input  logic i_rready,
  output logic [AXI_ID_W-1:0] o_rid,
  output logic [AXI_DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast
);

  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint beat;
    int len;
    longint due;
    bit err;
  } burst_t;

  // Storage by beat and knobs, set by the testbench
  beat_t mem [longint];
  int lat_min = 1;
  int lat_max = LAT_MAX;
  int wr_lat_min = -1;
  int wr_lat_max = -1;
  int ready_pct = 80;
  int valid_pct = 90;
  longint err_rd_beat = -1;
  longint err_wr_beat = -1;
  int err_wr_skip = 0;
  bit rd_err_beats [longint];

  // Statistics
  int rd_out;
  int wr_out;
  int rd_out_max;
  int wr_out_max;
  longint rd_beats;
  longint wr_beats;
  longint first_busy = -1;
  longint last_busy;
  int bursts_seen;
  int writes_by_id [int];

  longint now;
  burst_t rq [$];
  burst_t wq [$];
  burst_t bq [$];
  int r_index;
  int w_index;
  int b_pick;

  function automatic beat_t peek(longint a);
    return mem.exists(a) ? mem[a] : {AXI_STRB_W{FILL}};
  endfunction

  function automatic byte unsigned peek_byte(longint a);
    beat_t b;
    b = peek(a >> 6);
    return b[8*(a%64)+:8];
  endfunction

  function automatic void poke(longint a, beat_t d);
    mem[a] = d;
  endfunction

  function automatic bit hits(longint first, int len, longint target);
    return (target >= first) && (target < first + len);
  endfunction

  function automatic int latency();
    return lat_min + int'($urandom_range(0, lat_max - lat_min));
  endfunction

  // Write responses take the read latency unless a write latency of their own is set
  function automatic int wr_latency();
    if (wr_lat_min < 0) return latency();
    return wr_lat_min + int'($urandom_range(0, wr_lat_max - wr_lat_min));
  endfunction

  // Check burst legality at the address handshake
  function automatic void check_burst(string kind, logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    longint first;
    longint last;
    first = longint'(addr >> 6);
    last = first + longint'(len);
    if (addr[5:0] != 6'h0) $error("%s burst address not 64-byte aligned: %h", kind, addr);
    if (len > 8'd15) $error("%s burst longer than 16 beats: %0d", kind, len + 1);
    if (size != AXI_SIZE_64B) $error("%s burst size %0d", kind, size);
    if (burst != AXI_BURST_INCR) $error("%s burst type %0d", kind, burst);
    if ((first >> 4) != (last >> 4)) $error("%s burst crosses 1 KB at %h", kind, addr);
  endfunction

  // Oldest due response of an ID with no older response waiting, picked at random among the IDs
  function automatic int pick_response();
    int pick;
    pick = -1;
    for (int i = 0; i < bq.size(); i++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int k = 0; k < i; k++) if (bq[k].id == bq[i].id) older_same_id = 1'b1;
      if (!older_same_id && bq[i].due <= now && (pick < 0 || $urandom_range(0, 1) == 1)) pick = i;
    end
    return pick;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_bvalid <= 1'b0;
      rq.delete();
      wq.delete();
      bq.delete();
      r_index = 0;
      w_index = 0;
      rd_out = 0;
      wr_out = 0;
      now = 0;
    end else begin
      now = now + 1;

      // Read address
      if (READ && i_arvalid && o_arready) begin
        burst_t b;
        check_burst("read", i_araddr, i_arlen, i_arsize, i_arburst);
        b.id = i_arid;
        b.beat = longint'(i_araddr >> 6);
        b.len = int'(i_arlen) + 1;
        b.due = now + latency();
        b.err = (err_rd_beat >= 0) && hits(b.beat, b.len, err_rd_beat);
        if (b.err) begin
          err_rd_beat = -1;
          for (int i = 0; i < b.len; i++) rd_err_beats[b.beat+i] = 1'b1;
        end
        rq.push_back(b);
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
        if (first_busy < 0) first_busy = now;
      end

      // Read data, in order
      if (READ && o_rvalid && i_rready) begin
        rd_beats++;
        last_busy = now;
        if (o_rlast) begin
          void'(rq.pop_front());
          r_index = 0;
          rd_out--;
        end else begin
          r_index++;
        end
      end
      if (READ && (!o_rvalid || i_rready)) begin
        if (rq.size() > 0 && rq[0].due <= now && ($urandom_range(0, 99) < valid_pct)) begin
          o_rvalid <= 1'b1;
          o_rid <= rq[0].id;
          o_rdata <= peek(rq[0].beat + r_index);
          o_rresp <= rq[0].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          o_rlast <= (r_index == rq[0].len - 1);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Write address
      if (i_awvalid && o_awready) begin
        burst_t b;
        check_burst("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        b.id = i_awid;
        b.beat = longint'(i_awaddr >> 6);
        b.len = int'(i_awlen) + 1;
        b.err = (err_wr_beat >= 0) && hits(b.beat, b.len, err_wr_beat);
        // Let the first err_wr_skip bursts over the beat pass
        if (b.err && (err_wr_skip > 0)) begin
          err_wr_skip--;
          b.err = 1'b0;
        end else if (b.err) begin
          err_wr_beat = -1;
        end
        wq.push_back(b);
        bursts_seen++;
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
        if (first_busy < 0) first_busy = now;
      end

      // Write data by strobe; a failed burst leaves the memory untouched
      if (i_wvalid && o_wready) begin
        if (wq.size() == 0) begin
          $error("write data ahead of its address");
        end else begin
          if (FULL_STROBES && i_wstrb != '1) $error("partial write strobe");
          if (!wq[0].err) begin
            beat_t d;
            d = peek(wq[0].beat + w_index);
            for (int n = 0; n < AXI_STRB_W; n++) if (i_wstrb[n]) d[8*n+:8] = i_wdata[8*n+:8];
            mem[wq[0].beat+w_index] = d;
          end
          wr_beats++;
          last_busy = now;
          if (i_wlast != (w_index == wq[0].len - 1)) $error("WLAST at beat %0d of %0d", w_index, wq[0].len);
          if (i_wlast) begin
            burst_t b;
            b = wq.pop_front();
            b.due = now + wr_latency();
            bq.push_back(b);
            writes_by_id[int'(b.id)]++;
            w_index = 0;
          end else begin
            w_index++;
          end
        end
      end

      // Write response, in order or in order per ID
      if (o_bvalid && i_bready) begin
        bq.delete(b_pick);
        wr_out--;
      end
      if (!o_bvalid || i_bready) begin
        int pick;
        if (MULTI_ID) pick = pick_response();
        else pick = (bq.size() > 0 && bq[0].due <= now && ($urandom_range(0, 99) < valid_pct)) ? 0 : -1;
        if (pick >= 0) begin
          o_bvalid <= 1'b1;
          o_bid <= bq[pick].id;
          o_bresp <= bq[pick].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          b_pick = pick;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      if (READ) o_arready <= ($urandom_range(0, 99) < ready_pct);
      o_awready <= ($urandom_range(0, 99) < ready_pct);
      // Take write data only behind an accepted address, as a slave may
      o_wready <= (wq.size() > 0) && ($urandom_range(0, 99) < ready_pct);
    end
  end

  // One ID is expected unless responses are ordered per ID
  always @(posedge i_clk) begin
    if (!MULTI_ID && i_rst_n && READ && i_arvalid && i_arid != '0) $error("unexpected ARID %0d", i_arid);
    if (!MULTI_ID && i_rst_n && i_awvalid && i_awid != '0) $error("unexpected AWID %0d", i_awid);
  end

endmodule
