// Reset from unknown state, synthesized netlist

`timescale 1ns / 1ps

module ym_top_resetx_tb;
  import ym_pkg::*;

  localparam int unsigned CHECK_CYCLES = 32;
  localparam int unsigned WATCHDOG_CYCLES = 1000;

  int unsigned reset_cycles;
  int unsigned errors;
  int unsigned cycle;

  logic i_clk;
  logic i_rst_n;

  logic i_s_axil_awvalid;
  logic o_s_axil_awready;
  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr;
  logic i_s_axil_wvalid;
  logic o_s_axil_wready;
  logic [AXIL_DATA_W-1:0] i_s_axil_wdata;
  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb;
  logic o_s_axil_bvalid;
  logic i_s_axil_bready;
  logic [1:0] o_s_axil_bresp;
  logic i_s_axil_arvalid;
  logic o_s_axil_arready;
  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr;
  logic o_s_axil_rvalid;
  logic i_s_axil_rready;
  logic [AXIL_DATA_W-1:0] o_s_axil_rdata;
  logic [1:0] o_s_axil_rresp;

  logic o_m_axi_host_awvalid;
  logic i_m_axi_host_awready;
  logic [AXI_ID_W-1:0] o_m_axi_host_awid;
  logic [AXI_ADDR_W-1:0] o_m_axi_host_awaddr;
  logic [AXI_LEN_W-1:0] o_m_axi_host_awlen;
  logic [2:0] o_m_axi_host_awsize;
  logic [1:0] o_m_axi_host_awburst;
  logic [3:0] o_m_axi_host_awcache;
  logic [2:0] o_m_axi_host_awprot;
  logic o_m_axi_host_wvalid;
  logic i_m_axi_host_wready;
  logic [AXI_DATA_W-1:0] o_m_axi_host_wdata;
  logic [AXI_STRB_W-1:0] o_m_axi_host_wstrb;
  logic o_m_axi_host_wlast;
  logic i_m_axi_host_bvalid;
  logic o_m_axi_host_bready;
  logic [AXI_ID_W-1:0] i_m_axi_host_bid;
  logic [1:0] i_m_axi_host_bresp;
  logic o_m_axi_host_arvalid;
  logic i_m_axi_host_arready;
  logic [AXI_ID_W-1:0] o_m_axi_host_arid;
  logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr;
  logic [AXI_LEN_W-1:0] o_m_axi_host_arlen;
  logic [2:0] o_m_axi_host_arsize;
  logic [1:0] o_m_axi_host_arburst;
  logic [3:0] o_m_axi_host_arcache;
  logic [2:0] o_m_axi_host_arprot;
  logic i_m_axi_host_rvalid;
  logic o_m_axi_host_rready;
  logic [AXI_ID_W-1:0] i_m_axi_host_rid;
  logic [AXI_DATA_W-1:0] i_m_axi_host_rdata;
  logic [1:0] i_m_axi_host_rresp;
  logic i_m_axi_host_rlast;

  logic o_m_axi_harq_awvalid;
  logic i_m_axi_harq_awready;
  logic [AXI_ID_W-1:0] o_m_axi_harq_awid;
  logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr;
  logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen;
  logic [2:0] o_m_axi_harq_awsize;
  logic [1:0] o_m_axi_harq_awburst;
  logic [3:0] o_m_axi_harq_awcache;
  logic [2:0] o_m_axi_harq_awprot;
  logic o_m_axi_harq_wvalid;
  logic i_m_axi_harq_wready;
  logic [AXI_DATA_W-1:0] o_m_axi_harq_wdata;
  logic [AXI_STRB_W-1:0] o_m_axi_harq_wstrb;
  logic o_m_axi_harq_wlast;
  logic i_m_axi_harq_bvalid;
  logic o_m_axi_harq_bready;
  logic [AXI_ID_W-1:0] i_m_axi_harq_bid;
  logic [1:0] i_m_axi_harq_bresp;
  logic o_m_axi_harq_arvalid;
  logic i_m_axi_harq_arready;
  logic [AXI_ID_W-1:0] o_m_axi_harq_arid;
  logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr;
  logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen;
  logic [2:0] o_m_axi_harq_arsize;
  logic [1:0] o_m_axi_harq_arburst;
  logic [3:0] o_m_axi_harq_arcache;
  logic [2:0] o_m_axi_harq_arprot;
  logic i_m_axi_harq_rvalid;
  logic o_m_axi_harq_rready;
  logic [AXI_ID_W-1:0] i_m_axi_harq_rid;
  logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata;
  logic [1:0] i_m_axi_harq_rresp;
  logic i_m_axi_harq_rlast;

  logic i_s_axis_llr_tvalid;
  logic o_s_axis_llr_tready;
  logic [AXI_DATA_W-1:0] i_s_axis_llr_tdata;
  logic [TAG_W-1:0] i_s_axis_llr_tuser;
  logic i_s_axis_llr_tlast;

  logic o_irq;

  // The netlist has no parameters; it was built at the layout size
  ym_top u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr(i_s_axil_awaddr),
    .i_s_axil_wvalid(i_s_axil_wvalid),
    .o_s_axil_wready(o_s_axil_wready),
    .i_s_axil_wdata(i_s_axil_wdata),
    .i_s_axil_wstrb(i_s_axil_wstrb),
    .o_s_axil_bvalid(o_s_axil_bvalid),
    .i_s_axil_bready(i_s_axil_bready),
    .o_s_axil_bresp(o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .i_s_axil_araddr(i_s_axil_araddr),
    .o_s_axil_rvalid(o_s_axil_rvalid),
    .i_s_axil_rready(i_s_axil_rready),
    .o_s_axil_rdata(o_s_axil_rdata),
    .o_s_axil_rresp(o_s_axil_rresp),
    .o_m_axi_host_awvalid(o_m_axi_host_awvalid),
    .i_m_axi_host_awready(i_m_axi_host_awready),
    .o_m_axi_host_awid(o_m_axi_host_awid),
    .o_m_axi_host_awaddr(o_m_axi_host_awaddr),
    .o_m_axi_host_awlen(o_m_axi_host_awlen),
    .o_m_axi_host_awsize(o_m_axi_host_awsize),
    .o_m_axi_host_awburst(o_m_axi_host_awburst),
    .o_m_axi_host_awcache(o_m_axi_host_awcache),
    .o_m_axi_host_awprot(o_m_axi_host_awprot),
    .o_m_axi_host_wvalid(o_m_axi_host_wvalid),
    .i_m_axi_host_wready(i_m_axi_host_wready),
    .o_m_axi_host_wdata(o_m_axi_host_wdata),
    .o_m_axi_host_wstrb(o_m_axi_host_wstrb),
    .o_m_axi_host_wlast(o_m_axi_host_wlast),
    .i_m_axi_host_bvalid(i_m_axi_host_bvalid),
    .o_m_axi_host_bready(o_m_axi_host_bready),
    .i_m_axi_host_bid(i_m_axi_host_bid),
    .i_m_axi_host_bresp(i_m_axi_host_bresp),
    .o_m_axi_host_arvalid(o_m_axi_host_arvalid),
    .i_m_axi_host_arready(i_m_axi_host_arready),
    .o_m_axi_host_arid(o_m_axi_host_arid),
    .o_m_axi_host_araddr(o_m_axi_host_araddr),
    .o_m_axi_host_arlen(o_m_axi_host_arlen),
    .o_m_axi_host_arsize(o_m_axi_host_arsize),
    .o_m_axi_host_arburst(o_m_axi_host_arburst),
    .o_m_axi_host_arcache(o_m_axi_host_arcache),
    .o_m_axi_host_arprot(o_m_axi_host_arprot),
    .i_m_axi_host_rvalid(i_m_axi_host_rvalid),
    .o_m_axi_host_rready(o_m_axi_host_rready),
    .i_m_axi_host_rid(i_m_axi_host_rid),
    .i_m_axi_host_rdata(i_m_axi_host_rdata),
    .i_m_axi_host_rresp(i_m_axi_host_rresp),
    .i_m_axi_host_rlast(i_m_axi_host_rlast),
    .o_m_axi_harq_awvalid(o_m_axi_harq_awvalid),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .o_m_axi_harq_awid(o_m_axi_harq_awid),
    .o_m_axi_harq_awaddr(o_m_axi_harq_awaddr),
    .o_m_axi_harq_awlen(o_m_axi_harq_awlen),
    .o_m_axi_harq_awsize(o_m_axi_harq_awsize),
    .o_m_axi_harq_awburst(o_m_axi_harq_awburst),
    .o_m_axi_harq_awcache(o_m_axi_harq_awcache),
    .o_m_axi_harq_awprot(o_m_axi_harq_awprot),
    .o_m_axi_harq_wvalid(o_m_axi_harq_wvalid),
    .i_m_axi_harq_wready(i_m_axi_harq_wready),
    .o_m_axi_harq_wdata(o_m_axi_harq_wdata),
    .o_m_axi_harq_wstrb(o_m_axi_harq_wstrb),
    .o_m_axi_harq_wlast(o_m_axi_harq_wlast),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .o_m_axi_harq_bready(o_m_axi_harq_bready),
    .i_m_axi_harq_bid(i_m_axi_harq_bid),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .o_m_axi_harq_arvalid(o_m_axi_harq_arvalid),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .o_m_axi_harq_arid(o_m_axi_harq_arid),
    .o_m_axi_harq_araddr(o_m_axi_harq_araddr),
    .o_m_axi_harq_arlen(o_m_axi_harq_arlen),
    .o_m_axi_harq_arsize(o_m_axi_harq_arsize),
    .o_m_axi_harq_arburst(o_m_axi_harq_arburst),
    .o_m_axi_harq_arcache(o_m_axi_harq_arcache),
    .o_m_axi_harq_arprot(o_m_axi_harq_arprot),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .o_m_axi_harq_rready(o_m_axi_harq_rready),
    .i_m_axi_harq_rid(i_m_axi_harq_rid),
    .i_m_axi_harq_rdata(i_m_axi_harq_rdata),
    .i_m_axi_harq_rresp(i_m_axi_harq_rresp),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast),
    .i_s_axis_llr_tvalid(i_s_axis_llr_tvalid),
    .o_s_axis_llr_tready(o_s_axis_llr_tready),
    .i_s_axis_llr_tdata(i_s_axis_llr_tdata),
    .i_s_axis_llr_tuser(i_s_axis_llr_tuser),
    .i_s_axis_llr_tlast(i_s_axis_llr_tlast),
    .o_irq(o_irq)
  );

  // Gather the handshake, burst-end and interrupt outputs
  logic [18:0] control;

  assign control = {
    o_s_axil_awready,
    o_s_axil_wready,
    o_s_axil_bvalid,
    o_s_axil_arready,
    o_s_axil_rvalid,
    o_m_axi_host_awvalid,
    o_m_axi_host_wvalid,
    o_m_axi_host_wlast,
    o_m_axi_host_bready,
    o_m_axi_host_arvalid,
    o_m_axi_host_rready,
    o_m_axi_harq_awvalid,
    o_m_axi_harq_wvalid,
    o_m_axi_harq_wlast,
    o_m_axi_harq_bready,
    o_m_axi_harq_arvalid,
    o_m_axi_harq_rready,
    o_s_axis_llr_tready,
    o_irq
  };

  initial i_clk = 1'b0;
  always #1.5 i_clk = ~i_clk;

  // Hold every valid and ready low; payloads are 0, or unknown with +x_payload
  bit x_payload;

  initial begin
    x_payload = $test$plusargs("x_payload");
    i_rst_n = 1'b0;
    i_s_axil_awvalid = 1'b0;
    i_s_axil_awaddr = x_payload ? 'x : '0;
    i_s_axil_wvalid = 1'b0;
    i_s_axil_wdata = x_payload ? 'x : '0;
    i_s_axil_wstrb = x_payload ? 'x : '0;
    i_s_axil_bready = 1'b0;
    i_s_axil_arvalid = 1'b0;
    i_s_axil_araddr = x_payload ? 'x : '0;
    i_s_axil_rready = 1'b0;
    i_m_axi_host_awready = 1'b0;
    i_m_axi_host_wready = 1'b0;
    i_m_axi_host_bvalid = 1'b0;
    i_m_axi_host_bid = x_payload ? 'x : '0;
    i_m_axi_host_bresp = x_payload ? 'x : '0;
    i_m_axi_host_arready = 1'b0;
    i_m_axi_host_rvalid = 1'b0;
    i_m_axi_host_rid = x_payload ? 'x : '0;
    i_m_axi_host_rdata = x_payload ? 'x : '0;
    i_m_axi_host_rresp = x_payload ? 'x : '0;
    i_m_axi_host_rlast = x_payload ? 'x : '0;
    i_m_axi_harq_awready = 1'b0;
    i_m_axi_harq_wready = 1'b0;
    i_m_axi_harq_bvalid = 1'b0;
    i_m_axi_harq_bid = x_payload ? 'x : '0;
    i_m_axi_harq_bresp = x_payload ? 'x : '0;
    i_m_axi_harq_arready = 1'b0;
    i_m_axi_harq_rvalid = 1'b0;
    i_m_axi_harq_rid = x_payload ? 'x : '0;
    i_m_axi_harq_rdata = x_payload ? 'x : '0;
    i_m_axi_harq_rresp = x_payload ? 'x : '0;
    i_m_axi_harq_rlast = x_payload ? 'x : '0;
    i_s_axis_llr_tvalid = 1'b0;
    i_s_axis_llr_tdata = x_payload ? 'x : '0;
    i_s_axis_llr_tuser = x_payload ? 'x : '0;
    i_s_axis_llr_tlast = x_payload ? 'x : '0;
  end

  // Release reset, then check the control outputs for a while
  initial begin
    errors = 0;
    if (!$value$plusargs("cycles=%d", reset_cycles)) reset_cycles = 16;
    $display("resetx: holding reset for %0d cycles", reset_cycles);
    repeat (reset_cycles) @(posedge i_clk);
    #0.5 i_rst_n = 1'b1;
    $display("resetx: reset released");

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      if ($isunknown(control)) begin
        errors++;
        $display("resetx: cycle %0d after reset, unknown control outputs %b", cycle, control);
      end
    end

    if (errors != 0) $error("resetx: %0d cycles with unknown control outputs", errors);
    else $display("PASS ym_top_resetx");
    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "resetx: watchdog");
  end

endmodule
