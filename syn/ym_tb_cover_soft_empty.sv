// Empty soft-output cover points

// The netlist test compiles this in place of the testbench's soft-output cover
// points, which probe the drain ports of the decoder cores that synthesis
// flattens away. A soft reset that waits for a drain is never met on the netlist.
module ym_tb_cover_soft
  import ym_pkg::*;
#(
  parameter int unsigned DEC_CORES = 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic i_m_axi_host_bvalid,
  input logic o_m_axi_host_bready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input logic [1:0] i_m_axi_host_bresp
);

  int unsigned drains_started;
  logic [DEC_CORES-1:0] draining;

  assign drains_started = 0;
  assign draining = '0;

endmodule
