// Soft-output cover points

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
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SEGMENT = 64;
  localparam int unsigned READOUT_WAIT = 2;

  // Event codes
  localparam int SE_APP_BG1 = 0;
  localparam int SE_APP_BG2 = 1;
  localparam int SE_EXTRINSIC_BG1 = 2;
  localparam int SE_EXTRINSIC_BG2 = 3;
  localparam int SE_QM_1 = 4;
  localparam int SE_QM_2 = 5;
  localparam int SE_QM_4 = 6;
  localparam int SE_QM_6 = 7;
  localparam int SE_QM_8 = 8;
  localparam int SE_REPETITION = 9;
  localparam int SE_DRAIN_GAPLESS = 10;
  localparam int SE_DRAIN_GAP = 11;
  localparam int SE_RUNS_2 = 12;
  localparam int SE_RUNS_3 = 13;
  localparam int SE_HEAD_WAIT = 14;
  localparam int SE_READOUT_WAIT = 15;
  localparam int SE_STAGING_FULL = 16;
  localparam int SE_ORDER_FULL = 17;
  localparam int SE_BLOCK_MID_BEAT = 18;
  localparam int SE_WRITE_ERROR = 19;
  localparam int SE_SRST_DRAIN = 20;
  localparam int SE_SRST_WRITE = 21;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  // Covergroups
  covergroup cg_soft with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins app_bg1 = {SE_APP_BG1};
      bins app_bg2 = {SE_APP_BG2};
      bins extrinsic_bg1 = {SE_EXTRINSIC_BG1};
      bins extrinsic_bg2 = {SE_EXTRINSIC_BG2};
      bins qm_1 = {SE_QM_1};
      bins qm_2 = {SE_QM_2};
      bins qm_4 = {SE_QM_4};
      bins qm_6 = {SE_QM_6};
      bins qm_8 = {SE_QM_8};
      bins repetition = {SE_REPETITION};
      bins drain_gapless = {SE_DRAIN_GAPLESS};
      bins drain_gap = {SE_DRAIN_GAP};
      bins runs_2 = {SE_RUNS_2};
      bins runs_3 = {SE_RUNS_3};
      bins head_wait = {SE_HEAD_WAIT};
      bins readout_wait = {SE_READOUT_WAIT};
      bins staging_full = {SE_STAGING_FULL};
      bins order_full = {SE_ORDER_FULL};
      bins block_mid_beat = {SE_BLOCK_MID_BEAT};
      bins write_error = {SE_WRITE_ERROR};
      bins srst_drain = {SE_SRST_DRAIN};
      bins srst_write = {SE_SRST_WRITE};
    }
  endgroup
  // verilog_format: on

  cg_soft export_events = new();

  // Ports of the cores and of the export unit. The core probes sit in a loop over the built
  // cores, so a one-core build never names a second one.
  logic [DEC_CORES-1:0] req;
  logic [DEC_CORES-1:0] grant;
  logic [DEC_CORES-1:0] col_valid;
  logic [DEC_CORES-1:0] col_last;
  ym_cb_ctx_t req_ctx[DEC_CORES];
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_probe
    assign req[c] = ym_tb.u_dut.g_core[c].u_dec.o_soft_req;
    assign grant[c] = ym_tb.u_dut.g_core[c].u_dec.i_soft_grant;
    assign col_valid[c] = ym_tb.u_dut.g_core[c].u_dec.o_soft_col_valid;
    assign col_last[c] = ym_tb.u_dut.g_core[c].u_dec.o_soft_col_last;
    assign req_ctx[c] = ym_tb.u_dut.g_core[c].u_dec.o_soft_ctx;
  end
  wire tb_take = ym_tb.u_dut.u_soft.i_tb_soft_valid && ym_tb.u_dut.u_soft.o_tb_soft_ready;
  ym_tb_ctx_t tb_record;
  assign tb_record = ym_tb.u_dut.u_soft.i_tb_soft;
  wire stage_wait = ym_tb.u_dut.u_soft.o_soft_awvalid && !ym_tb.u_dut.u_soft.i_soft_awready &&
                    ym_tb.u_dut.u_soft.o_soft_awlen == AXI_LEN_W'(AXI_MAX_BURST - 1);
  wire order_full = ym_tb.u_dut.u_soft.o_soft_full;

  // State read by the testbench for its soft-reset triggers
  int unsigned drains_started = 0;
  logic [DEC_CORES-1:0] draining;
  int unsigned soft_open = 0;

  // Modulation order of the transport blocks the export unit has taken, by tag
  int unsigned qm_of_tag[logic [TAG_W-1:0]];
  logic [DEC_CORES-1:0] streaming;
  logic [DEC_CORES-1:0] gap_seen;
  int unsigned idle_waits;
  bit reg_aw_held;
  bit reg_w_held;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;

  function automatic int unsigned divide_up(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Most runs that one 64-offset row segment of the block splits into, with the mapping of rate
  // recovery: positions from k0 that skip the fillers and wrap at Ncb
  function automatic int unsigned most_runs(ym_cb_ctx_t ctx, int unsigned qm);
    int unsigned kernel;
    int unsigned filler_start;
    int unsigned filler_end;
    int unsigned length;
    int unsigned filler_index;
    int unsigned first;
    int unsigned row_len;
    int unsigned runs;
    int unsigned most;
    longint unsigned p;
    kernel = (ctx.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS) * int'(ctx.zc);
    filler_start = int'(ctx.kprime) - 2 * int'(ctx.zc);
    filler_end = kernel - 2 * int'(ctx.zc);
    if (filler_end > int'(ctx.ncb)) filler_end = int'(ctx.ncb);
    if (filler_start >= int'(ctx.ncb) || filler_start >= filler_end) begin
      filler_start = int'(ctx.ncb);
      filler_end = int'(ctx.ncb);
    end
    length = int'(ctx.ncb) - (filler_end - filler_start);
    filler_index = filler_start;
    first = int'(ctx.k0);
    if (first > filler_start) first -= ((first < filler_end) ? first : filler_end) - filler_start;
    if (qm == 0 || length == 0) return 0;
    row_len = int'(ctx.e) / qm;
    most = 0;
    for (int unsigned j = 0; j < qm; j++) begin
      for (int unsigned s = 0; s < divide_up(row_len, SEGMENT); s++) begin
        runs = 1;
        for (int unsigned i = 1; i < SEGMENT && s * SEGMENT + i < row_len; i++) begin
          p = longint'(first) + longint'(j * row_len + s * SEGMENT + i - 1);
          if (p % length == length - 1 || (filler_index < length && p % length == filler_index - 1)) runs++;
        end
        if (runs > most) most = runs;
      end
    end
    return most;
  endfunction

  // Sample a block when its drain is granted
  function automatic void sample_grant(ym_cb_ctx_t ctx);
    int unsigned qm;
    int unsigned runs;
    int unsigned kernel;
    int unsigned fillers;
    if (ctx.soft_mode) export_events.sample(ctx.bg2 ? SE_EXTRINSIC_BG2 : SE_EXTRINSIC_BG1);
    else export_events.sample(ctx.bg2 ? SE_APP_BG2 : SE_APP_BG1);
    kernel = (ctx.bg2 ? BG2_INFO_COLS : BG1_INFO_COLS) * int'(ctx.zc);
    fillers = kernel - int'(ctx.kprime);
    if (int'(ctx.e) > int'(ctx.ncb) - fillers) export_events.sample(SE_REPETITION);
    qm = qm_of_tag.exists(ctx.tag) ? qm_of_tag[ctx.tag] : 0;
    runs = most_runs(ctx, qm);
    if (runs >= 2) export_events.sample(SE_RUNS_2);
    if (runs >= 3) export_events.sample(SE_RUNS_3);
  endfunction

  // Sample a transport block when the export unit takes its record
  function automatic void sample_record(ym_tb_ctx_t record);
    int unsigned first_e;
    qm_of_tag[record.job.tag] = int'(record.job.qm);
    case (record.job.qm)
      4'd1: export_events.sample(SE_QM_1);
      4'd2: export_events.sample(SE_QM_2);
      4'd4: export_events.sample(SE_QM_4);
      4'd6: export_events.sample(SE_QM_6);
      4'd8: export_events.sample(SE_QM_8);
      default: ;
    endcase
    first_e = int'(record.num_lo != 0 ? record.e_lo : record.e_hi);
    if (record.num_cb > 1 && first_e % SEGMENT != 0) export_events.sample(SE_BLOCK_MID_BEAT);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      drains_started <= 0;
      draining <= '0;
      streaming <= '0;
      gap_seen <= '0;
      idle_waits <= 0;
      soft_open <= 0;
      reg_aw_held = 0;
      reg_w_held = 0;
    end else begin
      if (tb_take) sample_record(tb_record);
      if (stage_wait) export_events.sample(SE_STAGING_FULL);
      if (order_full) export_events.sample(SE_ORDER_FULL);

      // Drains, their gaps and the waits for the queue head or the read-out
      for (int c = 0; c < DEC_CORES; c++) begin
        if (grant[c]) begin
          sample_grant(req_ctx[c]);
          drains_started <= drains_started + 1;
          draining[c] <= 1'b1;
          streaming[c] <= 1'b0;
          gap_seen[c] <= 1'b0;
        end else if (draining[c]) begin
          if (col_valid[c]) streaming[c] <= 1'b1;
          if (streaming[c] && !col_valid[c]) gap_seen[c] <= 1'b1;
          if (col_valid[c] && col_last[c]) begin
            draining[c] <= 1'b0;
            export_events.sample(gap_seen[c] ? SE_DRAIN_GAP : SE_DRAIN_GAPLESS);
          end
        end
        if (req[c] && !grant[c] && ((draining & ~(DEC_CORES'(1) << c)) != '0 || (grant & ~(DEC_CORES'(1) << c)) != '0))
          export_events.sample(SE_HEAD_WAIT);
      end
      if ((req & ~grant) != '0 && draining == '0 && grant == '0) begin
        idle_waits <= idle_waits + 1;
        if (idle_waits + 1 == READOUT_WAIT) export_events.sample(SE_READOUT_WAIT);
      end else begin
        idle_waits <= 0;
      end

      // Soft bursts open and their error responses
      soft_open <= soft_open +
          32'(o_m_axi_host_awvalid && i_m_axi_host_awready && o_m_axi_host_awid == HOST_ID_SOFT) -
          32'(i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_SOFT);
      if (i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_SOFT &&
          i_m_axi_host_bresp != AXI_RESP_OKAY)
        export_events.sample(SE_WRITE_ERROR);

      // A soft reset taken at the slave while a drain or a soft write is open
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        reg_aw_addr = i_s_axil_awaddr;
        reg_aw_held = 1;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        reg_w_data = i_s_axil_wdata;
        reg_w_held = 1;
      end
      if (reg_aw_held && reg_w_held) begin
        reg_aw_held = 0;
        reg_w_held = 0;
        if ({reg_aw_addr[AXIL_ADDR_W-1:2], 2'b00} == REG_CONTROL && reg_w_data[1]) begin
          if (draining != '0) export_events.sample(SE_SRST_DRAIN);
          if (soft_open != 0) export_events.sample(SE_SRST_WRITE);
        end
      end
    end
  end

endmodule
