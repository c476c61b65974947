// Host write arbiter

module ym_host_wr_arb
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,

  // Requester 0: decoded output
  input  logic i_out_awvalid,
  output logic o_out_awready,
  input  logic [AXI_ADDR_W-1:0] i_out_awaddr,
  input  logic [AXI_LEN_W-1:0] i_out_awlen,
  input  logic i_out_wvalid,
  output logic o_out_wready,
  input  logic [AXI_DATA_W-1:0] i_out_wdata,
  input  logic [AXI_STRB_W-1:0] i_out_wstrb,
  input  logic i_out_wlast,
  output logic o_out_bvalid,
  input  logic i_out_bready,
  output logic [1:0] o_out_bresp,

  // Requester 1: completion entries
  input  logic i_cmpl_awvalid,
  output logic o_cmpl_awready,
  input  logic [AXI_ADDR_W-1:0] i_cmpl_awaddr,
  input  logic [AXI_LEN_W-1:0] i_cmpl_awlen,
  input  logic i_cmpl_wvalid,
  output logic o_cmpl_wready,
  input  logic [AXI_DATA_W-1:0] i_cmpl_wdata,
  input  logic [AXI_STRB_W-1:0] i_cmpl_wstrb,
  input  logic i_cmpl_wlast,
  output logic o_cmpl_bvalid,
  input  logic i_cmpl_bready,
  output logic [1:0] o_cmpl_bresp,

  // Requester 2: soft output
  input  logic i_soft_awvalid,
  output logic o_soft_awready,
  input  logic [AXI_ADDR_W-1:0] i_soft_awaddr,
  input  logic [AXI_LEN_W-1:0] i_soft_awlen,
  input  logic i_soft_wvalid,
  output logic o_soft_wready,
  input  logic [AXI_DATA_W-1:0] i_soft_wdata,
  input  logic [AXI_STRB_W-1:0] i_soft_wstrb,
  input  logic i_soft_wlast,
  output logic o_soft_bvalid,
  input  logic i_soft_bready,
  output logic [1:0] o_soft_bresp,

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

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned W_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned SOURCES = 3;
  localparam logic [1:0] SRC_OUT = 2'd0;
  localparam logic [1:0] SRC_CMPL = 2'd1;
  localparam logic [1:0] SRC_SOFT = 2'd2;

  // Round-robin grant of whole bursts
  logic aw_valid_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [AXI_LEN_W-1:0] aw_len_r;
  logic [1:0] last_grant_r;
  logic aw_free;
  logic order_ready;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic grant_any;
  logic [1:0] grant_source;

  assign request = {i_soft_awvalid, i_cmpl_awvalid, i_out_awvalid};

  // Grant nothing in the quiesce phase of a soft reset, because no new burst may start on the
  // master then. A request left waiting is dropped when its requester is cleared.
  assign aw_free = (!aw_valid_r || i_m_axi_host_awready) && order_ready && i_rst_n && !i_srst_quiesce;

  // Give the first priority to the source after the last one granted
  always_comb begin
    grant = '0;
    if (aw_free) begin
      case (last_grant_r)
        SRC_OUT: begin
          if (request[SRC_CMPL]) grant[SRC_CMPL] = 1'b1;
          else if (request[SRC_SOFT]) grant[SRC_SOFT] = 1'b1;
          else if (request[SRC_OUT]) grant[SRC_OUT] = 1'b1;
        end
        SRC_CMPL: begin
          if (request[SRC_SOFT]) grant[SRC_SOFT] = 1'b1;
          else if (request[SRC_OUT]) grant[SRC_OUT] = 1'b1;
          else if (request[SRC_CMPL]) grant[SRC_CMPL] = 1'b1;
        end
        default: begin
          if (request[SRC_OUT]) grant[SRC_OUT] = 1'b1;
          else if (request[SRC_CMPL]) grant[SRC_CMPL] = 1'b1;
          else if (request[SRC_SOFT]) grant[SRC_SOFT] = 1'b1;
        end
      endcase
    end
  end

  assign grant_any = |grant;

  always_comb begin
    grant_source = SRC_OUT;
    if (grant[SRC_CMPL]) grant_source = SRC_CMPL;
    if (grant[SRC_SOFT]) grant_source = SRC_SOFT;
  end

  assign o_out_awready = grant[SRC_OUT];
  assign o_cmpl_awready = grant[SRC_CMPL];
  assign o_soft_awready = grant[SRC_SOFT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      last_grant_r <= SRC_OUT;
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
    if (grant[SRC_CMPL]) begin
      aw_id_r <= HOST_ID_CMPL;
      aw_addr_r <= i_cmpl_awaddr;
      aw_len_r <= i_cmpl_awlen;
    end else if (grant[SRC_SOFT]) begin
      aw_id_r <= HOST_ID_SOFT;
      aw_addr_r <= i_soft_awaddr;
      aw_len_r <= i_soft_awlen;
    end else if (grant[SRC_OUT]) begin
      aw_id_r <= HOST_ID_OUT;
      aw_addr_r <= i_out_awaddr;
      aw_len_r <= i_out_awlen;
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
  logic [1:0] order_head;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  ym_fifo #(
    .WIDTH(2),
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
    w_in = {i_out_wdata, i_out_wstrb, i_out_wlast};
    case (order_head)
      SRC_CMPL: begin
        w_turn[SRC_CMPL] = order_valid;
        w_in_valid = order_valid && i_cmpl_wvalid;
        w_in = {i_cmpl_wdata, i_cmpl_wstrb, i_cmpl_wlast};
      end
      SRC_SOFT: begin
        w_turn[SRC_SOFT] = order_valid;
        w_in_valid = order_valid && i_soft_wvalid;
        w_in = {i_soft_wdata, i_soft_wstrb, i_soft_wlast};
      end
      default: begin
        w_turn[SRC_OUT] = order_valid;
        w_in_valid = order_valid && i_out_wvalid;
      end
    endcase
  end

  assign o_out_wready = w_turn[SRC_OUT] && w_in_ready;
  assign o_cmpl_wready = w_turn[SRC_CMPL] && w_in_ready;
  assign o_soft_wready = w_turn[SRC_SOFT] && w_in_ready;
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

  // Responses by ID; an unknown ID goes to the output unit
  logic b_to_cmpl;
  logic b_to_soft;
  logic b_to_out;
  logic b_ready;

  assign b_to_cmpl = (i_m_axi_host_bid == HOST_ID_CMPL);
  assign b_to_soft = (i_m_axi_host_bid == HOST_ID_SOFT);
  assign b_to_out = !b_to_cmpl && !b_to_soft;
  assign o_out_bvalid = i_m_axi_host_bvalid && b_to_out;
  assign o_cmpl_bvalid = i_m_axi_host_bvalid && b_to_cmpl;
  assign o_soft_bvalid = i_m_axi_host_bvalid && b_to_soft;
  assign o_out_bresp = i_m_axi_host_bresp;
  assign o_cmpl_bresp = i_m_axi_host_bresp;
  assign o_soft_bresp = i_m_axi_host_bresp;
  assign b_ready = (b_to_cmpl && i_cmpl_bready) || (b_to_soft && i_soft_bready) || (b_to_out && i_out_bready);
  assign o_m_axi_host_bready = i_rst_n && (!i_m_axi_host_bvalid || b_ready);

`ifndef SYNTHESIS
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axi_host_bvalid |-> (i_m_axi_host_bid == HOST_ID_OUT)
                            || (i_m_axi_host_bid == HOST_ID_CMPL) || (i_m_axi_host_bid == HOST_ID_SOFT));
  // A request is withdrawn only by the clear, the last cycle of a soft reset's quiesce phase
  a_req_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_awvalid && !o_out_awready |=> ($past(
      i_srst_quiesce
  ) && !i_srst_quiesce) || (i_out_awvalid && $stable(
      i_out_awaddr
  )));
  a_req_cmpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmpl_awvalid && !o_cmpl_awready |=> ($past(
      i_srst_quiesce
  ) && !i_srst_quiesce) || (i_cmpl_awvalid && $stable(
      i_cmpl_awaddr
  )));
  a_req_soft_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_awvalid && !o_soft_awready |=> ($past(
      i_srst_quiesce
  ) && !i_srst_quiesce) || (i_soft_awvalid && $stable(
      i_soft_awaddr
  )));
  a_no_grant_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_quiesce |-> grant == '0);

  // A source asks for a burst only when it holds every beat, so once the first beat of a granted
  // burst is offered, its data never pauses before the last beat
  a_out_burst_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_turn[SRC_OUT] && i_out_wvalid && !(o_out_wready && i_out_wlast) |=> i_out_wvalid);
  a_cmpl_burst_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_turn[SRC_CMPL] && i_cmpl_wvalid && !(o_cmpl_wready && i_cmpl_wlast) |=> i_cmpl_wvalid);
  a_soft_burst_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_turn[SRC_SOFT] && i_soft_wvalid && !(o_soft_wready && i_soft_wlast) |=> i_soft_wvalid);
`endif

endmodule
