// AXI4 master port checks

module ym_tb_axi_check
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter string NAME = "axi",
  parameter int unsigned MAX_BURSTS = 0,
  parameter bit BUS_RULE = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_awvalid,
  input logic i_awready,
  input logic [AXI_ID_W-1:0] i_awid,
  input logic [AXI_ADDR_W-1:0] i_awaddr,
  input logic [AXI_LEN_W-1:0] i_awlen,
  input logic [2:0] i_awsize,
  input logic [1:0] i_awburst,
  input logic i_wvalid,
  input logic i_wready,
  input logic [AXI_DATA_W-1:0] i_wdata,
  input logic [AXI_STRB_W-1:0] i_wstrb,
  input logic i_wlast,
  input logic i_bvalid,
  input logic i_bready,
  input logic [AXI_ID_W-1:0] i_bid,
  input logic [1:0] i_bresp,
  input logic i_arvalid,
  input logic i_arready,
  input logic [AXI_ID_W-1:0] i_arid,
  input logic [AXI_ADDR_W-1:0] i_araddr,
  input logic [AXI_LEN_W-1:0] i_arlen,
  input logic [2:0] i_arsize,
  input logic [1:0] i_arburst,
  input logic i_rvalid,
  input logic i_rready,
  input logic [AXI_ID_W-1:0] i_rid,
  input logic [AXI_DATA_W-1:0] i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rlast
);

  // Reset is synchronous, so outputs may hold their old value in its first cycle. The
  // flag starts clear, because no reset cycle has passed before the first edge.
  logic reset_held = 1'b0;
  int unsigned writes_open;
  int unsigned reads_open;

  always @(posedge i_clk) reset_held <= !i_rst_n;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open <= 0;
      reads_open <= 0;
    end else begin
      writes_open <= writes_open + (i_awvalid && i_awready) - (i_bvalid && i_bready);
      reads_open <= reads_open + (i_arvalid && i_arready) - (i_rvalid && i_rready && i_rlast);
    end
  end

  // Master outputs idle in reset
  a_reset_idle :
  assert property (@(posedge i_clk)
    (!i_rst_n && reset_held) |-> !(i_awvalid || i_wvalid || i_arvalid || i_bready || i_rready))
  else note_error($sformatf("%s: valid or ready high during reset", NAME));

  // Payload stable while waiting
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_awvalid && !i_awready) |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else note_error($sformatf("%s: AW changed while stalled", NAME));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_wvalid && !i_wready) |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else note_error($sformatf("%s: W changed while stalled", NAME));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_arvalid && !i_arready) |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else note_error($sformatf("%s: AR changed while stalled", NAME));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bvalid && !i_bready) |=> i_bvalid && $stable(
      {i_bid, i_bresp}
  ))
  else note_error($sformatf("%s: B changed while stalled", NAME));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rvalid && !i_rready) |=> i_rvalid && $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else note_error($sformatf("%s: R changed while stalled", NAME));

  // Burst shape. Under the bus rule of the design a run is cut at every 1 KB boundary, so no burst
  // crosses one, and write data never comes before the first cycle its burst's address is offered.
  localparam int unsigned BOUNDARY = BUS_RULE ? 1024 : 4096;

  function automatic bit shape_ok(logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                  logic [1:0] burst);
    return burst == AXI_BURST_INCR && size == AXI_SIZE_64B && len < AXI_MAX_BURST && addr[5:0] == 0 &&
        int'(addr[11:0]) % BOUNDARY + (int'(len) + 1) * 64 <= BOUNDARY;
  endfunction

  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |-> shape_ok(
      i_awaddr, i_awlen, i_awsize, i_awburst
  ))
  else note_error($sformatf("%s: AW %h len %0d breaks the burst rules", NAME, i_awaddr, i_awlen));

  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid |-> shape_ok(
      i_araddr, i_arlen, i_arsize, i_arburst
  ))
  else note_error($sformatf("%s: AR %h len %0d breaks the burst rules", NAME, i_araddr, i_arlen));

  if (BUS_RULE) begin : g_bus_rule
    int unsigned aw_offered;
    int unsigned w_started;
    logic aw_pending;
    logic w_inside;

    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_offered <= 0;
        w_started <= 0;
        aw_pending <= 1'b0;
        w_inside <= 1'b0;
      end else begin
        aw_offered <= aw_offered + 32'(i_awvalid && !aw_pending);
        aw_pending <= i_awvalid && !i_awready;
        w_started <= w_started + 32'(i_wvalid && i_wready && !w_inside);
        if (i_wvalid && i_wready) w_inside <= !i_wlast;
      end
    end

    a_w_after_aw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wvalid && !w_inside |-> aw_offered + 32'(i_awvalid && !aw_pending) > w_started)
    else note_error($sformatf("%s: write data of burst %0d before its address", NAME, w_started + 1));
  end

  // Outstanding bursts per direction
  if (MAX_BURSTS != 0) begin : g_limit
    a_writes_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_open <= MAX_BURSTS)
    else note_error($sformatf("%s: %0d write bursts outstanding", NAME, writes_open));

    a_reads_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_open <= MAX_BURSTS)
    else note_error($sformatf("%s: %0d read bursts outstanding", NAME, reads_open));
  end

endmodule
