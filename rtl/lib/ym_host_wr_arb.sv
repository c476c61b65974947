// Host write arbiter

module ym_host_wr_arb
  import ym_pkg::*;
#(
  parameter int unsigned SOURCES = 3,
  parameter logic [AXI_ID_W-1:0] SOURCE_IDS [SOURCES] = '{HOST_ID_OUT, HOST_ID_CMPL, HOST_ID_SOFT}
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic [SOURCES-1:0] i_block,

  // Sources
  input  logic [SOURCES-1:0] i_awvalid,
  output logic [SOURCES-1:0] o_awready,
  input  logic [AXI_ADDR_W-1:0] i_awaddr [SOURCES],
  input  logic [AXI_LEN_W-1:0] i_awlen [SOURCES],
  input  logic [SOURCES-1:0] i_wvalid,
  output logic [SOURCES-1:0] o_wready,
  input  logic [AXI_DATA_W-1:0] i_wdata [SOURCES],
  input  logic [AXI_STRB_W-1:0] i_wstrb [SOURCES],
  input  logic [SOURCES-1:0] i_wlast,
  output logic [SOURCES-1:0] o_bvalid,
  /* verilator lint_off UNUSEDSIGNAL */
  // The source readies are read only by the checks
  input  logic [SOURCES-1:0] i_bready,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [1:0] o_bresp [SOURCES],

  // Host master write channels
  output logic o_m_axi_host_awvalid,
  input  logic i_m_axi_host_awready,
  output logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_host_awlen,
  output logic [2:0] o_m_axi_host_awsize,
  output logic [1:0] o_m_axi_host_awburst,
  output logic [3:0] o_m_axi_host_awcache,
  output logic [2:0] o_m_axi_host_awprot,
  output logic o_m_axi_host_wvalid,
  input  logic i_m_axi_host_wready,
  output logic [AXI_DATA_W-1:0] o_m_axi_host_wdata,
  output logic [AXI_STRB_W-1:0] o_m_axi_host_wstrb,
  output logic o_m_axi_host_wlast,
  input  logic i_m_axi_host_bvalid,
  output logic o_m_axi_host_bready,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input  logic [1:0] i_m_axi_host_bresp
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned W_W = AXI_DATA_W + AXI_STRB_W + 1;

  // Round-robin grant of whole bursts
  logic aw_valid_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [AXI_LEN_W-1:0] aw_len_r;
  logic [SOURCE_W-1:0] last_grant_r;
  logic aw_free;
  logic order_ready;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] after_last;
  logic [SOURCES-1:0] request_after;
  logic [SOURCES-1:0] pick_from;
  logic [SOURCES-1:0] grant;
  logic grant_any;
  logic [SOURCE_W-1:0] grant_source;

  // A blocked source gets no new burst. Its request may be left waiting, and is dropped when
  // the source is cleared.
  assign request = i_awvalid & ~i_block;
  assign aw_free = (!aw_valid_r || i_m_axi_host_awready) && order_ready && i_rst_n;

  // Give the first priority to the source after the last one granted
  always_comb begin
    for (int k = 0; k < SOURCES; k++) after_last[k] = (k > int'(last_grant_r));
  end

  assign request_after = request & after_last;
  assign pick_from = (request_after != '0) ? request_after : request;
  assign grant = aw_free ? (pick_from & (~pick_from + 1'b1)) : '0;
  assign grant_any = |grant;
  assign o_awready = grant;

  always_comb begin
    grant_source = '0;
    for (int k = 0; k < SOURCES; k++) begin
      if (grant[k]) grant_source = SOURCE_W'(k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      last_grant_r <= '0;
    end else begin
      if (grant_any) begin
        aw_valid_r <= 1'b1;
        last_grant_r <= grant_source;
      end else if (i_m_axi_host_awready) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SOURCES; k++) begin
      if (grant[k]) begin
        aw_id_r <= SOURCE_IDS[k];
        aw_addr_r <= i_awaddr[k];
        aw_len_r <= i_awlen[k];
      end
    end
  end

  assign o_m_axi_host_awvalid = aw_valid_r;
  assign o_m_axi_host_awid = aw_id_r;
  assign o_m_axi_host_awaddr = aw_addr_r;
  assign o_m_axi_host_awlen = aw_len_r;
  assign o_m_axi_host_awsize = AXI_SIZE_64B;
  assign o_m_axi_host_awburst = AXI_BURST_INCR;
  assign o_m_axi_host_awcache = 4'b0011;
  assign o_m_axi_host_awprot = '0;

  // Write data in grant order
  logic order_valid;
  logic [SOURCE_W-1:0] order_head;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  ym_fifo #(
    .WIDTH(SOURCE_W),
    .DEPTH(ORDER_DEPTH)
  ) u_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(1'b0),
    .i_valid(grant_any),
    .o_ready(order_ready),
    .i_data(grant_source),
    .o_valid(order_valid),
    .i_ready(order_pop),
    .o_data(order_head),
    .o_count(order_count)
  );

  logic w_in_valid;
  logic w_in_ready;
  logic [W_W-1:0] w_in;
  logic [W_W-1:0] w_out;
  logic w_out_last;
  logic [SOURCES-1:0] w_turn;

  // Select the source at the head of the grant order
  always_comb begin
    w_turn = '0;
    w_in_valid = 1'b0;
    w_in = {i_wdata[0], i_wstrb[0], i_wlast[0]};
    for (int k = 0; k < SOURCES; k++) begin
      if (order_head == SOURCE_W'(k)) begin
        w_turn[k] = order_valid;
        w_in_valid = order_valid && i_wvalid[k];
        w_in = {i_wdata[k], i_wstrb[k], i_wlast[k]};
      end
    end
  end

  assign o_wready = w_in_ready ? w_turn : '0;
  assign order_pop = w_in_valid && w_in_ready && w_in[0];

  ym_skid #(
    .WIDTH(W_W)
  ) u_w_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(1'b0),
    .i_valid(w_in_valid),
    .o_ready(w_in_ready),
    .i_data(w_in),
    .o_valid(o_m_axi_host_wvalid),
    .i_ready(i_m_axi_host_wready),
    .o_data(w_out)
  );

  assign {o_m_axi_host_wdata, o_m_axi_host_wstrb, w_out_last} = w_out;

  // Qualify the last flag, whose skid register has no reset
  assign o_m_axi_host_wlast = o_m_axi_host_wvalid && w_out_last;

  // Take every response into a register stage and route it by ID from there. Every source
  // accepts its responses at once, so BREADY needs no source ready and is held high from the
  // cycle after reset. An unknown ID goes to source 0.
  logic bready_r;
  logic b_take;
  logic [SOURCES-1:0] b_match;
  logic [SOURCES-1:0] b_route;
  logic [SOURCES-1:0] b_route_r;
  logic [1:0] bresp_r;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) b_match[k] = (i_m_axi_host_bid == SOURCE_IDS[k]);
    b_route = b_match;
    if (b_match == '0) b_route[0] = 1'b1;
  end

  assign o_m_axi_host_bready = bready_r;
  assign b_take = i_m_axi_host_bvalid && bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
      b_route_r <= '0;
    end else begin
      bready_r <= 1'b1;
      b_route_r <= b_take ? b_route : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) bresp_r <= i_m_axi_host_bresp;
  end

  assign o_bvalid = b_route_r;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) o_bresp[k] = bresp_r;
  end

`ifndef SYNTHESIS
  initial begin
    for (int k = 0; k < SOURCES; k++) begin
      for (int j = 0; j < k; j++) begin
        if (SOURCE_IDS[j] == SOURCE_IDS[k])
          $error("sources %0d and %0d share AXI ID %0d", j, k, SOURCE_IDS[k]);
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_awvalid && !i_m_axi_host_awready |=>
      o_m_axi_host_awvalid && $stable(
      o_m_axi_host_awaddr
  ) && $stable(
      o_m_axi_host_awlen
  ) && $stable(
      o_m_axi_host_awid
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_wvalid && !i_m_axi_host_wready |=>
      o_m_axi_host_wvalid && $stable(
      o_m_axi_host_wdata
  ) && $stable(
      o_m_axi_host_wlast
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);
  a_last_grant_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(last_grant_r) < SOURCES);
  a_order_head_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_valid |-> 32'(order_head) < SOURCES);
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= $bits(order_count)'(ORDER_DEPTH));
  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_axi_host_bvalid |-> b_match != '0);
  a_b_one_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bvalid));
  a_b_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_m_axi_host_bready && o_bvalid == '0);

  // Every source takes each response routed to it in the cycle it is offered
  a_routed_response_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bvalid & ~i_bready) == '0);

  for (genvar k = 0; k < SOURCES; k++) begin : g_source_checks
    logic [AXI_ADDR_W+AXI_LEN_W-1:0] req;

    // Copy the request out of its array, because the linter cannot take $stable of an element
    assign req = {i_awaddr[k], i_awlen[k]};

    // Keep the previous cycle's request in flops, because the coverage build evaluated $past
    // and $stable of an element of a source array wrongly
    logic wait_r;
    logic block_r;
    logic [$bits(req)-1:0] req_r;

    always_ff @(posedge i_clk) begin
      wait_r <= i_rst_n && i_awvalid[k] && !o_awready[k];
      block_r <= i_block[k];
      req_r <= req;
    end

    // A request is withdrawn only after a cycle in which its source was blocked
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_r |-> block_r || (i_awvalid[k] && req == req_r));
    a_no_grant_blocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_block[k] |-> !o_awready[k]);

    // A source asks for a burst only when it holds every beat, so once the first beat of a
    // granted burst is offered, its data never pauses before the last beat
    a_burst_unbroken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_turn[k] && i_wvalid[k] && !(o_wready[k] && i_wlast[k]) |=> i_wvalid[k]);
  end
`endif

endmodule
