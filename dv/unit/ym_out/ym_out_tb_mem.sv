// Behavioral host memory, write channels only

module ym_out_tb_mem
  import ym_pkg::*;
(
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
  output logic [1:0] o_bresp
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint beat;
    int len;
    longint due;
    bit err;
  } burst_t;

  // Byte storage and knobs
  byte unsigned mem [longint];
  int lat_min = 1;
  int lat_max = 30;
  int ready_pct = 80;
  longint err_beat = -1;
  int bursts_seen;
  int writes_by_id [int];

  longint now;
  burst_t aw_q [$];
  burst_t b_pend [$];
  int w_index;
  int b_pick;

  function automatic byte unsigned peek(longint a);
    return mem.exists(a) ? mem[a] : 8'hA5;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      aw_q.delete();
      b_pend.delete();
      w_index = 0;
      now = 0;
    end else begin
      now = now + 1;

      // Address with legality checks
      if (i_awvalid && o_awready) begin
        burst_t b;
        b.id = i_awid;
        b.beat = longint'(i_awaddr >> 6);
        b.len = int'(i_awlen) + 1;
        b.err = (err_beat >= 0) && (err_beat >= b.beat) && (err_beat < b.beat + b.len);
        if (b.err) err_beat = -1;
        if (i_awaddr[5:0] != '0) $error("write address not 64-byte aligned: %h", i_awaddr);
        if (i_awlen > 8'd15) $error("write burst of %0d beats", b.len);
        if (i_awsize != AXI_SIZE_64B || i_awburst != AXI_BURST_INCR) $error("bad size or type");
        if ((b.beat >> 6) != ((b.beat + b.len - 1) >> 6)) $error("burst crosses 4 KB at %h", i_awaddr);
        aw_q.push_back(b);
        bursts_seen++;
      end

      // Data behind accepted addresses
      if (i_wvalid && o_wready) begin
        if (aw_q.size() == 0) begin
          $error("write data without an address");
        end else begin
          if (!aw_q[0].err) begin
            for (int n = 0; n < AXI_STRB_W; n++) begin
              if (i_wstrb[n]) mem[(aw_q[0].beat+w_index)*64+n] = i_wdata[8*n+:8];
            end
          end
          if (i_wlast != (w_index == aw_q[0].len - 1))
            $error("WLAST at beat %0d of %0d", w_index, aw_q[0].len);
          if (i_wlast) begin
            burst_t b;
            b = aw_q.pop_front();
            b.due = now + lat_min + int'($urandom_range(0, lat_max - lat_min));
            b_pend.push_back(b);
            writes_by_id[int'(b.id)]++;
            w_index = 0;
          end else begin
            w_index++;
          end
        end
      end

      // Responses: in order per ID, in any order across IDs
      if (o_bvalid && i_bready) begin
        b_pend.delete(b_pick);
      end
      if (!o_bvalid || i_bready) begin
        int pick;
        pick = -1;
        for (int i = 0; i < b_pend.size(); i++) begin
          bit older_same_id;
          older_same_id = 1'b0;
          for (int k = 0; k < i; k++) if (b_pend[k].id == b_pend[i].id) older_same_id = 1'b1;
          if (!older_same_id && b_pend[i].due <= now && (pick < 0 || $urandom_range(0, 1) == 1)) pick = i;
        end
        if (pick >= 0) begin
          o_bvalid <= 1'b1;
          o_bid <= b_pend[pick].id;
          o_bresp <= b_pend[pick].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          b_pick = pick;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      o_awready <= ($urandom_range(0, 99) < ready_pct);
      o_wready <= (aw_q.size() > 0) && ($urandom_range(0, 99) < ready_pct);
    end
  end

endmodule
