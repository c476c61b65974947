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

  // Round-robin grant of whole bursts
  logic aw_valid_r;
  logic [AXI_ID_W-1:0] aw_id_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [AXI_LEN_W-1:0] aw_len_r;
  logic last_grant_r;
  logic aw_free;
  logic order_ready;
  logic grant_out;
  logic grant_cmpl;

  // Grant nothing in the quiesce phase of a soft reset, because no new burst may start on the
  // master then. A request left waiting is dropped when its requester is cleared.
  assign aw_free = (!aw_valid_r || i_m_axi_host_awready) && order_ready && i_rst_n && !i_srst_quiesce;
  always_comb begin
    grant_out = 1'b0;
    grant_cmpl = 1'b0;
    if (aw_free) begin
      if (i_out_awvalid && (!i_cmpl_awvalid || last_grant_r)) grant_out = 1'b1;
      else if (i_cmpl_awvalid) grant_cmpl = 1'b1;
    end
  end

  assign o_out_awready = grant_out;
  assign o_cmpl_awready = grant_cmpl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      last_grant_r <= 1'b0;
    end else begin
      if (grant_out || grant_cmpl) begin
        aw_valid_r <= 1'b1;
        last_grant_r <= grant_cmpl;
      end else if (i_m_axi_host_awready) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant_out) begin
      aw_id_r <= HOST_ID_OUT;
      aw_addr_r <= i_out_awaddr;
      aw_len_r <= i_out_awlen;
    end else if (grant_cmpl) begin
      aw_id_r <= HOST_ID_CMPL;
      aw_addr_r <= i_cmpl_awaddr;
      aw_len_r <= i_cmpl_awlen;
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
  logic order_head;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  ym_fifo #(
    .WIDTH(1),
    .DEPTH(ORDER_DEPTH)
  ) u_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(1'b0),
    .i_valid(grant_out || grant_cmpl),
    .o_ready(order_ready),
    .i_data(grant_cmpl),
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

  assign w_in_valid = order_valid && (order_head ? i_cmpl_wvalid : i_out_wvalid);
  assign w_in = order_head ? {i_cmpl_wdata, i_cmpl_wstrb, i_cmpl_wlast}
                           : {i_out_wdata, i_out_wstrb, i_out_wlast};
  assign o_out_wready = order_valid && !order_head && w_in_ready;
  assign o_cmpl_wready = order_valid && order_head && w_in_ready;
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

  // Responses by ID
  logic b_to_cmpl;

  assign b_to_cmpl = (i_m_axi_host_bid == HOST_ID_CMPL);
  assign o_out_bvalid = i_m_axi_host_bvalid && !b_to_cmpl;
  assign o_cmpl_bvalid = i_m_axi_host_bvalid && b_to_cmpl;
  assign o_out_bresp = i_m_axi_host_bresp;
  assign o_cmpl_bresp = i_m_axi_host_bresp;
  assign o_m_axi_host_bready = i_rst_n && (!i_m_axi_host_bvalid || (b_to_cmpl ? i_cmpl_bready : i_out_bready));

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_out && grant_cmpl));
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count <= $bits(order_count)'(ORDER_DEPTH));
  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_axi_host_bvalid |-> (i_m_axi_host_bid == HOST_ID_OUT)
                            || (i_m_axi_host_bid == HOST_ID_CMPL));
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
  a_no_grant_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_quiesce |-> !grant_out && !grant_cmpl);
`endif

endmodule
