// Host read arbiter

module ym_host_rd_arb
  import ym_pkg::*;
#(
  parameter int unsigned SOURCES = 3,
  parameter logic [AXI_ID_W-1:0] SOURCE_IDS[SOURCES] = '{HOST_ID_DESC, HOST_ID_ENC_DESC, HOST_ID_PAYLOAD}
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic [SOURCES-1:0] i_block,

  // Sources
  input  logic [SOURCES-1:0] i_arvalid,
  output logic [SOURCES-1:0] o_arready,
  input  logic [AXI_ADDR_W-1:0] i_araddr[SOURCES],
  input  logic [AXI_LEN_W-1:0] i_arlen[SOURCES],
  output logic [SOURCES-1:0] o_rvalid,
  /* verilator lint_off UNUSEDSIGNAL */
  // The source readies are read only by the checks
  input  logic [SOURCES-1:0] i_rready,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [AXI_ID_W-1:0] o_rid,
  output logic [AXI_DATA_W-1:0] o_rdata,
  output logic [1:0] o_rresp,
  output logic o_rlast,
  output logic [SOURCES-1:0] o_ar_held,

  // Host master read channels
  output logic o_m_axi_host_arvalid,
  input  logic i_m_axi_host_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_host_arlen,
  output logic [2:0] o_m_axi_host_arsize,
  output logic [1:0] o_m_axi_host_arburst,
  output logic [3:0] o_m_axi_host_arcache,
  output logic [2:0] o_m_axi_host_arprot,
  input  logic i_m_axi_host_rvalid,
  output logic o_m_axi_host_rready,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input  logic [1:0] i_m_axi_host_rresp,
  input  logic i_m_axi_host_rlast
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  // Pass the chosen source's address through without a register, so that a lone request
  // reaches the master in the cycle its source raises it. Every source holds its request in
  // a register until it is taken, and the choice stays locked while the master stalls it.
  logic held_r;
  logic [SOURCE_W-1:0] held_source_r;
  logic [SOURCE_W-1:0] last_grant_r;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] after_last;
  logic [SOURCES-1:0] request_after;
  logic [SOURCES-1:0] pick_from;
  logic [SOURCES-1:0] pick;
  logic [SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_source;
  logic ar_take;

  assign request = i_arvalid & ~i_block;

  // Give the first priority to the source after the last one granted
  always_comb begin
    for (int k = 0; k < SOURCES; k++) after_last[k] = (k > int'(last_grant_r));
  end

  assign request_after = request & after_last;
  assign pick_from = (request_after != '0) ? request_after : request;
  assign pick = pick_from & (~pick_from + 1'b1);

  // Keep a stalled request on the master, even if its source is blocked meanwhile
  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      grant[k] = held_r ? (held_source_r == SOURCE_W'(k)) : pick[k];
    end
  end

  always_comb begin
    grant_source = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (grant[k]) grant_source = SOURCE_W'(k);
    end
  end

  assign o_m_axi_host_arvalid = held_r || (request != '0);

  // Show source 0 while nobody is granted
  always_comb begin
    o_m_axi_host_arid = SOURCE_IDS[0];
    o_m_axi_host_araddr = i_araddr[0];
    o_m_axi_host_arlen = i_arlen[0];
    for (int k = 1; k < SOURCES; k++) begin
      if (grant[k]) begin
        o_m_axi_host_arid = SOURCE_IDS[k];
        o_m_axi_host_araddr = i_araddr[k];
        o_m_axi_host_arlen = i_arlen[k];
      end
    end
  end

  assign o_m_axi_host_arsize = AXI_SIZE_64B;
  assign o_m_axi_host_arburst = AXI_BURST_INCR;
  assign o_m_axi_host_arcache = 4'b0011;
  assign o_m_axi_host_arprot = 3'b000;
  assign o_arready = i_m_axi_host_arready ? grant : '0;
  assign o_ar_held = held_r ? grant : '0;
  assign ar_take = o_m_axi_host_arvalid && i_m_axi_host_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
      held_source_r <= '0;
      last_grant_r <= '0;
    end else begin
      held_r <= o_m_axi_host_arvalid && !i_m_axi_host_arready;
      held_source_r <= grant_source;
      if (ar_take) last_grant_r <= grant_source;
    end
  end

  // Take every beat into a register stage and route it by ID from there. Every source has room
  // for all beats of its reads, so RREADY needs no source ready and is held high from the cycle
  // after reset. Data of an unknown ID is taken and dropped.
  logic rready_r;
  logic r_take;
  logic [SOURCES-1:0] r_match;
  logic [SOURCES-1:0] r_route_r;
  logic [AXI_ID_W-1:0] rid_r;
  logic [AXI_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic rlast_r;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) r_match[k] = (i_m_axi_host_rid == SOURCE_IDS[k]);
  end

  assign o_m_axi_host_rready = rready_r;
  assign r_take = i_m_axi_host_rvalid && rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
      r_route_r <= '0;
    end else begin
      rready_r <= 1'b1;
      r_route_r <= r_take ? r_match : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      rid_r <= i_m_axi_host_rid;
      rdata_r <= i_m_axi_host_rdata;
      rresp_r <= i_m_axi_host_rresp;
      rlast_r <= i_m_axi_host_rlast;
    end
  end

  assign o_rvalid = r_route_r;
  assign o_rid = rid_r;
  assign o_rdata = rdata_r;
  assign o_rresp = rresp_r;
  assign o_rlast = rlast_r;

`ifndef SYNTHESIS
  initial begin
    for (int k = 0; k < SOURCES; k++) begin
      for (int j = 0; j < k; j++) begin
        if (SOURCE_IDS[j] == SOURCE_IDS[k])
          $error("sources %0d and %0d share AXI ID %0d", j, k, SOURCE_IDS[k]);
      end
    end
  end

  // Count the bursts each source has outstanding until their last beat reaches it
  logic [7:0] outstanding_r[SOURCES];
  logic [SOURCES-1:0] r_last_taken;

  assign r_last_taken = rlast_r ? o_rvalid : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SOURCES; k++) outstanding_r[k] <= '0;
    end else begin
      for (int k = 0; k < SOURCES; k++) begin
        outstanding_r[k] <= outstanding_r[k] + 8'(o_arready[k] && i_arvalid[k]) - 8'(r_last_taken[k]);
      end
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_arvalid && !i_m_axi_host_arready |=> o_m_axi_host_arvalid
      && $stable(
      o_m_axi_host_arid
  ) && $stable(
      o_m_axi_host_araddr
  ) && $stable(
      o_m_axi_host_arlen
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_m_axi_host_arvalid && !o_m_axi_host_rready && o_arready == '0
      && o_rvalid == '0);
  a_r_one_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rvalid));

  for (genvar k = 0; k < SOURCES; k++) begin : g_source_checks
    logic [AXI_ADDR_W+AXI_LEN_W-1:0] fields;
    assign fields = {i_araddr[k], i_arlen[k]};

    // Keep the previous cycle's request in flops, because the coverage build evaluated $past
    // and $stable of an element of a source array wrongly
    logic wait_r;
    logic block_r;
    logic [$bits(fields)-1:0] fields_r;

    always_ff @(posedge i_clk) begin
      wait_r <= i_rst_n && i_arvalid[k] && !o_arready[k];
      block_r <= i_block[k];
      fields_r <= fields;
    end

    // A source keeps its request until it is taken, unless it was blocked
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_r |-> block_r || (i_arvalid[k] && fields == fields_r));
    a_held_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_held[k] |-> i_arvalid[k]);
    a_new_grant_unblocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[k] && !held_r |-> !i_block[k]);
    a_outstanding_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_last_taken[k] |-> outstanding_r[k] != '0);
    a_beats_to_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid[k] |-> outstanding_r[k] != '0);

    // A source takes every beat routed to it, because it asked only for beats it has room for
    a_routed_beat_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid[k] |-> i_rready[k]);
  end
`endif

endmodule
