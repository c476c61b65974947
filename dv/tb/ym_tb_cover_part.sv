// HARQ partitioning cover points

module ym_tb_cover_part
  import ym_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_arvalid,
  input logic o_s_axil_arready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  input logic o_s_axil_rvalid,
  input logic i_s_axil_rready,
  input logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  input logic i_m_axi_host_rvalid,
  input logic o_m_axi_host_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_host_rdata
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CELLS = 8;
  localparam int unsigned CELL_SLOTS = 16;
  localparam logic [AXIL_ADDR_W-1:0] CTRL_FIRST = 12'h300;
  localparam int unsigned DESC_HARQ_EN_BIT = 8 * 2 + 3;
  localparam int unsigned DESC_CELL_BYTE = 53;

  // Check outcomes, refusal causes and soft-reset kinds as the model numbers them
  localparam int CK_PASS = 0;
  localparam int CK_CELL = 1;
  localparam int CK_DISABLED = 2;
  localparam int CK_BOUNDS = 3;
  localparam int CK_WRAP = 4;
  localparam int CK_PASS_AT_END = 5;
  localparam int RF_BASE_ENABLED = 1;
  localparam int RF_LIMIT_ENABLED = 2;
  localparam int RF_BASE_COUNT = 3;
  localparam int RF_LIMIT_COUNT = 4;
  localparam int RF_LIMIT_BELOW_BASE = 5;
  localparam int RF_OVERLAP_ENABLED = 6;
  localparam int RF_OVERLAP_COUNT = 7;
  localparam int SR_DECODE_COUNTS = 0;
  localparam int SR_DECODE_IDLE = 1;
  localparam int SR_ENCODE_COUNTS = 2;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  covergroup cg_part_cells with function sample(int cell_id);
    option.per_instance = 1;
    cp_cell: coverpoint cell_id {
      bins cell_0 = {0};
      bins cell_1 = {1};
      bins cell_2 = {2};
      bins cell_3 = {3};
      bins cell_4 = {4};
      bins cell_5 = {5};
      bins cell_6 = {6};
      bins cell_7 = {7};
      bins above_cells = {[CELLS:CELL_SLOTS-1]};
    }
  endgroup

  covergroup cg_part_check with function sample(int cause);
    option.per_instance = 1;
    cp_cause: coverpoint cause {
      bins pass = {CK_PASS};
      bins pass_at_window_end = {CK_PASS_AT_END};
      bins cell_above = {CK_CELL};
      bins disabled = {CK_DISABLED};
      bins beyond_window = {CK_BOUNDS};
      bins beyond_address_space = {CK_WRAP};
    }
  endgroup

  covergroup cg_part_refused with function sample(int cause);
    option.per_instance = 1;
    cp_cause: coverpoint cause {
      bins base_enabled = {RF_BASE_ENABLED};
      bins limit_enabled = {RF_LIMIT_ENABLED};
      bins base_count = {RF_BASE_COUNT};
      bins limit_count = {RF_LIMIT_COUNT};
      bins enable_limit_below_base = {RF_LIMIT_BELOW_BASE};
      bins enable_overlap_enabled = {RF_OVERLAP_ENABLED};
      bins enable_overlap_count = {RF_OVERLAP_COUNT};
    }
  endgroup

  covergroup cg_part_count with function sample(int count);
    option.per_instance = 1;
    cp_count: coverpoint count {
      bins zero = {0};
      bins above_zero = {[1:255]};
    }
  endgroup

  covergroup cg_part_srst with function sample(int kind);
    option.per_instance = 1;
    cp_kind: coverpoint kind {
      bins decode_with_counts = {SR_DECODE_COUNTS};
      bins decode_counts_zero = {SR_DECODE_IDLE};
      bins encode_with_counts = {SR_ENCODE_COUNTS};
    }
  endgroup
  // verilog_format: on

  cg_part_cells cells = new();
  cg_part_check checks = new();
  cg_part_refused refused = new();
  cg_part_count counts = new();
  cg_part_srst soft_resets = new();

  // Sampled by the partitioning flow of the testbench
  function automatic void sample_check(int cause);
    checks.sample(cause);
  endfunction

  function automatic void sample_refused(int cause);
    refused.sample(cause);
  endfunction

  function automatic void sample_soft_reset(int kind);
    soft_resets.sample(kind);
  endfunction

  // Cell of every fetched descriptor with harq_en
  always @(posedge i_clk) begin
    if (i_rst_n && i_m_axi_host_rvalid && o_m_axi_host_rready && i_m_axi_host_rid == HOST_ID_DESC &&
        i_m_axi_host_rdata[DESC_HARQ_EN_BIT])
      cells.sample(int'(i_m_axi_host_rdata[8*DESC_CELL_BYTE+:4]));
  end

  // COUNT of every read of a HARQ_CTRL register of a built cell
  logic [AXIL_ADDR_W-1:0] read_addr[$];

  always @(posedge i_clk) begin
    logic [AXIL_ADDR_W-1:0] addr;
    if (!i_rst_n) begin
      read_addr.delete();
    end else begin
      if (i_s_axil_arvalid && o_s_axil_arready) read_addr.push_back(i_s_axil_araddr);
      if (o_s_axil_rvalid && i_s_axil_rready && read_addr.size() != 0) begin
        addr = read_addr.pop_front();
        if (addr >= CTRL_FIRST && addr < CTRL_FIRST + AXIL_ADDR_W'(4 * CELLS) && addr[1:0] == 2'b00)
          counts.sample(int'(o_s_axil_rdata[15:8]));
      end
    end
  end

endmodule
