// Yuma-LDPC top-level testbench

module ym_tb
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter int unsigned DEC_CORES = 2
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned PERF_TARGET = (DEC_CORES > 1) ? 352 : 704;
  localparam int unsigned SHOW_MISMATCHES = 5;
  localparam longint unsigned KERNEL_ONLY_WAIT = 50_000;
  localparam int RACE_OFFSETS = 8;
  localparam int OUTPUT_WAIT = (DEC_CORES > 1) ? 96 : 32;
  localparam longint unsigned COMPLETION_BASE = 256;
  localparam longint unsigned SOFT_READOUT_TAIL = 48;
  localparam logic [31:0] ENC_IRQ_BITS = (32'(1) << IRQ_ENC_CMPL) | (32'(1) << IRQ_ENC_RING_HALT) |
      (32'(1) << IRQ_ENC_CMPL_WRITE_ERR);
  localparam int unsigned OTHER_CAUSE_WAIT = 16;
  localparam longint unsigned READ_HOLD_WAIT = 50_000;
  localparam int unsigned READ_HOLD_DECIDE = 16;
  localparam int unsigned READ_HOLD_RELEASE = 8;

  logic i_clk;
  logic i_rst_n;
  logic model_rst_n;
  logic irq_check_en;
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

  // Clock of 3 ns
  initial i_clk = 1'b0;
  always #1.5 i_clk = ~i_clk;

  // Design under test and port checks
  ym_top #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(DUAL_ISSUE),
    .HARQ_COMPAND(HARQ_COMPAND),
    .DEC_CORES(DEC_CORES)
  ) u_dut (
    .*
  );

  ym_tb_checker u_checker (
    .i_irq_check_en(irq_check_en),
    .*
  );

  ym_tb_soft_check u_soft_check (
    .i_clk(i_clk),
    .i_rst_n(model_rst_n && i_rst_n),
    .i_awvalid(o_m_axi_host_awvalid),
    .i_awready(i_m_axi_host_awready),
    .i_awid(o_m_axi_host_awid),
    .i_awaddr(o_m_axi_host_awaddr),
    .i_awlen(o_m_axi_host_awlen),
    .i_wvalid(o_m_axi_host_wvalid),
    .i_wready(i_m_axi_host_wready),
    .i_wstrb(o_m_axi_host_wstrb),
    .i_wlast(o_m_axi_host_wlast),
    .i_bvalid(i_m_axi_host_bvalid),
    .i_bready(o_m_axi_host_bready),
    .i_bid(i_m_axi_host_bid),
    .i_bresp(i_m_axi_host_bresp)
  );

  ym_tb_cover #(.DEC_CORES(DEC_CORES)) u_cover (.*);

  ym_tb_cover_cores #(
    .DEC_CORES(DEC_CORES)
  ) u_cover_cores (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n)
  );

  ym_tb_cover_budget #(.DEC_CORES(DEC_CORES)) u_cover_budget (.*);

  ym_tb_cover_soft #(.DEC_CORES(DEC_CORES)) u_cover_soft (.*);

  ym_tb_cover_enc #(.Z_MAX(Z_MAX)) u_cover_enc (.*);

  // Encode jobs and their port checks
  ym_tb_enc #(.Z_MAX(Z_MAX)) u_enc (.*);

  // HARQ windows, their register operations and cover points
  ym_tb_part u_part (.*);

  ym_tb_cover_part u_cover_part (.*);

  // Register driver
  ym_tb_axil_drv u_regs (
    .i_clk(i_clk),
    .o_awvalid(i_s_axil_awvalid),
    .i_awready(o_s_axil_awready),
    .o_awaddr(i_s_axil_awaddr),
    .o_wvalid(i_s_axil_wvalid),
    .i_wready(o_s_axil_wready),
    .o_wdata(i_s_axil_wdata),
    .o_wstrb(i_s_axil_wstrb),
    .i_bvalid(o_s_axil_bvalid),
    .o_bready(i_s_axil_bready),
    .i_bresp(o_s_axil_bresp),
    .o_arvalid(i_s_axil_arvalid),
    .i_arready(o_s_axil_arready),
    .o_araddr(i_s_axil_araddr),
    .i_rvalid(o_s_axil_rvalid),
    .o_rready(i_s_axil_rready),
    .i_rdata(o_s_axil_rdata),
    .i_rresp(o_s_axil_rresp)
  );

  // Host memory
  ym_tb_axi_mem #(
    .NAME("host")
  ) u_host_mem (
    .i_clk(i_clk),
    .i_rst_n(model_rst_n),
    .i_awvalid(o_m_axi_host_awvalid),
    .o_awready(i_m_axi_host_awready),
    .i_awid(o_m_axi_host_awid),
    .i_awaddr(o_m_axi_host_awaddr),
    .i_awlen(o_m_axi_host_awlen),
    .i_awsize(o_m_axi_host_awsize),
    .i_awburst(o_m_axi_host_awburst),
    .i_wvalid(o_m_axi_host_wvalid),
    .o_wready(i_m_axi_host_wready),
    .i_wdata(o_m_axi_host_wdata),
    .i_wstrb(o_m_axi_host_wstrb),
    .i_wlast(o_m_axi_host_wlast),
    .o_bvalid(i_m_axi_host_bvalid),
    .i_bready(o_m_axi_host_bready),
    .o_bid(i_m_axi_host_bid),
    .o_bresp(i_m_axi_host_bresp),
    .i_arvalid(o_m_axi_host_arvalid),
    .o_arready(i_m_axi_host_arready),
    .i_arid(o_m_axi_host_arid),
    .i_araddr(o_m_axi_host_araddr),
    .i_arlen(o_m_axi_host_arlen),
    .i_arsize(o_m_axi_host_arsize),
    .i_arburst(o_m_axi_host_arburst),
    .o_rvalid(i_m_axi_host_rvalid),
    .i_rready(o_m_axi_host_rready),
    .o_rid(i_m_axi_host_rid),
    .o_rdata(i_m_axi_host_rdata),
    .o_rresp(i_m_axi_host_rresp),
    .o_rlast(i_m_axi_host_rlast)
  );

  // HARQ memory
  ym_tb_axi_mem #(
    .NAME("harq")
  ) u_harq_mem (
    .i_clk(i_clk),
    .i_rst_n(model_rst_n),
    .i_awvalid(o_m_axi_harq_awvalid),
    .o_awready(i_m_axi_harq_awready),
    .i_awid(o_m_axi_harq_awid),
    .i_awaddr(o_m_axi_harq_awaddr),
    .i_awlen(o_m_axi_harq_awlen),
    .i_awsize(o_m_axi_harq_awsize),
    .i_awburst(o_m_axi_harq_awburst),
    .i_wvalid(o_m_axi_harq_wvalid),
    .o_wready(i_m_axi_harq_wready),
    .i_wdata(o_m_axi_harq_wdata),
    .i_wstrb(o_m_axi_harq_wstrb),
    .i_wlast(o_m_axi_harq_wlast),
    .o_bvalid(i_m_axi_harq_bvalid),
    .i_bready(o_m_axi_harq_bready),
    .o_bid(i_m_axi_harq_bid),
    .o_bresp(i_m_axi_harq_bresp),
    .i_arvalid(o_m_axi_harq_arvalid),
    .o_arready(i_m_axi_harq_arready),
    .i_arid(o_m_axi_harq_arid),
    .i_araddr(o_m_axi_harq_araddr),
    .i_arlen(o_m_axi_harq_arlen),
    .i_arsize(o_m_axi_harq_arsize),
    .i_arburst(o_m_axi_harq_arburst),
    .o_rvalid(i_m_axi_harq_rvalid),
    .i_rready(o_m_axi_harq_rready),
    .o_rid(i_m_axi_harq_rid),
    .o_rdata(i_m_axi_harq_rdata),
    .o_rresp(i_m_axi_harq_rresp),
    .o_rlast(i_m_axi_harq_rlast)
  );

  // Demapper
  ym_tb_stream_src u_llr_src (
    .i_clk(i_clk),
    .i_rst_n(model_rst_n),
    .o_tvalid(i_s_axis_llr_tvalid),
    .i_tready(o_s_axis_llr_tready),
    .o_tdata(i_s_axis_llr_tdata),
    .o_tuser(i_s_axis_llr_tuser),
    .o_tlast(i_s_axis_llr_tlast)
  );

  // Case state
  ym_tb_config cfg;
  ym_tb_beat_file host_init;
  ym_tb_beat_file harq_init;
  ym_tb_beat_file host_after_reset;
  ym_tb_beat_file llr;
  ym_tb_beat_file expect_host;
  ym_tb_beat_file expect_harq;
  ym_tb_beat_file expect_regs;
  ym_tb_beat_file expect_harq_after_reset;
  ym_tb_beat_file expect_harq_bursts;
  ym_tb_beat_file descriptors;
  ym_tb_job_file expect_jobs;
  string case_dir;
  string case_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 1_000_000;
  int unsigned seed;
  int unsigned num_jobs;
  int unsigned desc_size;
  int unsigned cmpl_size;
  logic [63:0] desc_base;
  logic [63:0] cmpl_base;
  logic [IRQ_W-1:0] irq_enable;
  bit serial;
  bit desc_refill;
  bit irq_race;
  bit irq_mode;
  bit perf_mode;
  bit perf_target_check;
  bit latency_mode;
  bit early_start_mode;
  longint unsigned early_start_first;
  int unsigned submitted = 0;
  int unsigned cmpl_seen = 0;
  int unsigned cmpl_index = 0;
  int unsigned expect_completions;
  int unsigned unsent_beats;
  longint unsigned cmpl_hold_until;
  longint unsigned cmpl_cycles[$];
  int unsigned harq_aw_count = 0;

  // TIME base and its write, from which the testbench bounds TIME in every cycle
  logic [TIME_W-1:0] time_base;
  logic [RESV_UNIT_W-1:0] budget_reserve;
  bit budget_rules;
  bit time_written = 0;
  bit time_each_job;
  int unsigned time_epoch = 0;
  longint unsigned time_write_first;
  longint unsigned time_write_last;
  longint unsigned release_cycle;
  bit deadline_irq_seen = 0;
  int unsigned irq_clear_index = 0;
  int unsigned srst_cmpl_index = 0;
  int unsigned soft_bound_checks = 0;

  // Soft-reset window bookkeeping
  bit srst_watch = 0;
  bit desc_wait = 0;
  longint unsigned srst_first_ready = '1;

  // Host bursts by kind: descriptor reads, output writes and completion writes
  int unsigned desc_ar_count = 0;
  int unsigned out_aw_count = 0;
  int unsigned cmpl_aw_count = 0;
  int unsigned desc_reads_open = 0;
  int unsigned out_writes_open = 0;
  int unsigned cmpl_writes_open = 0;

  always @(posedge i_clk) begin
    if (!model_rst_n) begin
      desc_ar_count <= 0;
      out_aw_count <= 0;
      cmpl_aw_count <= 0;
      desc_reads_open <= 0;
      out_writes_open <= 0;
      cmpl_writes_open <= 0;
    end else if (i_rst_n) begin
      desc_ar_count <= desc_ar_count +
          32'(o_m_axi_host_arvalid && i_m_axi_host_arready && o_m_axi_host_arid == HOST_ID_DESC);
      desc_reads_open <= desc_reads_open +
          32'(o_m_axi_host_arvalid && i_m_axi_host_arready && o_m_axi_host_arid == HOST_ID_DESC) -
          32'(i_m_axi_host_rvalid && o_m_axi_host_rready && i_m_axi_host_rlast &&
              i_m_axi_host_rid == HOST_ID_DESC);
      out_aw_count <= out_aw_count +
          32'(o_m_axi_host_awvalid && i_m_axi_host_awready && o_m_axi_host_awid == HOST_ID_OUT);
      out_writes_open <= out_writes_open +
          32'(o_m_axi_host_awvalid && i_m_axi_host_awready && o_m_axi_host_awid == HOST_ID_OUT) -
          32'(i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_OUT);
      cmpl_aw_count <= cmpl_aw_count +
          32'(o_m_axi_host_awvalid && i_m_axi_host_awready && o_m_axi_host_awid == HOST_ID_CMPL);
      cmpl_writes_open <= cmpl_writes_open +
          32'(o_m_axi_host_awvalid && i_m_axi_host_awready && o_m_axi_host_awid == HOST_ID_CMPL) -
          32'(i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_CMPL);
    end
  end

  // Completion entries as written at the host port, with the cycle of their address
  logic [AXI_ID_W-1:0] port_aw_id[$];
  longint unsigned port_aw_cycle[$];
  int unsigned port_aw_beats[$];
  logic [AXI_DATA_W-1:0] port_w_data[$];
  logic [CMPL_BYTES*8-1:0] cmpl_entry[$];
  longint unsigned cmpl_entry_cycle[$];
  logic [1:0] cmpl_entry_resp[$];
  int unsigned cmpl_time_epoch[$];
  longint unsigned cmpl_time_first[$];
  longint unsigned cmpl_time_last[$];

  always @(posedge i_clk) begin
    logic [CMPL_BYTES*8-1:0] entry;
    if (!model_rst_n) begin
      port_aw_id.delete();
      port_aw_cycle.delete();
      port_aw_beats.delete();
      port_w_data.delete();
      cmpl_entry.delete();
      cmpl_entry_cycle.delete();
      cmpl_entry_resp.delete();
      cmpl_time_epoch.delete();
      cmpl_time_first.delete();
      cmpl_time_last.delete();
    end else if (i_rst_n) begin
      if (o_m_axi_host_awvalid && i_m_axi_host_awready) begin
        port_aw_id.push_back(o_m_axi_host_awid);
        port_aw_cycle.push_back(cycle);
        port_aw_beats.push_back(int'(o_m_axi_host_awlen) + 1);
      end
      if (o_m_axi_host_wvalid && i_m_axi_host_wready) port_w_data.push_back(o_m_axi_host_wdata);

      // Pair each address with its beats in order, whichever the memory took first
      while (port_aw_id.size() != 0 && port_w_data.size() >= int'(port_aw_beats[0])) begin
        if (port_aw_id[0] == HOST_ID_CMPL) begin
          entry = '0;
          for (int b = 0; b < int'(CMPL_BEATS) && b < int'(port_aw_beats[0]); b++)
          entry[b*AXI_DATA_W+:AXI_DATA_W] = port_w_data[b];
          cmpl_entry.push_back(entry);
          cmpl_entry_cycle.push_back(port_aw_cycle[0]);
          cmpl_time_epoch.push_back(time_epoch);
          cmpl_time_first.push_back(time_write_first);
          cmpl_time_last.push_back(time_write_last);
        end
        repeat (port_aw_beats[0]) void'(port_w_data.pop_front());
        void'(port_aw_id.pop_front());
        void'(port_aw_cycle.pop_front());
        void'(port_aw_beats.pop_front());
      end
      if (i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_CMPL)
        cmpl_entry_resp.push_back(i_m_axi_host_bresp);
    end
  end

  // Note the host bursts open when the slave takes a write of DESC_PROD or CONTROL.SOFT_RESET
  bit reg_aw_taken = 0;
  bit reg_w_taken = 0;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;
  int unsigned doorbells_in_fetch = 0;
  int unsigned doorbells_idle = 0;
  bit srst_taken = 0;
  int unsigned srst_desc_open;
  int unsigned srst_out_open;
  int unsigned srst_cmpl_open;
  int unsigned srst_soft_open;
  bit srst_draining;

  always @(posedge i_clk) begin
    bit aw_now;
    bit w_now;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] data;
    if (!i_rst_n) begin
      reg_aw_taken = 0;
      reg_w_taken = 0;
    end else begin
      aw_now = i_s_axil_awvalid && o_s_axil_awready;
      w_now = i_s_axil_wvalid && o_s_axil_wready;
      if (aw_now) reg_aw_addr = i_s_axil_awaddr;
      if (w_now) reg_w_data = i_s_axil_wdata;
      reg_aw_taken |= aw_now;
      reg_w_taken |= w_now;
      if (reg_aw_taken && reg_w_taken) begin
        addr = {reg_aw_addr[AXIL_ADDR_W-1:2], 2'b00};
        data = reg_w_data;
        reg_aw_taken = 0;
        reg_w_taken = 0;
        if (addr == REG_DESC_PROD) begin
          if (desc_reads_open != 0) doorbells_in_fetch++;
          else doorbells_idle++;
        end
        if (addr == REG_CONTROL && data[1]) begin
          srst_taken = 1;
          srst_desc_open = desc_reads_open;
          srst_out_open = out_writes_open;
          srst_cmpl_open = cmpl_writes_open;
          srst_soft_open = u_soft_check.soft_open;
          srst_draining = u_cover_soft.draining != '0;
        end
      end
    end
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle == max_cycles) begin
      note_error($sformatf(
                 "watchdog: %0d cycles, %0d of %0d jobs complete, %0d LLR beats sent",
                 cycle,
                 cmpl_seen,
                 num_jobs,
                 u_llr_src.sent
                 ));
      finish_case();
    end
    if (cycle != 0 && cycle % 100_000 == 0)
      $display(
          "[tb] cycle %0d: %0d jobs submitted, %0d completions, %0d LLR beats sent",
          cycle,
          submitted,
          cmpl_seen,
          u_llr_src.sent
      );
  end

  // Completion write responses, for the throughput measurement
  always @(posedge i_clk) begin
    if (i_rst_n && i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_CMPL)
      cmpl_cycles.push_back(cycle);
  end

  // HARQ bursts in acceptance order, per channel
  logic [AXI_ADDR_W-1:0] harq_aw_addr[$];
  int unsigned harq_aw_beats[$];
  logic [AXI_ADDR_W-1:0] harq_ar_addr[$];
  int unsigned harq_ar_beats[$];

  always @(posedge i_clk) begin
    if (!model_rst_n) begin
      harq_aw_addr.delete();
      harq_aw_beats.delete();
      harq_ar_addr.delete();
      harq_ar_beats.delete();
    end else if (i_rst_n) begin
      if (o_m_axi_harq_awvalid && i_m_axi_harq_awready) begin
        harq_aw_addr.push_back(o_m_axi_harq_awaddr);
        harq_aw_beats.push_back(int'(o_m_axi_harq_awlen) + 1);
      end
      if (o_m_axi_harq_arvalid && i_m_axi_harq_arready) begin
        harq_ar_addr.push_back(o_m_axi_harq_araddr);
        harq_ar_beats.push_back(int'(o_m_axi_harq_arlen) + 1);
      end
    end
  end

  // Compare the HARQ bursts with the order and cuts of the specification
  function automatic void compare_harq_bursts(ym_tb_beat_file expected);
    int reads;
    int writes;
    int errors;
    bit write;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned beats;
    reads = 0;
    writes = 0;
    errors = 0;
    for (int i = 0; i < expected.size(); i++) begin
      write = expected.mask[i][0];
      if (write ? writes >= harq_aw_addr.size() : reads >= harq_ar_addr.size()) begin
        note_error($sformatf(
                   "HARQ %s %0d at %h missing",
                   write ? "write" : "read",
                   write ? writes + 1 : reads + 1,
                   expected.addr[i]
                   ));
        return;
      end
      addr = write ? harq_aw_addr[writes] : harq_ar_addr[reads];
      beats = write ? harq_aw_beats[writes] : harq_ar_beats[reads];
      if (addr !== expected.addr[i] || beats != int'(expected.data[i])) begin
        errors++;
        if (errors <= SHOW_MISMATCHES)
          note_error($sformatf(
                     "HARQ %s %0d: expected %h, %0d beats, seen %h, %0d beats",
                     write ? "write" : "read",
                     write ? writes + 1 : reads + 1,
                     expected.addr[i],
                     expected.data[i],
                     addr,
                     beats
                     ));
      end
      if (write) writes++;
      else reads++;
    end
    if (writes != harq_aw_addr.size() || reads != harq_ar_addr.size())
      note_error($sformatf(
                 "HARQ bursts: %0d writes and %0d reads expected, %0d and %0d seen",
                 writes,
                 reads,
                 harq_aw_addr.size(),
                 harq_ar_addr.size()
                 ));
    $display("[tb] HARQ bursts: %0d writes and %0d reads compared, %0d differ", writes, reads, errors);
  endfunction

  // HARQ write addresses accepted since the last hard reset, for the soft-reset trigger
  always @(posedge i_clk) begin
    if (!model_rst_n) harq_aw_count <= 0;
    else if (i_rst_n && o_m_axi_harq_awvalid && i_m_axi_harq_awready) harq_aw_count <= harq_aw_count + 1;
  end

  // First cycle with a ready of the stream since the soft reset
  always @(posedge i_clk) begin
    if (srst_watch && srst_first_ready == '1 && o_s_axis_llr_tready) srst_first_ready <= cycle;
  end

  // Record address offers that start a new burst of the decode direction during its soft reset.
  // An offer in the first quiesce cycle, which is also the cycle of the B response, was decided
  // before the reset and is allowed. Descriptor reads are kept apart with every cycle of the host
  // read port, because one decided before the reset may wait in the read arbiter.
  typedef struct {
    longint unsigned cycle;
    bit valid;
    logic [AXI_ID_W-1:0] id;
    bit ready;
  } host_ar_t;

  logic [3:0] master_pending_q;
  longint unsigned srst_burst_cycles[$];
  longint unsigned srst_desc_cycles[$];
  host_ar_t srst_ar_trace[$];
  bit srst_trace = 0;

  always @(posedge i_clk) begin
    logic [3:0] valid;
    logic [3:0] decode;
    logic [3:0] ready;
    valid = {o_m_axi_host_awvalid, o_m_axi_host_arvalid, o_m_axi_harq_awvalid, o_m_axi_harq_arvalid};
    decode = {
      o_m_axi_host_awvalid && o_m_axi_host_awid inside {HOST_ID_OUT, HOST_ID_CMPL, HOST_ID_SOFT},
      o_m_axi_host_arvalid && o_m_axi_host_arid == HOST_ID_DESC,
      o_m_axi_harq_awvalid,
      o_m_axi_harq_arvalid
    };
    ready = {i_m_axi_host_awready, i_m_axi_host_arready, i_m_axi_harq_awready, i_m_axi_harq_arready};
    if (srst_watch && (decode & ~master_pending_q & 4'b1011) != '0) srst_burst_cycles.push_back(cycle);
    if (srst_watch && decode[2] && !master_pending_q[2]) srst_desc_cycles.push_back(cycle);
    if (srst_trace)
      srst_ar_trace.push_back('{cycle, o_m_axi_host_arvalid, o_m_axi_host_arid, i_m_axi_host_arready});
    master_pending_q <= i_rst_n ? valid & ~ready : '0;
  end

  // End of the run
  task automatic finish_case();
    if (error_count == 0) begin
      $display("PASS %s", case_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", case_name, first_error, error_count);
      $fatal(1, "FAIL %s", case_name);
    end
  endtask

  // Stop at once on a broken setup
  task automatic setup_error(string text);
    note_error(text);
    finish_case();
  endtask

  // Read one case file, a missing required file is an error
  function automatic ym_tb_beat_file read_file(string name, ym_tb_file_kind_e kind, bit required);
    ym_tb_beat_file file;
    int count;
    file = new();
    count = file.load({case_dir, "/", name}, kind);
    if (count < 0 && required) note_error($sformatf("cannot open %s/%s", case_dir, name));
    else if (count >= 0) $display("[tb] %s: %0d entries", name, count);
    return count < 0 ? null : file;
  endfunction

  // Plusargs of the command line, or of the case's sim_args file, so that a run started without
  // them still performs the checks the case asks for
  string case_args[$];

  function automatic void load_case_args();
    int fd;
    string line;
    string words[$];
    fd = $fopen({case_dir, "/sim_args"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      split_words(line, words);
      foreach (words[i]) if (words[i].len() > 1 && words[i][0] == "+") case_args.push_back(words[i]);
    end
    $fclose(fd);
    if (case_args.size() != 0) $display("[tb] sim_args of the case: %0d plusargs", case_args.size());
  endfunction

  function automatic bit case_flag(string name);
    if ($test$plusargs(name)) return 1;
    foreach (case_args[i])
    if (case_args[i].len() > name.len() && case_args[i].substr(1, name.len()) == name) return 1;
    return 0;
  endfunction

  // Decimal value of +NAME=N from the command line first, then from sim_args
  function automatic bit case_value(string name, inout longint unsigned value);
    string prefix;
    longint unsigned parsed;
    if ($value$plusargs({name, "=%d"}, parsed)) begin
      value = parsed;
      return 1;
    end
    prefix = {"+", name, "="};
    foreach (case_args[i]) begin
      if (case_args[i].len() > prefix.len() && case_args[i].substr(0, prefix.len() - 1) == prefix) begin
        value = parse_number(case_args[i].substr(prefix.len(), case_args[i].len() - 1));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit soft_reset_requested();
    return cfg.has("soft_reset_at_beat") || cfg.has("soft_reset_at_harq_aw") || host_soft_reset();
  endfunction

  function automatic bit host_soft_reset();
    return cfg.has("soft_reset_at_desc_ar") || cfg.has("soft_reset_at_out_aw") || cfg.has(
        "soft_reset_at_cmpl_aw") || cfg.has("soft_reset_at_soft_aw") || cfg.has("soft_reset_at_drain");
  endfunction

  // Load config.txt and every case file
  task automatic load_case();
    if (!$value$plusargs("case_dir=%s", case_dir)) setup_error("no +case_dir=DIR given");
    if (!$value$plusargs("case=%s", case_name)) begin
      int slash;
      slash = -1;
      for (int i = 0; i < case_dir.len(); i++) if (case_dir[i] == "/") slash = i;
      case_name = case_dir.substr(slash + 1, case_dir.len() - 1);
    end
    load_case_args();
    cfg = new();
    if (!cfg.load({case_dir, "/config.txt"})) setup_error($sformatf("cannot open %s/config.txt", case_dir));
    desc_base = cfg.need("desc_base");
    desc_size = int'(cfg.need("desc_size"));
    cmpl_base = cfg.need("cmpl_base");
    cmpl_size = int'(cfg.need("cmpl_size"));
    num_jobs = int'(cfg.need("num_jobs"));
    serial = cfg.get("serial", 0) != 0;
    desc_refill = cfg.get("desc_refill", 0) != 0;
    irq_race = cfg.get("irq_race", 0) != 0;
    irq_enable = IRQ_W'(cfg.get("irq_enable", 0));
    irq_mode = irq_enable[IRQ_CMPL];
    max_cycles = cfg.get("max_cycles", 1_000_000);
    seed = int'(cfg.get("seed", 1));
    begin
      longint unsigned value;
      value = seed;
      void'(case_value("tb_seed", value));
      seed = int'(value);
    end
    perf_mode = case_flag("perf");
    perf_target_check = !case_flag("no_perf_target");
    early_start_first = 0;
    early_start_mode = case_value("early_start", early_start_first);
    latency_mode = case_flag("latency") || early_start_mode;
    if (desc_size == 0 || desc_size > 65536 || cmpl_size == 0 || cmpl_size > 65536)
      note_error("ring sizes must be 1 to 65536 entries");
    if (num_jobs >= desc_size && !desc_refill)
      note_error($sformatf("%0d jobs do not fit a ring of %0d entries", num_jobs, desc_size));
    if (desc_refill && soft_reset_requested()) note_error("desc_refill and a soft reset exclude each other");
    if (irq_race && (serial || soft_reset_requested()))
      note_error("irq_race needs serial 0 and no soft reset");
    expect_completions = int'(cfg.get("expect_completions", num_jobs));
    unsent_beats = int'(cfg.get("unsent_beats", 0));
    cmpl_hold_until = cfg.get("cmpl_hold_cycles", 0);
    time_base = TIME_W'(cfg.need("time_base"));
    budget_reserve = RESV_UNIT_W'(cfg.need("budget_reserve"));
    budget_rules = cfg.get("budget_rules", 0) != 0;
    time_each_job = cfg.get("time_each_job", 0) != 0;
    if (time_each_job && !serial) note_error("time_each_job needs serial 1");
    if (cfg.need("budget_reserve") > 64'hFFFF) note_error("budget_reserve does not fit 16 bits");
    if (soft_reset_requested() && serial) note_error("a soft reset needs serial 0");
    desc_wait = cfg.get("soft_reset_desc_wait", 0) != 0;
    if (desc_wait && !cfg.has("soft_reset_at_desc_ar"))
      note_error("soft_reset_desc_wait needs soft_reset_at_desc_ar");
    if (int'(cfg.has(
            "soft_reset_at_beat"
        )) + int'(cfg.has(
            "soft_reset_at_harq_aw"
        )) + int'(cfg.has(
            "soft_reset_at_desc_ar"
        )) + int'(cfg.has(
            "soft_reset_at_out_aw"
        )) + int'(cfg.has(
            "soft_reset_at_cmpl_aw"
        )) + int'(cfg.has(
            "soft_reset_at_soft_aw"
        )) + int'(cfg.has(
            "soft_reset_at_drain"
        )) > 1)
      note_error("a case has one soft-reset trigger");
    if (host_soft_reset() && !cfg.has("soft_reset_pause_beat"))
      note_error("a soft reset at a host burst needs soft_reset_pause_beat");
    if (cfg.has("soft_reset_at_harq_aw") && !cfg.has("soft_reset_pause_beat"))
      note_error("soft_reset_at_harq_aw needs soft_reset_pause_beat");
    if (expect_completions > num_jobs)
      note_error($sformatf("%0d completions expected for %0d jobs", expect_completions, num_jobs));
    u_enc.configure(cfg, num_jobs, perf_target_check, soft_reset_requested());
    irq_enable = IRQ_W'(cfg.get("irq_enable", 0) | 64'(u_enc.irq_bits()));

    host_init = read_file("host_init.hex", FILE_MEM, 1);
    harq_init = read_file("harq_init.hex", FILE_MEM, 1);
    llr = read_file("llr.hex", FILE_STREAM, 1);
    expect_host = read_file("expect_host.hex", FILE_EXPECT, 1);
    expect_harq = read_file("expect_harq.hex", FILE_EXPECT, 1);
    expect_regs = read_file("expect_regs.txt", FILE_REGS, 1);
    expect_harq_bursts = read_file("expect_harq_bursts.txt", FILE_REGS, 0);
    expect_jobs = new();
    if (expect_jobs.load({case_dir, "/expect_jobs.txt"}) < 0)
      note_error($sformatf("cannot open %s/expect_jobs.txt", case_dir));
    else
      $display(
          "[tb] expect_jobs.txt: %0d completions, %0d budget results, %0d soft_en jobs",
          expect_jobs.job.size(),
          expect_jobs.count.num(),
          expect_jobs.streams.size()
      );
    u_soft_check.load(expect_jobs);
    if (desc_refill) begin
      descriptors = read_file("descriptors.hex", FILE_MEM, 1);
      if (descriptors != null && descriptors.size() != int'(num_jobs))
        note_error($sformatf(
                   "descriptors.hex holds %0d descriptors for %0d jobs", descriptors.size(), num_jobs));
    end
    u_enc.load_files();
    u_part.load(case_dir);
    if (soft_reset_requested()) begin
      host_after_reset = read_file("host_after_reset.hex", FILE_MEM, 1);
      expect_harq_after_reset = read_file("expect_harq_after_reset.hex", FILE_EXPECT, 0);
      void'(cfg.need("jobs_after_reset"));
    end
    if (error_count != 0) finish_case();

    $display(
        "[tb] case %s: %0d jobs, serial %0d, %s, host latency %0d..%0d, HARQ latency %0d..%0d, backpressure %0d%%, stream gap %0d%%, seed %0d",
        case_name, num_jobs, serial, irq_mode ? "interrupt" : "polling", cfg.get("host_lat_min", 1), cfg.get(
        "host_lat_max", 1), cfg.get("harq_lat_min", 1), cfg.get("harq_lat_max", 1), cfg.get("backpressure", 0
        ), cfg.get("stream_gap", 0), seed);
  endtask

  // Model settings, taken once per run
  task automatic configure_models();
    int unsigned backpressure;
    backpressure = int'(cfg.get("backpressure", 0));
    if (backpressure > 90) backpressure = 90;
    u_host_mem.lat_min = int'(cfg.get("host_lat_min", 1));
    u_host_mem.lat_max = int'(cfg.get("host_lat_max", cfg.get("host_lat_min", 1)));
    u_harq_mem.lat_min = int'(cfg.get("harq_lat_min", 1));
    u_harq_mem.lat_max = int'(cfg.get("harq_lat_max", cfg.get("harq_lat_min", 1)));
    if (cfg.has("harq_write_lat_min")) begin
      u_harq_mem.write_lat_min = int'(cfg.get("harq_write_lat_min", 1));
      u_harq_mem.write_lat_max = int'(cfg.get("harq_write_lat_max", cfg.get("harq_write_lat_min", 1)));
    end
    u_host_mem.backpressure = backpressure;
    u_harq_mem.backpressure = backpressure;
    u_host_mem.write_backpressure = int'(cfg.get("host_write_backpressure", 0));
    if (u_host_mem.write_backpressure > 99) u_host_mem.write_backpressure = 99;
    u_regs.delay_max = int'(cfg.get("reg_delay_max", 3));
    u_llr_src.gap = int'(cfg.get("stream_gap", 0));
    if (u_llr_src.gap > 90) u_llr_src.gap = 90;
    u_host_mem.rng = (seed * 32'h9E37_79B1) ^ 32'h0000_1357 | 32'h1;
    u_harq_mem.rng = (seed * 32'h85EB_CA77) ^ 32'h0002_4680 | 32'h1;
    u_llr_src.rng = (seed * 32'hC2B2_AE3D) ^ 32'h0013_5790 | 32'h1;
    u_regs.rng = (seed * 32'h27D4_EB2F) ^ 32'h0246_8ACE | 32'h1;
    u_host_mem.rresp_err_id = int'(HOST_ID_DESC);
    u_host_mem.soft_id = int'(HOST_ID_SOFT);
    u_host_mem.reorder = int'(cfg.get("host_reorder", 0));
    if (u_host_mem.reorder > 90) u_host_mem.reorder = 90;
    foreach (u_host_mem.id_apart[i])
      u_host_mem.id_apart[i] = i inside {HOST_ID_ENC_DESC, HOST_ID_PAYLOAD, HOST_ID_ENC_OUT, HOST_ID_ENC_CMPL};
    u_host_mem.trace = case_flag("trace_bursts");
    u_harq_mem.trace = case_flag("trace_bursts");

    // Error responses; those of one job are placed when it is submitted
    foreach (cfg.inject[i]) begin
      if (cfg.inject[i].job >= 0) begin
        if (!serial) setup_error("inject_job needs serial 1");
        if (!(cfg.inject[i].kind inside {"harq_bresp_err", "harq_rresp_err", "host_bresp_err", "soft_bresp_err"}))
          setup_error($sformatf("unknown inject kind %s", cfg.inject[i].kind));
        continue;
      end
      case (cfg.inject[i].kind)
        "harq_bresp_err": u_harq_mem.bresp_err_at.push_back(cfg.inject[i].index);
        "harq_rresp_err": u_harq_mem.rresp_err_at.push_back(cfg.inject[i].index);
        "host_bresp_err": u_host_mem.bresp_err_at.push_back(cfg.inject[i].index);
        "soft_bresp_err": u_host_mem.soft_bresp_err_at.push_back(cfg.inject[i].index);
        "desc_rresp_err": u_host_mem.rresp_err_at.push_back(cfg.inject[i].index);
        "enc_desc_rresp_err": u_host_mem.id_rresp_err_at[HOST_ID_ENC_DESC].push_back(cfg.inject[i].index);
        "payload_rresp_err": u_host_mem.id_rresp_err_at[HOST_ID_PAYLOAD].push_back(cfg.inject[i].index);
        "enc_out_bresp_err": u_host_mem.id_bresp_err_at[HOST_ID_ENC_OUT].push_back(cfg.inject[i].index);
        "enc_cmpl_bresp_err": u_host_mem.id_bresp_err_at[HOST_ID_ENC_CMPL].push_back(cfg.inject[i].index);
        default: setup_error($sformatf("unknown inject kind %s", cfg.inject[i].kind));
      endcase
      $display("[tb] inject %s on burst %0d", cfg.inject[i].kind, cfg.inject[i].index);
    end
  endtask

  // Memory images and the stream, loaded while the models are in reset
  function automatic void load_models();
    u_host_mem.clear();
    u_host_mem.load(host_init);
    u_harq_mem.clear();
    u_harq_mem.load(harq_init);
    u_llr_src.clear();
    u_llr_src.load(llr);
    u_llr_src.pause_at = -1;
    submitted = 0;
    cmpl_seen = 0;
    cmpl_index = 0;
    cmpl_cycles.delete();
    time_written = 0;
    deadline_irq_seen = 0;
    irq_clear_index = 0;
    srst_cmpl_index = 0;
    u_enc.restart();
  endfunction

  // Reset everything, then write and read a register and offer a stream beat in the first cycle
  // after it; the memory models leave reset a cycle earlier, so their readies are up by then
  task automatic reset_and_start();
    logic [31:0] data;
    logic [1:0] resp;
    logic [1:0] write_resp;
    int unsigned hold;
    @(posedge i_clk);
    irq_check_en <= 1'b0;
    i_rst_n <= 1'b0;
    model_rst_n <= 1'b0;
    u_regs.reset_outputs();
    hold = 4 + (seed + 7 * u_regs.next_rand()) % 16;
    repeat (hold) @(posedge i_clk);
    load_models();
    u_llr_src.offer_first = 1;
    model_rst_n <= 1'b1;
    @(posedge i_clk);
    i_rst_n <= 1'b1;
    release_cycle = cycle + 1;
    irq_check_en <= 1'b1;
    fork
      u_regs.read32(REG_ID, data, resp, 1'b1);
      u_regs.write32(REG_DESC_BASE_LO, desc_base[31:0], write_resp, 1'b1);
    join
    if (resp !== AXI_RESP_OKAY || data !== ID_VALUE)
      note_error($sformatf("ID read in the first cycle after reset: %h response %0d", data, resp));
    if (write_resp !== AXI_RESP_OKAY)
      note_error($sformatf("DESC_BASE_LO write in the first cycle after reset: response %0d", write_resp));
    expect_reg(REG_DESC_BASE_LO, desc_base[31:0], '1, "DESC_BASE_LO written in the first cycle");
    $display("[tb] cycle %0d: reset released after %0d cycles, ID %h", cycle, hold, data);
  endtask

  // Compare a register with its expected value under a mask
  task automatic expect_reg(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] value, logic [31:0] mask, string what);
    logic [31:0] data;
    u_regs.read_ok(addr, data);
    if (((data ^ value) & mask) !== '0)
      note_error($sformatf("%s: register %h expected %h seen %h (mask %h)", what, addr, value, data, mask));
  endtask

  // Ring and interrupt setup
  task automatic program_registers();
    logic [31:0] data;
    expect_reg(REG_VERSION, VERSION_VALUE, '1, "VERSION");
    expect_reg(REG_BUILD, {10'b0, 2'(DEC_CORES), 2'b0, HARQ_COMPAND, DUAL_ISSUE, 6'b0, 10'(Z_MAX)},
               32'h0033_03FF, "BUILD");
    check_budget_registers();
    u_regs.write3_held_b('{REG_DESC_BASE_LO, REG_DESC_BASE_HI, REG_DESC_SIZE},
                         '{desc_base[31:0], desc_base[63:32], desc_size}, 8);
    u_regs.write_ok(REG_CMPL_BASE_LO, cmpl_base[31:0]);
    u_regs.write_ok(REG_CMPL_BASE_HI, cmpl_base[63:32]);
    u_regs.write_read_together(REG_CMPL_SIZE, cmpl_size, REG_DESC_BASE_LO, data);
    if (data !== desc_base[31:0])
      note_error($sformatf("DESC_BASE_LO reads %h, written %h", data, desc_base[31:0]));
    u_regs.write_ok(REG_IRQ_ENABLE, 32'(irq_enable));
    check_config_registers("setup");
    expect_reg(REG_DESC_PROD, 0, '1, "DESC_PROD after reset");
    expect_reg(REG_DESC_CONS, 0, '1, "DESC_CONS after reset");
    expect_reg(REG_CMPL_PROD, 0, '1, "CMPL_PROD after reset");
    expect_reg(REG_CMPL_CONS, 0, '1, "CMPL_CONS after reset");
    u_regs.write_ok(REG_CONTROL, 32'h1);
    $display("[tb] cycle %0d: rings at %h (%0d) and %h (%0d), IRQ_ENABLE %h, enabled", cycle, desc_base,
             desc_size, cmpl_base, cmpl_size, irq_enable);
  endtask

  task automatic check_config_registers(string when);
    expect_reg(REG_DESC_BASE_LO, desc_base[31:0], '1, {"DESC_BASE_LO ", when});
    expect_reg(REG_DESC_BASE_HI, desc_base[63:32], '1, {"DESC_BASE_HI ", when});
    expect_reg(REG_DESC_SIZE, desc_size, '1, {"DESC_SIZE ", when});
    expect_reg(REG_CMPL_BASE_LO, cmpl_base[31:0], '1, {"CMPL_BASE_LO ", when});
    expect_reg(REG_CMPL_BASE_HI, cmpl_base[63:32], '1, {"CMPL_BASE_HI ", when});
    expect_reg(REG_CMPL_SIZE, cmpl_size, '1, {"CMPL_SIZE ", when});
    expect_reg(REG_IRQ_ENABLE, 32'(irq_enable), 32'((1 << IRQ_W) - 1), {"IRQ_ENABLE ", when});
    expect_reg(REG_BUDGET_RESERVE, 32'(budget_reserve), '1, {"BUDGET_RESERVE ", when});
    if (time_written) check_time({"TIME ", when});
  endtask

  // TIME in a cycle lies between these bounds, because the write of the base took effect between
  // its handshake and its response, and the cycle after it reads the written value
  function automatic logic [TIME_W-1:0] time_low(longint unsigned at, longint unsigned write_last);
    return time_base + TIME_W'(at - write_last - 2);
  endfunction

  function automatic logic [TIME_W-1:0] time_high(longint unsigned at, longint unsigned write_first);
    return time_base + TIME_W'(at - write_first - 1);
  endfunction

  function automatic longint time_diff(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return longint'($signed(difference));
  endfunction

  task automatic check_time(string what);
    logic [31:0] data;
    logic [TIME_W-1:0] low;
    logic [TIME_W-1:0] high;
    u_regs.read_ok(REG_TIME, data);
    low = time_low(u_regs.last_ar_cycle, time_write_last);
    high = time_high(u_regs.cycle, time_write_first);
    if (time_diff(data, low) < 0 || time_diff(data, high) > 0)
      note_error($sformatf("%s: reads %h, expected %h to %h", what, data, low, high));
  endtask

  // Reset values of the budget registers and the width of BUDGET_RESERVE, then the case's reserve
  task automatic check_budget_registers();
    logic [31:0] data;
    longint low;
    longint high;
    u_regs.read_ok(REG_TIME, data);
    low = longint'(u_regs.last_ar_cycle) - longint'(release_cycle) - 1;
    high = longint'(u_regs.cycle) - longint'(release_cycle) + 1;
    if (longint'(data) < low || longint'(data) > high)
      note_error($sformatf("TIME after reset reads %0d, expected %0d to %0d", data, low, high));
    expect_reg(REG_BUDGET_RESERVE, 0, '1, "BUDGET_RESERVE after reset");
    expect_reg(REG_PERF_BUDGET_STOPS, 0, '1, "PERF_BUDGET_STOPS after reset");
    expect_reg(REG_ERR_DEADLINE, 0, '1, "ERR_DEADLINE after reset");
    expect_reg(REG_ITER_CYCLES, 0, '1, "ITER_CYCLES0 after reset");
    expect_reg(REG_ITER_CYCLES + 12'h4, 0, '1, "ITER_CYCLES1 after reset");
    expect_reg(REG_PERF_SOFT_BLOCKS, 0, '1, "PERF_SOFT_BLOCKS after reset");
    u_regs.write_ok(REG_BUDGET_RESERVE, '1);
    expect_reg(REG_BUDGET_RESERVE, 32'h0000_FFFF, '1, "BUDGET_RESERVE written with ones");
    u_regs.write_ok(REG_BUDGET_RESERVE, 32'(budget_reserve));
  endtask

  // Load TIME with the case's base right before a doorbell
  task automatic write_time_base();
    u_regs.write_ok(REG_TIME, time_base);
    time_write_first = u_regs.last_aw_cycle > u_regs.last_w_cycle ? u_regs.last_aw_cycle : u_regs.last_w_cycle;
    time_write_last = u_regs.last_b_cycle;
    time_written = 1;
    time_epoch++;
    check_time("TIME after its write");
    $display("[tb] cycle %0d: TIME loaded with %h", cycle, time_base);
  endtask

  // Collect new completions and hand their ring entries back
  task automatic update_completions(int unsigned expected_total);
    logic [31:0] prod;
    int unsigned delta;
    u_regs.read_ok(REG_CMPL_PROD, prod);
    if (prod >= cmpl_size) begin
      note_error($sformatf("CMPL_PROD %0d outside a ring of %0d", prod, cmpl_size));
      return;
    end
    delta = (prod + cmpl_size - cmpl_index) % cmpl_size;
    if (delta == 0) return;
    cmpl_seen += delta;
    cmpl_index = prod;
    $display("[tb] cycle %0d: %0d of %0d completions seen", cycle, cmpl_seen, expected_total);
    if (cmpl_seen > expected_total)
      note_error($sformatf("%0d completions for %0d jobs", cmpl_seen, expected_total));
    u_regs.write_ok(REG_CMPL_CONS, prod);
  endtask

  // Wait by interrupt or by polling until the given number of completions has been seen
  task automatic wait_completions(int unsigned target, int unsigned expected_total);
    logic [31:0] status;
    if (cycle < cmpl_hold_until) begin
      $display("[tb] cycle %0d: completion ring left undrained until cycle %0d", cycle, cmpl_hold_until);
      while (cycle < cmpl_hold_until) @(posedge i_clk);
    end
    while (cmpl_seen < target) begin
      if (irq_mode) begin
        while (o_irq !== 1'b1) @(posedge i_clk);
        u_regs.read_ok(REG_IRQ_STATUS, status);
        if (status[IRQ_DEADLINE]) deadline_irq_seen = 1;
        if ((status[IRQ_W-1:0] & irq_enable) == 0 && !u_enc.active)
          note_error($sformatf("o_irq high but IRQ_STATUS %h has no enabled cause", status));
        u_regs.write_ok(REG_IRQ_STATUS, status & ~ENC_IRQ_BITS);
        if ((status & ~ENC_IRQ_BITS) == 0) repeat (OTHER_CAUSE_WAIT) @(posedge i_clk);
      end else begin
        repeat (20 + u_regs.next_rand() % 400) @(posedge i_clk);
      end
      update_completions(expected_total);
      if (error_count > 20) finish_case();
    end
  endtask

  // Compare a memory model with an expectation file
  function automatic int compare_image(ym_tb_beat_file expected, bit harq, string label);
    int mismatches;
    logic [AXI_DATA_W-1:0] seen;
    logic [AXI_DATA_W-1:0] differ;
    mismatches = 0;
    for (int i = 0; i < expected.size(); i++) begin
      seen = harq ? u_harq_mem.get_beat(expected.addr[i]) : u_host_mem.get_beat(expected.addr[i]);
      differ = (seen ^ expected.data[i]) & byte_mask(expected.mask[i]);
      if (differ === '0) continue;
      mismatches++;
      if (mismatches > SHOW_MISMATCHES) continue;
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (differ[8*b+:8] !== 8'h00) begin
          note_error($sformatf(
                     "%s: byte %h expected %h seen %h",
                     label,
                     expected.addr[i] + 64'(b),
                     expected.data[i][8*b+:8],
                     seen[8*b+:8]
                     ));
          break;
        end
      end
      if (mismatches == 1)
        $display(
            "[tb] %s beat %h\n  expected %h\n  seen     %h\n  mask     %h",
            label,
            expected.addr[i],
            expected.data[i],
            seen,
            expected.mask[i]
        );
    end
    if (mismatches > SHOW_MISMATCHES)
      note_error($sformatf("%s: %0d of %0d beats differ", label, mismatches, expected.size()));
    else $display("[tb] %s: %0d beats compared, %0d differ", label, expected.size(), mismatches);
    return mismatches;
  endfunction

  // Error responses counted from the submission of job k; every earlier burst has finished
  function automatic void place_job_injects(int k);
    int unsigned index;
    foreach (cfg.inject[i]) begin
      if (cfg.inject[i].job != k) continue;
      case (cfg.inject[i].kind)
        "harq_bresp_err": begin
          index = u_harq_mem.write_bursts + cfg.inject[i].index;
          u_harq_mem.bresp_err_at.push_back(index);
        end
        "harq_rresp_err": begin
          index = u_harq_mem.counted_reads + cfg.inject[i].index;
          u_harq_mem.rresp_err_at.push_back(index);
        end
        "soft_bresp_err": begin
          index = u_host_mem.soft_writes + cfg.inject[i].index;
          u_host_mem.soft_bresp_err_at.push_back(index);
        end
        default: begin
          index = u_host_mem.counted_writes + cfg.inject[i].index;
          u_host_mem.bresp_err_at.push_back(index);
        end
      endcase
      $display("[tb] inject %s on burst %0d of job %0d, burst %0d of the port", cfg.inject[i].kind,
               cfg.inject[i].index, k, index);
    end
  endfunction

  // Submit the jobs one doorbell each, writing every descriptor into its entry once the ring has
  // room. Odd jobs ring while a descriptor read is open, even ones while none is.
  task automatic submit_refill();
    int unsigned fetched;
    logic [31:0] cons_seen;
    logic [31:0] cons;
    int unsigned waited;
    fetched = 0;
    cons_seen = 0;
    for (int unsigned k = 0; k < num_jobs; k++) begin
      while (k - fetched >= desc_size - 1) begin
        repeat (8 + u_regs.next_rand() % 32) @(posedge i_clk);
        u_regs.read_ok(REG_DESC_CONS, cons);
        fetched += (cons + desc_size - cons_seen) % desc_size;
        cons_seen = cons;
      end
      u_host_mem.put_beat(descriptors.addr[k], descriptors.data[k]);
      waited = 0;
      while ((k % 2 == 1) != (desc_reads_open != 0) && waited < 200) begin
        @(posedge i_clk);
        waited++;
      end
      u_regs.write_ok(REG_DESC_PROD, (k + 1) % desc_size);
      submitted = k + 1;
    end
    $display(
        "[tb] cycle %0d: %0d jobs submitted through a ring of %0d, %0d doorbells during a fetch, %0d between fetches",
        cycle, num_jobs, desc_size, doorbells_in_fetch, doorbells_idle);
    if (desc_size > 2 && (doorbells_in_fetch == 0 || doorbells_idle == 0))
      note_error($sformatf(
                 "doorbells: %0d during a fetch and %0d between fetches, the case needs both",
                 doorbells_in_fetch,
                 doorbells_idle
                 ));
  endtask

  // Clear IRQ_STATUS.CMPL and read CMPL_PROD in the same cycle, aimed at the cycles around the
  // response of each completion write. A completion that the read does not show was posted in or
  // after the cycle of the clear, so its cause must still be set afterwards.
  task automatic race_completions(int unsigned target);
    int unsigned attempts;
    int unsigned same_cycle;
    longint due;
    longint aim;
    longint unsigned write_cycle;
    logic [31:0] prod_before;
    logic [31:0] prod_after;
    logic [31:0] status;
    attempts = 0;
    same_cycle = 0;
    while (cmpl_seen < target) begin

      // Find the next completion response the host memory will issue
      due = -1;
      repeat (4000) begin
        @(negedge i_clk);
        due = u_host_mem.response_cycle(HOST_ID_CMPL);
        if (due >= 0) break;
      end

      // Step the aim through eight cycles around the response, so that some clear meets the set
      if (due >= 0) begin
        aim = due + longint'(attempts % RACE_OFFSETS) - RACE_OFFSETS / 2;
        while (longint'(u_host_mem.cycle) < aim) @(negedge i_clk);
        u_regs.write_read_together(REG_IRQ_STATUS, 32'(1 << IRQ_CMPL), REG_CMPL_PROD, prod_before);
        attempts++;
        write_cycle = u_regs.last_aw_cycle > u_regs.last_w_cycle ? u_regs.last_aw_cycle : u_regs.last_w_cycle;
        if (write_cycle == u_regs.last_ar_cycle) begin
          same_cycle++;
          u_regs.read_ok(REG_CMPL_PROD, prod_after);
          u_regs.read_ok(REG_IRQ_STATUS, status);
          if (prod_after != prod_before && !status[IRQ_CMPL])
            note_error($sformatf(
                       "W1C of IRQ_STATUS taken with a read of CMPL_PROD %0d in cycle %0d, then CMPL_PROD %0d and IRQ_STATUS.CMPL clear",
                       prod_before,
                       write_cycle,
                       prod_after
                       ));
        end
      end
      update_completions(target);
      if (error_count > 20) finish_case();
    end
    $display(
        "[tb] cycle %0d: %0d W1C writes of IRQ_STATUS aimed at completion responses, %0d taken with their read",
        cycle, attempts, same_cycle);
    if (same_cycle == 0) note_error("no W1C of IRQ_STATUS was taken in the cycle of its paired read");
  endtask

  // Submit the jobs and wait for their completions
  task automatic run_jobs(bit check_each);
    ym_tb_beat_file per_job;
    write_time_base();
    if (serial) begin
      for (int k = 0; k < int'(num_jobs); k++) begin
        if (time_each_job && k != 0) write_time_base();
        place_job_injects(k);
        if (desc_refill) u_host_mem.put_beat(descriptors.addr[k], descriptors.data[k]);
        u_regs.write_ok(REG_DESC_PROD, (k + 1) % desc_size);
        submitted = k + 1;
        $display("[tb] cycle %0d: job %0d submitted", cycle, k);
        wait_completions(k + 1, num_jobs);
        if (check_each) begin
          per_job = read_file($sformatf("expect_harq_%0d.hex", k), FILE_EXPECT, 1);
          if (per_job != null) void'(compare_image(per_job, 1, $sformatf("HARQ after job %0d", k)));
        end
      end
    end else if (desc_refill) begin
      fork
        submit_refill();
        wait_completions(expect_completions, expect_completions);
      join
    end else begin
      u_regs.write_ok(REG_DESC_PROD, num_jobs % desc_size);
      submitted = num_jobs;
      $display("[tb] cycle %0d: %0d jobs submitted, %0d completions expected", cycle, num_jobs,
               expect_completions);
      if (irq_race) race_completions(expect_completions);
      else wait_completions(expect_completions, expect_completions);
    end
  endtask

  // Hard reset in mid-traffic, with the models reset too
  task automatic hard_reset_in_traffic();
    longint unsigned at_beat;
    longint unsigned at_cycle;
    at_beat = llr.size() / 2;
    at_cycle = 0;
    void'(case_value("hard_reset_at_beat", at_beat));
    void'(case_value("hard_reset_at_cycle", at_cycle));
    if (at_beat == 0) at_beat = 1;
    $display("[tb] hard reset test: reset after LLR beat %0d or cycle %0d", at_beat, at_cycle);
    reset_and_start();
    program_registers();
    u_enc.program_registers();
    fork
      begin
        fork
          run_jobs(0);
          u_enc.run();
        join
      end
      begin
        while (u_llr_src.sent < at_beat && (at_cycle == 0 || cycle < at_cycle)) @(posedge i_clk);
        repeat (u_regs.next_rand() % 64) @(posedge i_clk);

        // Optionally hold the reset back until both memories have a burst in flight
        if (case_flag("hard_reset_in_flight")) begin
          repeat (5000) begin
            if (!u_harq_mem.idle() && !u_host_mem.idle()) break;
            @(posedge i_clk);
          end
          if (u_harq_mem.idle() || u_host_mem.idle())
            note_error("no cycle with bursts in flight on both masters for the hard reset");
        end
      end
    join_any
    disable fork;
    $display(
        "[tb] cycle %0d: hard reset with %0d LLR beats sent, %0d completions seen, host memory %s, HARQ memory %s",
        cycle, u_llr_src.sent, cmpl_seen, u_host_mem.idle() ? "idle" : "busy",
        u_harq_mem.idle() ? "idle" : "busy");
  endtask

  // Soft reset at the Nth accepted HARQ write address, with every earlier beat sent
  task automatic harq_soft_reset_trigger();
    longint unsigned at_aw;
    longint unsigned pause;
    int unsigned min_cmpl;
    at_aw = cfg.need("soft_reset_at_harq_aw");
    pause = cfg.need("soft_reset_pause_beat");
    min_cmpl = int'(cfg.get("soft_reset_after_completions", 0));
    u_llr_src.pause_at = longint'(pause);
    write_time_base();
    u_regs.write_ok(REG_DESC_PROD, num_jobs % desc_size);
    submitted = num_jobs;
    $display(
        "[tb] cycle %0d: %0d jobs submitted, soft reset at HARQ write address %0d after %0d completion writes",
        cycle, num_jobs, at_aw, min_cmpl);
    while (harq_aw_count < at_aw || cmpl_cycles.size() < min_cmpl) @(posedge i_clk);
    $display("[tb] cycle %0d: %0d HARQ write addresses, %0d completion writes, %0d LLR beats", cycle,
             harq_aw_count, cmpl_cycles.size(), u_llr_src.sent);

    // The case must reach its condition, or it tests nothing
    if (harq_aw_count != at_aw)
      note_error($sformatf(
                 "soft reset requested at HARQ write address %0d instead of %0d", harq_aw_count, at_aw));
    if (u_llr_src.sent != pause)
      note_error($sformatf("%0d of %0d LLR beats before the soft reset accepted", u_llr_src.sent, pause));
    if (!u_harq_mem.writes_open()) note_error("no HARQ write in flight when the soft reset was requested");
  endtask

  // Soft reset while the last job before it has a host burst open: its descriptor read, an output
  // write or its completion write. The jobs before it complete first.
  // Hold the host read port on an encode payload read, so that a descriptor read decided next
  // waits behind it in the read arbiter. The hold ends in the quiesce (soft_reset_open).
  task automatic hold_host_reads();
    longint unsigned start;
    bit held;
    start = cycle;
    held = 0;
    while (!held && cycle - start < READ_HOLD_WAIT) begin
      @(posedge i_clk);
      if (o_m_axi_host_arvalid && o_m_axi_host_arid == HOST_ID_PAYLOAD) begin
        u_host_mem.ar_hold = 1;
        repeat (3) @(posedge i_clk);
        held = o_m_axi_host_arvalid && !i_m_axi_host_arready && o_m_axi_host_arid == HOST_ID_PAYLOAD;
        if (!held) u_host_mem.ar_hold = 0;
      end
    end
    if (held)
      $display("[tb] cycle %0d: host read port held on payload read at %h", cycle, o_m_axi_host_araddr);
    else note_error($sformatf("no payload read to hold within %0d cycles", READ_HOLD_WAIT));
  endtask

  task automatic host_soft_reset_trigger();
    int unsigned first;
    longint unsigned pause;
    first = int'(cfg.get("soft_reset_submit_first", 0));
    pause = cfg.need("soft_reset_pause_beat");
    u_llr_src.pause_at = longint'(pause);
    write_time_base();
    if (first != 0) begin
      u_regs.write_ok(REG_DESC_PROD, first % desc_size);
      submitted = first;
      $display("[tb] cycle %0d: %0d jobs submitted, waiting for their completions", cycle, first);
      while (cmpl_cycles.size() < first) @(posedge i_clk);
    end
    if (desc_wait) hold_host_reads();
    u_regs.write_ok(REG_DESC_PROD, num_jobs % desc_size);
    submitted = num_jobs;
    if (desc_wait) begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset while descriptor read %0d waits", cycle,
               num_jobs, cfg.get("soft_reset_at_desc_ar", 0));
      repeat (READ_HOLD_DECIDE) @(posedge i_clk);
    end else if (cfg.has("soft_reset_at_desc_ar")) begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset at descriptor read %0d", cycle, num_jobs,
               cfg.get("soft_reset_at_desc_ar", 0));
      while (desc_ar_count < cfg.get("soft_reset_at_desc_ar", 0)) @(posedge i_clk);
    end else if (cfg.has("soft_reset_at_out_aw")) begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset at output write %0d", cycle, num_jobs,
               cfg.get("soft_reset_at_out_aw", 0));
      while (out_aw_count < cfg.get("soft_reset_at_out_aw", 0)) @(posedge i_clk);
    end else if (cfg.has("soft_reset_at_soft_aw")) begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset at soft-output write %0d", cycle, num_jobs,
               cfg.get("soft_reset_at_soft_aw", 0));
      while (u_soft_check.soft_aw_count < cfg.get("soft_reset_at_soft_aw", 0)) @(posedge i_clk);
    end else if (cfg.has("soft_reset_at_drain")) begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset at drain %0d", cycle, num_jobs, cfg.get(
               "soft_reset_at_drain", 0));
      while (u_cover_soft.drains_started < cfg.get("soft_reset_at_drain", 0)) @(posedge i_clk);
    end else begin
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset at completion write %0d", cycle, num_jobs,
               cfg.get("soft_reset_at_cmpl_aw", 0));
      while (cmpl_aw_count < cfg.get("soft_reset_at_cmpl_aw", 0)) @(posedge i_clk);
    end
    if (u_llr_src.sent != pause)
      note_error($sformatf("%0d of %0d LLR beats before the soft reset accepted", u_llr_src.sent, pause));
  endtask

  // The burst that the case names must still be open when the slave takes the CONTROL write
  function automatic void check_host_soft_reset();
    if (!srst_taken) note_error("the CONTROL write of the soft reset was not seen at the slave");
    else if (desc_wait && desc_ar_count >= cfg.get("soft_reset_at_desc_ar", 0))
      note_error("the held descriptor read was accepted before the soft reset was requested");
    else if (!desc_wait && cfg.has("soft_reset_at_desc_ar") && srst_desc_open == 0)
      note_error("no descriptor read open when the soft reset was requested");
    else if (cfg.has("soft_reset_at_out_aw") && srst_out_open == 0)
      note_error("no output write open when the soft reset was requested");
    else if (cfg.has("soft_reset_at_cmpl_aw") && srst_cmpl_open == 0)
      note_error("no completion write open when the soft reset was requested");
    else if (cfg.has("soft_reset_at_soft_aw") && srst_soft_open == 0)
      note_error("no soft-output write open when the soft reset was requested");
    else if (cfg.has("soft_reset_at_drain") && !srst_draining)
      note_error("no drain of soft values in progress when the soft reset was requested");
    $display(
        "[tb] soft reset requested with %0d descriptor reads, %0d output writes, %0d completion writes and %0d soft-output writes open, drain %s",
        srst_desc_open, srst_out_open, srst_cmpl_open, srst_soft_open,
        srst_draining ? "in progress" : "idle");
  endfunction

  // Hold a soft reset until one core decodes a kernel-only side while another one's result waits
  // for the output unit; a case that never gets there tests nothing, so it fails
  task automatic wait_kernel_only_held();
    longint unsigned start;
    start = cycle;
    while (!u_cover_cores.kernel_only_held && cycle - start < KERNEL_ONLY_WAIT) @(posedge i_clk);
    if (u_cover_cores.kernel_only_held)
      $display("[tb] cycle %0d: a core decodes a kernel-only side beside a held output", cycle);
    else
      note_error($sformatf("no kernel-only side beside a held output within %0d cycles", KERNEL_ONLY_WAIT));
  endtask

  // A descriptor read first offered after the first quiesce cycle was decided before the reset only
  // if it waited in the read arbiter from then on. The port then shows an encode read in every
  // cycle before it, and round robin grants no encode source twice meanwhile. The fetch has one
  // request open at a time, so at most one such read can appear.
  function automatic void check_desc_offers(longint unsigned first, longint unsigned last);
    int unsigned late;
    late = 0;
    foreach (srst_desc_cycles[i]) begin
      longint unsigned at;
      bit covered;
      bit blocked;
      bit twice;
      int unsigned grants;
      bit granted[2**AXI_ID_W];
      at = srst_desc_cycles[i];
      if (at <= first || at > last) continue;
      late++;
      blocked = 1;
      twice = 0;
      covered = 0;
      grants = 0;
      granted = '{default: 0};

      // Follow the port from the first quiesce cycle up to the offer
      foreach (srst_ar_trace[k]) begin
        if (srst_ar_trace[k].cycle == first) covered = 1;
        if (srst_ar_trace[k].cycle < first || srst_ar_trace[k].cycle >= at) continue;
        if (!srst_ar_trace[k].valid || !(srst_ar_trace[k].id inside {HOST_ID_ENC_DESC, HOST_ID_PAYLOAD})) begin
          blocked = 0;
        end else if (srst_ar_trace[k].ready) begin
          if (granted[srst_ar_trace[k].id]) twice = 1;
          granted[srst_ar_trace[k].id] = 1;
          grants++;
        end
      end
      if (late > 1 || !covered || !blocked || twice)
        note_error($sformatf("new descriptor read offered in cycle %0d, during the soft reset", at));
      else
        $display(
            "[tb] cycle %0d: descriptor read decided before the soft reset offered %0d cycles after the quiesce began, behind %0d encode reads",
            at,
            at - first,
            grants
        );
    end
    srst_desc_cycles.delete();
    srst_ar_trace.delete();
    if (desc_wait && late == 0)
      note_error("no descriptor read waited in the read arbiter through the first quiesce cycle");
  endfunction

  // Soft reset with the slave open: the request and then the same write in every cycle the slave
  // takes one, with reads that show the end. At a host burst that write is DESC_PROD, ignored
  // while the reset lasts and applied from the first cycle after it, so its value differs from
  // the index before the reset and from 0 where the jobs allow.
  task automatic soft_reset_open(output longint unsigned last_busy_ar, output int unsigned held);
    logic [AXIL_ADDR_W-1:0] addr;
    logic [31:0] value;
    longint unsigned first_idle_ar;
    int unsigned previous;
    int unsigned inside_reads;
    previous = num_jobs % desc_size;
    held = 0;
    addr = REG_IRQ_ENABLE;
    value = 32'(irq_enable);
    if (host_soft_reset()) begin
      u_host_mem.load(host_after_reset);
      held = u_enc.stream_index(previous, int'(cfg.get("jobs_after_reset", 0)) % desc_size);
      addr = REG_DESC_PROD;
      value = held;
    end else if (cfg.has("soft_reset_held_addr")) begin
      addr = AXIL_ADDR_W'(cfg.get("soft_reset_held_addr", 0));
      value = 32'(cfg.get("soft_reset_held_value", 0));
    end
    u_regs.stream_stop = 0;
    srst_ar_trace.delete();
    srst_trace = 1;
    fork
      u_regs.write_stream(REG_CONTROL, 32'h3, addr, value);
      begin
        while (u_regs.stream_answered.size() == 0) @(posedge i_clk);
        srst_first_ready = '1;
        srst_watch = 1;
        if (desc_wait) begin
          fork
            begin
              repeat (READ_HOLD_RELEASE) @(posedge i_clk);
              u_host_mem.ar_hold = 0;
            end
          join_none
        end
        if (host_soft_reset()) begin
          check_host_soft_reset();
          u_llr_src.pause_at = -1;
        end
        $display("[tb] cycle %0d: soft reset requested", cycle);
        u_enc.watch_reset(1, host_soft_reset(), previous, last_busy_ar, first_idle_ar, inside_reads);
        repeat (4) @(posedge i_clk);
        u_regs.stream_stop = 1;
      end
    join
    srst_watch = 0;
    u_enc.check_stream(last_busy_ar, first_idle_ar, "decode");
    foreach (srst_burst_cycles[i]) begin
      if (srst_burst_cycles[i] > u_regs.stream_answered[0] && srst_burst_cycles[i] <= last_busy_ar)
        note_error($sformatf(
                   "new burst offered on a master in cycle %0d, during the soft reset", srst_burst_cycles[i]
                   ));
    end
    srst_burst_cycles.delete();
    srst_trace = 0;
    check_desc_offers(u_regs.stream_answered[0], last_busy_ar);
    $display("[tb] soft reset: %0d writes of register %h = %h, %0d index reads inside the reset",
             u_regs.stream_taken.size() - 1, addr, value, inside_reads);
  endtask

  // Soft reset in mid-packet or during HARQ writes, then the jobs listed after it
  task automatic soft_reset_case();
    longint unsigned at_beat;
    longint unsigned delay;
    int unsigned jobs_after;
    logic [31:0] data;
    longint unsigned last_busy_ar;
    int unsigned held;
    jobs_after = int'(cfg.need("jobs_after_reset"));
    delay = 0;
    if (cfg.has("soft_reset_at_beat")) begin
      at_beat = cfg.need("soft_reset_at_beat");
      u_llr_src.pause_at = longint'(at_beat);
      write_time_base();
      u_regs.write_ok(REG_DESC_PROD, num_jobs % desc_size);
      submitted = num_jobs;
      $display("[tb] cycle %0d: %0d jobs submitted, soft reset after LLR beat %0d", cycle, num_jobs, at_beat);
      while (u_llr_src.sent < at_beat || cmpl_cycles.size() < int'(cfg.get(
          "soft_reset_after_completions", 0
      )))
      @(posedge i_clk);

      // Let the design work on the beats it has before the reset hits
      if (case_value("soft_reset_delay", delay)) begin
        $display("[tb] cycle %0d: beat %0d accepted, %0d completion writes, soft reset in %0d cycles", cycle,
                 at_beat, cmpl_cycles.size(), delay);
        repeat (delay) @(posedge i_clk);
      end
      if (case_flag("soft_reset_kernel_only_held")) wait_kernel_only_held();
    end else begin
      if (host_soft_reset()) host_soft_reset_trigger();
      else harq_soft_reset_trigger();
    end

    // Request the soft reset and watch it to its end
    irq_check_en <= 1'b0;
    srst_taken = 0;
    soft_reset_open(last_busy_ar, held);
    $display("[tb] cycle %0d: soft reset done, last seen in progress at cycle %0d", cycle, last_busy_ar);

    // Ring indices cleared, configuration kept. At a host burst the DESC_PROD writes taken right
    // after the reset have started new jobs, so their fetch may already have moved DESC_CONS.
    if (cfg.get("soft_reset_held_addr", 0) == 64'(REG_BUDGET_RESERVE))
      budget_reserve = RESV_UNIT_W'(cfg.get("soft_reset_held_value", 0));
    u_regs.write_ok(REG_IRQ_STATUS, u_enc.active ? ~ENC_IRQ_BITS : '1);
    deadline_irq_seen = 0;
    irq_clear_index = cmpl_entry.size();
    srst_cmpl_index = cmpl_entry.size();
    u_soft_check.soft_reset_done();
    if (host_soft_reset()) begin
      expect_reg(REG_CMPL_PROD, 0, '1, "CMPL_PROD after soft reset");
      expect_reg(REG_DESC_PROD, held, '1, "DESC_PROD written after the soft reset");
      u_regs.read_ok(REG_DESC_CONS, data);
      if (data > held)
        note_error($sformatf("DESC_CONS %0d after the soft reset, %0d jobs submitted", data, held));
    end else begin
      expect_reg(REG_DESC_PROD, 0, '1, "DESC_PROD after soft reset");
      expect_reg(REG_DESC_CONS, 0, '1, "DESC_CONS after soft reset");
      expect_reg(REG_CMPL_PROD, 0, '1, "CMPL_PROD after soft reset");
    end
    expect_reg(REG_CMPL_CONS, 0, '1, "CMPL_CONS after soft reset");
    expect_reg(REG_CONTROL, 32'h1, 32'h3, "CONTROL after soft reset");
    check_config_registers("after soft reset");
    u_part.after_soft_reset();
    if (u_enc.active) begin
      expect_reg(REG_ENC_CONTROL, 32'(1) << ENC_CONTROL_ENABLE, 32'(1) << ENC_CONTROL_ENABLE,
                 "ENC_CONTROL after the decode soft reset");
      u_enc.check_config("after the decode soft reset");
    end
    irq_check_en <= 1'b1;

    // Completions posted before the reset, and the HARQ memory the reset left
    if (cfg.has(
            "completions_before_reset"
        ) && cmpl_cycles.size() != int'(cfg.get(
            "completions_before_reset", 0
        )))
      note_error($sformatf(
                 "%0d completion writes before the soft reset ended, expected %0d",
                 cmpl_cycles.size(),
                 cfg.get(
                     "completions_before_reset", 0
                 )
                 ));
    if (expect_harq_after_reset != null)
      void'(compare_image(expect_harq_after_reset, 1, "HARQ memory after the soft reset"));

    // New descriptors at the start of the ring, then the rest of the stream
    cmpl_seen = 0;
    cmpl_index = 0;
    cmpl_cycles.delete();
    if (!host_soft_reset()) begin
      u_host_mem.load(host_after_reset);
      u_llr_src.pause_at = -1;
      u_regs.write_ok(REG_DESC_PROD, jobs_after % desc_size);
    end else if (held != jobs_after % desc_size) begin
      u_regs.write_ok(REG_DESC_PROD, jobs_after % desc_size);
    end
    submitted = jobs_after;
    $display("[tb] cycle %0d: %0d jobs submitted after the soft reset", cycle, jobs_after);
    wait_completions(jobs_after, jobs_after);
  endtask

  // Throughput between the first and the last completion
  task automatic report_perf();
    longint unsigned span;
    int unsigned blocks;
    int unsigned per_block;
    logic [AXI_DATA_W-1:0] entry;
    if (cmpl_cycles.size() < 2 || cmpl_seen < 2) begin
      note_error("perf: fewer than two completions");
      return;
    end
    blocks = 0;
    for (int i = 1; i < int'(cmpl_seen); i++) begin
      entry = u_host_mem.get_beat(cmpl_base + 64'((i % cmpl_size) * CMPL_BYTES));
      blocks += entry[31:24];
    end
    if (blocks == 0) begin
      note_error("perf: completions report no code blocks");
      return;
    end
    span = cmpl_cycles[cmpl_cycles.size() - 1] - cmpl_cycles[0];
    per_block = int'((span + blocks - 1) / blocks);
    if (perf_target_check) $display("PERF cycles_per_block=%0d target=%0d", per_block, PERF_TARGET);
    else $display("PERF cycles_per_block=%0d target=none", per_block);
    $display("[tb] perf: %0d cycles for %0d blocks after the first completion", span, blocks);
    if (perf_target_check && per_block > PERF_TARGET)
      note_error($sformatf("perf: %0d cycles per block above the target of %0d", per_block, PERF_TARGET));
  endtask

  // Cycles from the TLAST of each job's packet to its completion write response
  task automatic report_latency();
    if (u_checker.cmpl_latency.size() < cmpl_seen) begin
      note_error($sformatf(
                 "latency: %0d completion responses matched to a packet, %0d completions seen",
                 u_checker.cmpl_latency.size(),
                 cmpl_seen
                 ));
      return;
    end
    foreach (u_checker.cmpl_latency[k])
      $display("LATENCY job=%0d cycles=%0d tag=%h", k, u_checker.cmpl_latency[k], u_checker.cmpl_tag[k]);
  endtask

  // Early-start saving against one full iteration, for each group of four jobs from the first:
  // pre_iter 0, pre_iter 1, then early termination off with max_iter N and N + 1
  task automatic report_early_start();
    int unsigned base;
    int unsigned groups;
    longint saved;
    longint iteration;
    bit layout_ok;
    logic [AXI_DATA_W-1:0] desc[4];
    if (!serial) begin
      note_error("early_start: the latencies need serial 1");
      return;
    end
    groups = 0;
    for (base = int'(early_start_first); base + 3 < u_checker.cmpl_latency.size(); base += 4) begin

      // Same block in all four, only the early termination and iteration fields differ
      for (int k = 0; k < 4; k++) desc[k] = u_host_mem.get_beat(desc_base + 64'((base + k) * DESC_BYTES));
      layout_ok = 1;
      for (int k = 1; k < 4; k++) begin
        if (desc[k][16] != desc[0][16] || desc[k][31:24] != desc[0][31:24] ||
            desc[k][127:64] != desc[0][127:64])
          layout_ok = 0;
      end
      if (!desc[0][21] || desc[0][37:36] != 2'd0 || !desc[1][21] || desc[1][37:36] != 2'd1 ||
          desc[2][21] || desc[3][21] || desc[3][45:40] != desc[2][45:40] + 6'd1)
        layout_ok = 0;
      if (!layout_ok) begin
        note_error($sformatf(
                   "early_start: jobs %0d to %0d are not the four jobs of the measurement", base, base + 3));
        return;
      end

      saved = longint'(u_checker.cmpl_latency[base]) - longint'(u_checker.cmpl_latency[base + 1]);
      iteration = longint'(u_checker.cmpl_latency[base + 3]) -
          longint'(u_checker.cmpl_latency[base + 2]);
      $display("EARLY_START saved=%0d iteration=%0d jobs=%0d-%0d", saved, iteration, base, base + 3);
      if (iteration <= 0)
        note_error(
            $sformatf(
            "early_start: jobs %0d and %0d give an iteration of %0d cycles", base + 2, base + 3, iteration));
      else if (saved < iteration)
        note_error($sformatf(
                   "early_start: jobs %0d and %0d save %0d cycles, less than the %0d of one iteration",
                   base,
                   base + 1,
                   saved,
                   iteration
                   ));
      groups++;
    end
    if (groups == 0)
      note_error($sformatf("early_start: no four completions from job %0d", early_start_first));
  endtask

  // Drain and read-out of one soft block: its columns, the fixed drain latency and its runs
  function automatic longint unsigned soft_block_time(longint unsigned block_key);
    ym_tb_soft_block_t block;
    longint unsigned runs;
    block = expect_jobs.softblk[block_key];
    runs = block.qm * ((block.e + 64 * block.qm - 1) / (64 * block.qm)) +
        2 * block.qm * ((block.e + block.qm * (block.ncb - block.fillers) - 1) /
                        (block.qm * (block.ncb - block.fillers)));
    return SOFT_DRAIN_COLS + T_DRAIN_FIXED + runs + SOFT_READOUT_TAIL;
  endfunction

  // Cycles from the end time of soft_en job k to its completion write, or 0 where the bound does not
  // apply. The completion waits for the read-out of the job's last block and of the soft block
  // dispatched before it, besides what a plain job waits for.
  function automatic longint unsigned soft_latency_bound(int k, int unsigned blocks);
    ym_tb_soft_latency_t inputs;
    longint unsigned last;
    longint unsigned host_lat;
    longint unsigned bound;
    int position;
    if (!expect_jobs.softlat.exists(k)) begin
      note_error($sformatf("completion %0d: soft_en job without a softlat line", k));
      return 0;
    end
    inputs = expect_jobs.softlat[k];
    if (!inputs.apply || blocks == 0) return 0;
    last = ym_tb_job_file::key(k, blocks - 1);
    position = -1;
    foreach (expect_jobs.softblk_order[i]) if (expect_jobs.softblk_order[i] == last) position = i;
    if (position < 0) begin
      note_error($sformatf("completion %0d: no softblk line for its last block %0d", k, blocks - 1));
      return 0;
    end
    host_lat = cfg.get("host_lat_max", cfg.get("host_lat_min", 1));
    bound = COMPLETION_BASE + inputs.out_beats + 4 * host_lat + soft_block_time(last);
    if (inputs.harq_en) bound += 3 * cfg.get("harq_lat_max", cfg.get("harq_lat_min", 1));
    if (position > 0) bound += soft_block_time(expect_jobs.softblk_order[position-1]);
    return bound;
  endfunction

  // End time of a completion against the testbench's own view of TIME
  function automatic void check_end_time(int k, ym_tb_job_t job, logic [TIME_W-1:0] end_time,
                                         inout logic [TIME_W-1:0] previous, inout bit have_previous);
    logic [TIME_W-1:0] written;
    longint waited;
    longint unsigned soft_bound;
    string label;
    label = $sformatf("completion %0d (tag %h)", k, job.tag);
    if (!time_written) begin
      note_error($sformatf("%s: written before the testbench loaded TIME", label));
      return;
    end
    if (time_diff(end_time, time_base) <= 0)
      note_error($sformatf("%s: end time %h not after the TIME base %h", label, end_time, time_base));
    if (have_previous && time_diff(end_time, previous) <= 0)
      note_error($sformatf(
                 "%s: end time %h not after the %h of the completion before", label, end_time, previous));
    written = time_high(cmpl_entry_cycle[k], cmpl_time_first[k]);
    if (time_diff(end_time, written) > 0)
      note_error($sformatf("%s: end time %h after TIME %h at its completion write", label, end_time, written
                 ));
    waited = time_diff(time_low(cmpl_entry_cycle[k], cmpl_time_last[k]), end_time);
    if (job.latency != 0 && waited > longint'(job.latency))
      note_error($sformatf(
                 "%s: completion written %0d cycles after the end time %h, more than %0d",
                 label,
                 waited,
                 end_time,
                 job.latency
                 ));
    if (u_soft_check.is_soft(k)) begin
      soft_bound = soft_latency_bound(k, job.blocks);
      if (soft_bound != 0) soft_bound_checks++;
      if (soft_bound != 0 && waited > longint'(soft_bound))
        note_error($sformatf(
                   "%s: soft_en completion written %0d cycles after the end time %h, more than the soft bound %0d",
                   label,
                   waited,
                   end_time,
                   soft_bound
                   ));
      if (latency_mode) $display("SOFT_LATENCY job=%0d cycles=%0d bound=%0d", k, waited, soft_bound);
    end
    previous = end_time;
    have_previous = 1;
  endfunction

  // Iteration counts, flags, budget-stop bits and output of a budget job at the counts it reports
  function automatic void check_budget_job(int k, ym_tb_job_t job, logic [CMPL_BYTES*8-1:0] entry,
                                           logic [TIME_W-1:0] end_time,
                                           ref logic [AXI_DATA_W-1:0] out_data[logic [AXI_ADDR_W-1:0]],
                                           ref logic [63:0] out_mask[logic [AXI_ADDR_W-1:0]]);
    int unsigned count;
    int unsigned low;
    int unsigned high;
    int unsigned sum;
    longint late_limit;
    bit all_ok;
    bit stop;
    logic [23:0] shares;
    longint unsigned block;
    ym_tb_count_t result;
    string label;
    logic [AXI_ADDR_W-1:0] addr;
    int soft_lines[$];
    longint unsigned tail;
    sum = 0;

    // A soft_en block also drains before it ends
    tail = u_soft_check.is_soft(k) ? T_TAIL_SOFT : T_TAIL;
    all_ok = 1;
    shares = '0;
    for (int unsigned r = 0; r < job.blocks; r++) begin
      label = $sformatf("completion %0d (tag %h) block %0d", k, job.tag, r);
      count = int'(entry[8*(CMPL_CB_STATUS_BYTE+r)+:7]);
      stop = entry[8*CMPL_STOP_BYTE+r];
      block = ym_tb_job_file::key(k, r);
      if (!expect_jobs.count.exists(ym_tb_job_file::key(k, r, count))) begin
        low = expect_jobs.low.exists(block) ? expect_jobs.low[block] : 0;
        high = expect_jobs.high.exists(block) ? expect_jobs.high[block] : 0;
        note_error($sformatf("%s: %0d iterations, the model allows %0d to %0d", label, count, low, high));
        return;
      end
      result = expect_jobs.count[ym_tb_job_file::key(k, r, count)];
      if (entry[8*(CMPL_CB_STATUS_BYTE+r)+7] != result.crc_ok)
        note_error($sformatf(
                   "%s: crc_ok %0d at %0d iterations, expected %0d",
                   label,
                   entry[8*(CMPL_CB_STATUS_BYTE+r)+7],
                   count,
                   result.crc_ok
                   ));
      if (stop != result.stop)
        note_error($sformatf(
                   "%s: budget-stop bit %0d at %0d iterations, expected %0d", label, stop, count, result.stop
                   ));
      sum += count;
      all_ok &= result.crc_ok;
      shares ^= result.share;
      for (int i = result.first; i < result.first + result.lines; i++) begin
        addr = expect_jobs.bits_addr[i];
        if (!out_data.exists(addr)) begin
          out_data[addr] = '0;
          out_mask[addr] = '0;
        end
        out_data[addr] |= expect_jobs.bits_data[i];
        out_mask[addr] |= expect_jobs.bits_mask[i];
      end

      // Soft values of the block at the same count
      if (expect_jobs.softbits_lines.exists(ym_tb_job_file::key(k, r, count))) begin
        soft_lines = expect_jobs.softbits_lines[ym_tb_job_file::key(k, r, count)];
        foreach (soft_lines[n]) begin
          int line;
          line = soft_lines[n];
          addr = expect_jobs.softbits_addr[line];
          if (!out_data.exists(addr)) begin
            out_data[addr] = '0;
            out_mask[addr] = '0;
          end
          out_data[addr] |= expect_jobs.softbits_data[line];
          out_mask[addr] |= expect_jobs.softbits_mask[line];
        end
      end else if (u_soft_check.is_soft(k)) begin
        note_error($sformatf("%s: no soft values listed at %0d iterations", label, count));
      end

      // Rules of the budget that hold while the host takes every write at once
      if (budget_rules && stop && time_diff(
              job.deadline, end_time
          ) >= longint'(expect_jobs.t_iter[block] + tail + expect_jobs.reserve[block] + OUTPUT_WAIT))
        note_error($sformatf(
                   "%s: stopped by the budget, yet the job ends %0d cycles before its deadline, T_iter %0d, reserve %0d",
                   label,
                   time_diff(
                       job.deadline, end_time
                   ),
                   expect_jobs.t_iter[block],
                   expect_jobs.reserve[block]
                   ));

      // With one core the waiting count of a running block is its own blocks_after, so the block
      // must also leave its own reserve before the deadline
      late_limit = OUTPUT_WAIT - (DEC_CORES > 1 ? 0 : longint'(expect_jobs.reserve[block]));
      if (budget_rules && r == job.blocks - 1 && result.full > job.min_iter && time_diff(
              end_time, job.deadline
          ) > late_limit)
        note_error($sformatf(
                   "%s: %0d full iterations, above min_iter %0d, and ends %0d cycles after its deadline, limit %0d",
                   label,
                   result.full,
                   job.min_iter,
                   time_diff(
                       end_time, job.deadline
                   ),
                   late_limit
                   ));
    end
    label = $sformatf("completion %0d (tag %h)", k, job.tag);
    if (int'(entry[8*4+:16]) != sum)
      note_error($sformatf("%s: iteration sum %0d, the blocks report %0d", label, entry[8*4+:16], sum));
    if (entry[8*2+CST_ALL_CB_OK] != all_ok)
      note_error($sformatf("%s: all_cb_ok %0d, expected %0d", label, entry[8*2+CST_ALL_CB_OK], all_ok));
    if (entry[8*2+CST_TB_CRC_OK] != (shares == '0))
      note_error($sformatf("%s: tb_crc_ok %0d, expected %0d", label, entry[8*2+CST_TB_CRC_OK], shares == '0));
    if (entry[8*2+:4] != job.flags)
      note_error($sformatf("%s: flags %h, expected %h in bits 3:0", label, entry[8*2+:8], job.flags));
  endfunction

  // Iteration count of block 0 along a deadline sweep, which rises from min_iter to the count
  // without the budget and never falls
  function automatic void check_sweep(int k, ym_tb_job_t job, logic [CMPL_BYTES*8-1:0] entry,
                                      inout int unsigned previous, inout int unsigned jobs);
    int unsigned count;
    longint unsigned block;
    count = int'(entry[8*CMPL_CB_STATUS_BYTE+:7]);
    block = ym_tb_job_file::key(k, 0);
    $display("SWEEP job=%0d deadline=%0d iters=%0d stop=%0d", k, time_diff(job.deadline, time_base), count,
             entry[8*CMPL_STOP_BYTE]);
    if (jobs != 0 && count < previous)
      note_error($sformatf(
                 "sweep: completion %0d reports %0d iterations, fewer than the %0d before", k, count, previous
                 ));
    if (job.sweep == SWEEP_FIRST && expect_jobs.low.exists(block) && count != expect_jobs.low[block])
      note_error($sformatf(
                 "sweep: first job reports %0d iterations, expected %0d", count, expect_jobs.low[block]));
    if (job.sweep == SWEEP_LAST && expect_jobs.high.exists(block) && count != expect_jobs.high[block])
      note_error($sformatf(
                 "sweep: last job reports %0d iterations, expected %0d", count, expect_jobs.high[block]));
    previous = count;
    jobs++;
  endfunction

  // Completion entries seen at the port against expect_jobs.txt, then the budget counters
  task automatic check_completions();
    ym_tb_job_t job;
    logic [CMPL_BYTES*8-1:0] entry;
    logic [TIME_W-1:0] end_time;
    logic [TIME_W-1:0] previous;
    logic [AXI_DATA_W-1:0] out_data[logic [AXI_ADDR_W-1:0]];
    logic [63:0] out_mask[logic [AXI_ADDR_W-1:0]];
    logic [AXI_DATA_W-1:0] differ;
    logic [31:0] data;
    bit have_previous;
    bit late;
    bit miss;
    int unsigned stops;
    int unsigned misses;
    int unsigned misses_after_clear;
    int unsigned budget_jobs;
    int unsigned compared;
    int unsigned sweep_count;
    int unsigned sweep_jobs;
    int unsigned soft_blocks;
    int unsigned soft_blocks_after;
    bit soft_err;
    string label;
    have_previous = 0;
    soft_blocks = 0;
    soft_blocks_after = 0;
    sweep_count = 0;
    sweep_jobs = 0;
    stops = 0;
    misses = 0;
    misses_after_clear = 0;
    budget_jobs = 0;
    if (cmpl_entry.size() != expect_jobs.job.size())
      note_error(
          $sformatf(
          "%0d completion writes seen, expect_jobs.txt lists %0d", cmpl_entry.size(), expect_jobs.job.size()
          ));
    for (int k = 0; k < cmpl_entry.size() && k < expect_jobs.job.size(); k++) begin
      job = expect_jobs.job[k];
      entry = cmpl_entry[k];
      label = $sformatf("completion %0d (tag %h)", k, job.tag);
      if (entry[TAG_W-1:0] != job.tag) begin
        note_error($sformatf("%s: written with tag %h", label, entry[TAG_W-1:0]));
        continue;
      end
      if (u_soft_check.is_soft(k)) begin
        soft_blocks += job.blocks;
        if (k >= int'(srst_cmpl_index)) soft_blocks_after += job.blocks;
      end

      // Counted whatever the write response, as the counters do
      for (int unsigned r = 0; r < 8 * (CMPL_BYTES - CMPL_STOP_BYTE); r++) begin
        if (!entry[8*CMPL_STOP_BYTE+r]) continue;
        if (r >= job.blocks || !job.budget) note_error($sformatf("%s: budget-stop bit %0d set", label, r));
        else stops++;
      end
      miss = entry[8*2+CST_DEADLINE_MISS];
      misses += int'(miss);
      if (k >= int'(irq_clear_index)) misses_after_clear += int'(miss);
      if (k >= cmpl_entry_resp.size() || cmpl_entry_resp[k] != AXI_RESP_OKAY) continue;

      end_time = entry[8*CMPL_END_TIME_BYTE+:TIME_W];
      soft_err = u_soft_check.soft_error(k);
      if (entry[8*2+CST_SOFT_ERR] != soft_err)
        note_error($sformatf(
                   "%s: soft_err %0d, expected %0d from the responses of its soft writes",
                   label,
                   entry[8*2+CST_SOFT_ERR],
                   soft_err
                   ));
      if (job.blocks == 0) begin
        if (end_time != '0) note_error($sformatf("%s: end time %h without code blocks", label, end_time));
        continue;
      end

      // TIME loaded again before this job starts a new order of end times
      if (k > 0 && cmpl_time_epoch[k] != cmpl_time_epoch[k-1]) have_previous = 0;
      check_end_time(k, job, end_time, previous, have_previous);
      late = time_diff(end_time, job.deadline) > 0;
      if (job.late != LATE_ANY && late != job.late[0])
        note_error($sformatf(
                   "%s: end time %h, deadline %h, expected %s",
                   label,
                   end_time,
                   job.deadline,
                   job.late[0] ? "late" : "in time"
                   ));
      if (miss != (job.budget && late))
        note_error($sformatf(
                   "%s: deadline_miss %0d with end time %h and deadline %h, budget_en %0d",
                   label,
                   miss,
                   end_time,
                   job.deadline,
                   job.budget
                   ));
      if (job.budget) begin
        budget_jobs++;
        check_budget_job(k, job, entry, end_time, out_data, out_mask);
      end
      if (job.sweep != 0) check_sweep(k, job, entry, sweep_count, sweep_jobs);
    end
    if (sweep_jobs != 0) $display("[tb] deadline sweep: %0d jobs", sweep_jobs);

    // Output of budget jobs at the counts they report
    compared = 0;
    foreach (out_mask[addr]) begin
      differ = (u_host_mem.get_beat(addr) ^ out_data[addr]) & byte_mask(out_mask[addr]);
      compared++;
      if (differ != '0)
        note_error($sformatf(
                   "budget output or soft beat %h differs from the model at the reported counts, mask %h",
                   addr,
                   out_mask[addr]
                   ));
    end

    // Counters and the deadline cause
    u_regs.read_ok(REG_PERF_BUDGET_STOPS, data);
    if (soft_reset_requested() ? data < stops : data != stops)
      note_error($sformatf("PERF_BUDGET_STOPS %0d, the completions hold %0d budget-stop bits", data, stops));
    expect_reg(REG_ERR_DEADLINE, misses, '1, "ERR_DEADLINE against the completions");

    // Every block of a completed soft_en job was read out of the export buffer
    u_regs.read_ok(REG_PERF_SOFT_BLOCKS, data);
    if (soft_reset_requested() && data < soft_blocks_after)
      note_error($sformatf(
                 "PERF_SOFT_BLOCKS %0d, the soft_en completions after the soft reset hold %0d blocks",
                 data,
                 soft_blocks_after
                 ));
    if (!soft_reset_requested() && data != soft_blocks)
      note_error($sformatf("PERF_SOFT_BLOCKS %0d, soft_en completions hold %0d blocks", data, soft_blocks));
    expect_reg(REG_ITER_CYCLES, 0, 32'hFFFF_0000, "ITER_CYCLES0 upper bits");
    expect_reg(REG_ITER_CYCLES + 12'h4, 0, DEC_CORES > 1 ? 32'hFFFF_0000 : '1, "ITER_CYCLES1 at the end");
    u_regs.read_ok(REG_IRQ_STATUS, data);
    if ((data[IRQ_DEADLINE] || (irq_mode && deadline_irq_seen)) != (misses_after_clear != 0))
      note_error($sformatf(
                 "IRQ_STATUS.DEADLINE %0d (seen %0d), %0d completions with deadline_miss",
                 data[IRQ_DEADLINE],
                 deadline_irq_seen,
                 misses_after_clear
                 ));
    if (cfg.has("min_budget_stops") && stops < cfg.get("min_budget_stops", 0))
      note_error($sformatf(
                 "%0d budget stops, the case needs at least %0d", stops, cfg.get("min_budget_stops", 0)));
    if (cfg.has("max_budget_stops") && stops > cfg.get("max_budget_stops", 0))
      note_error($sformatf(
                 "%0d budget stops, the case allows at most %0d", stops, cfg.get("max_budget_stops", 0)));
    $display(
        "[tb] completions: %0d checked, %0d budget jobs with %0d output beats, %0d budget stops, %0d deadline misses, rules %s, %0d soft bounds checked",
        cmpl_entry.size(), budget_jobs, compared, stops, misses, budget_rules ? "on" : "off",
        soft_bound_checks);
  endtask

  // End-of-case checks
  task automatic final_checks();
    repeat (200) @(posedge i_clk);
    if (u_llr_src.pending() != unsent_beats)
      note_error($sformatf("%0d LLR beats never accepted, expected %0d", u_llr_src.pending(), unsent_beats));
    if (!u_host_mem.idle()) note_error("host memory still has transactions in flight");
    if (!u_harq_mem.idle()) note_error("HARQ memory still has transactions in flight");
    void'(compare_image(expect_host, 0, "host memory"));
    void'(compare_image(expect_harq, 1, "HARQ memory"));
    if (expect_harq_bursts != null) compare_harq_bursts(expect_harq_bursts);
    check_completions();
    u_part.final_checks();
    u_soft_check.final_check(cmpl_entry.size());
    u_enc.final_checks();
    for (int i = 0; i < expect_regs.size(); i++) begin
      expect_reg(AXIL_ADDR_W'(expect_regs.addr[i]), expect_regs.data[i][31:0], expect_regs.mask[i][31:0],
                 "end of case");
    end
    $display("[tb] cycle %0d: %0d registers compared, host %0d/%0d and HARQ %0d/%0d bursts (write/read)",
             cycle, expect_regs.size(), u_host_mem.write_bursts, u_host_mem.read_bursts,
             u_harq_mem.write_bursts, u_harq_mem.read_bursts);
    if (perf_mode) report_perf();
    if (latency_mode) report_latency();
    if (early_start_mode) report_early_start();
  endtask

  initial begin
    i_rst_n = 1'b0;
    model_rst_n = 1'b0;
    irq_check_en = 1'b0;
    load_case();
    configure_models();
    if (case_flag("hard_reset")) hard_reset_in_traffic();
    reset_and_start();
    program_registers();
    u_enc.program_registers();
    u_part.setup();
    fork
      if (soft_reset_requested()) soft_reset_case();
      else if (u_part.ops_mode) u_part.run_ops();
      else run_jobs(1);
      u_enc.run();
    join
    final_checks();
    finish_case();
  end

endmodule
