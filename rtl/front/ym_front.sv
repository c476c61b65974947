// Descriptor front end and completion ring

module ym_front
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter int unsigned DEC_CORES = 2,
  parameter int unsigned HARQ_CELLS = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Register slave
  input  logic i_s_axil_awvalid,
  output logic o_s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic i_s_axil_wvalid,
  output logic o_s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  output logic o_s_axil_bvalid,
  input  logic i_s_axil_bready,
  output logic [1:0] o_s_axil_bresp,
  input  logic i_s_axil_arvalid,
  output logic o_s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  output logic o_s_axil_rvalid,
  input  logic i_s_axil_rready,
  output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  output logic [1:0] o_s_axil_rresp,

  // Descriptor reads on the host master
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
  input  logic i_m_axi_host_rlast,

  // Completion writes toward the host write arbiter
  output logic o_cmpl_awvalid,
  input  logic i_cmpl_awready,
  output logic [AXI_ADDR_W-1:0] o_cmpl_awaddr,
  output logic [AXI_LEN_W-1:0] o_cmpl_awlen,
  output logic o_cmpl_wvalid,
  input  logic i_cmpl_wready,
  output logic [AXI_DATA_W-1:0] o_cmpl_wdata,
  output logic [AXI_STRB_W-1:0] o_cmpl_wstrb,
  output logic o_cmpl_wlast,
  input  logic i_cmpl_bvalid,
  output logic o_cmpl_bready,
  input  logic [1:0] i_cmpl_bresp,

  // Contexts to the data path
  output logic o_tb_ing_valid,
  input  logic i_tb_ing_ready,
  output ym_tb_ctx_t o_tb_ing,
  output logic o_tb_harq_valid,
  input  logic i_tb_harq_ready,
  output ym_tb_ctx_t o_tb_harq,
  output logic o_tb_out_valid,
  input  logic i_tb_out_ready,
  output ym_tb_ctx_t o_tb_out,
  output logic o_tb_soft_valid,
  input  logic i_tb_soft_ready,
  output ym_tb_ctx_t o_tb_soft,
  output logic o_cb_rrec_valid,
  input  logic i_cb_rrec_ready,
  output ym_cb_ctx_t o_cb_rrec,

  // Reports from the data path
  input  logic i_ing_done_valid,
  output logic o_ing_done_ready,
  input  ym_tb_done_t i_ing_done,
  input  logic i_harq_done_valid,
  output logic o_harq_done_ready,
  input  ym_tb_done_t i_harq_done,
  input  logic i_out_done_valid,
  output logic o_out_done_ready,
  input  ym_tb_done_t i_out_done,
  input  logic i_soft_done_valid,
  output logic o_soft_done_ready,
  input  ym_tb_done_t i_soft_done,
  input  logic i_cb_status_valid,
  output logic o_cb_status_ready,
  input  ym_cb_status_t i_cb_status,

  // Event pulses
  input  logic i_tag_drop,
  input  logic i_perf_block,
  input  logic [DEC_CORES-1:0] i_perf_core_block,
  input  logic [DEC_CORES-1:0] i_perf_iter,
  input  logic i_perf_soft_block,

  // Partition count given back by the HARQ unit
  input  logic i_part_release,
  input  logic [HARQ_CELL_W-1:0] i_part_release_cell,

  // Iteration budget
  output logic o_time_load,
  output logic [TIME_W-1:0] o_time_value,
  input  logic [TIME_W-1:0] i_time,
  output logic [RESV_UNIT_W-1:0] o_reserve_unit,
  input  logic [15:0] i_iter_cycles[DEC_CORES],

  // Soft reset
  output logic o_srst_quiesce,
  output logic o_srst_clear,
  input  logic i_axi_idle,

  // Encode ring registers
  output logic o_enc_enable,
  output logic [AXI_ADDR_W-1:0] o_enc_desc_base,
  output logic [16:0] o_enc_desc_size,
  output logic [15:0] o_enc_desc_prod,
  output logic [AXI_ADDR_W-1:0] o_enc_cmpl_base,
  output logic [16:0] o_enc_cmpl_size,
  output logic [15:0] o_enc_cmpl_cons,
  output logic o_enc_srst_request,
  input  logic i_enc_srst_active,
  input  logic i_enc_srst_clear,
  input  logic i_enc_busy,
  input  logic i_enc_halted,
  input  logic [15:0] i_enc_desc_cons,
  input  logic [15:0] i_enc_cmpl_prod,

  // Encode events
  input  logic i_enc_cmpl_event,
  input  logic i_enc_cmpl_write_err,
  input  logic i_enc_halt_event,
  input  logic i_enc_desc_err_event,
  input  logic i_enc_read_err_event,
  input  logic i_enc_out_err_event,
  input  logic i_enc_perf_block,

  output logic o_irq
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned TB_FIFO_DEPTH = 2;
  localparam int unsigned TB_INFLIGHT = 8;
  localparam int unsigned TB_CNT_W = $clog2(TB_INFLIGHT + 1);

  logic enable;
  logic [AXI_ADDR_W-1:0] desc_base;
  logic [16:0] desc_size;
  logic [15:0] desc_prod;
  logic [15:0] desc_cons;
  logic [AXI_ADDR_W-1:0] cmpl_base;
  logic [16:0] cmpl_size;
  logic [15:0] cmpl_cons;
  logic [15:0] cmpl_prod;
  logic srst_request;
  logic srst_active;
  logic srst_quiesce;
  logic srst_clear;
  logic halted;
  logic halt_event;
  logic fetch_idle;
  logic cmpl_idle;
  logic busy;

  logic job_valid;
  logic job_ready;
  ym_job_t job;
  logic derive_busy;
  logic derive_valid;
  ym_tb_ctx_t derive_tb;
  logic part_pass;
  logic part_harq_acc_err;
  logic [AXI_ADDR_W-1:0] part_harq_addr;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb;
  ym_tb_ctx_t tb_unit;
  logic not_run;

  logic win_valid;
  logic [HARQ_CELL_W-1:0] win_cell;
  ym_win_reg_t win_reg;
  logic [AXIL_DATA_W-1:0] win_data;
  logic [AXIL_DATA_W/8-1:0] win_strb;
  logic win_done;
  logic win_refused;
  logic [HARQ_PAGE_W-1:0] harq_base[HARQ_CELLS];
  logic [HARQ_PAGE_W-1:0] harq_limit[HARQ_CELLS];
  logic [HARQ_CELLS-1:0] harq_enable;
  logic [HARQ_COUNT_W-1:0] harq_count[HARQ_CELLS];

  logic ing_fifo_ready;
  logic harq_fifo_ready;
  logic out_fifo_ready;
  logic soft_fifo_ready;
  logic soft_job;
  logic info_ready;
  logic gen_ready;
  logic fork_go;
  logic [TB_CNT_W-1:0] tb_count;

  logic cmpl_event;
  logic cmpl_write_err;
  logic desc_err_event;
  logic len_err_event;
  logic harq_err_event;
  logic out_err_event;
  logic harq_acc_err_event;
  logic deadline_event;
  logic budget_stop_event;

  ym_regs #(
    .Z_MAX(Z_MAX),
    .DUAL_ISSUE(DUAL_ISSUE),
    .HARQ_COMPAND(HARQ_COMPAND),
    .DEC_CORES(DEC_CORES),
    .HARQ_CELLS(HARQ_CELLS)
  ) u_regs (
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
    .o_enable(enable),
    .o_desc_base(desc_base),
    .o_desc_size(desc_size),
    .o_desc_prod(desc_prod),
    .o_cmpl_base(cmpl_base),
    .o_cmpl_size(cmpl_size),
    .o_cmpl_cons(cmpl_cons),
    .o_srst_request(srst_request),
    .o_time_load(o_time_load),
    .o_time_value(o_time_value),
    .o_reserve_unit(o_reserve_unit),
    .o_win_valid(win_valid),
    .o_win_cell(win_cell),
    .o_win_reg(win_reg),
    .o_win_data(win_data),
    .o_win_strb(win_strb),
    .i_win_done(win_done),
    .i_win_refused(win_refused),
    .i_harq_base(harq_base),
    .i_harq_limit(harq_limit),
    .i_harq_enable(harq_enable),
    .i_harq_count(harq_count),
    .o_enc_enable(o_enc_enable),
    .o_enc_desc_base(o_enc_desc_base),
    .o_enc_desc_size(o_enc_desc_size),
    .o_enc_desc_prod(o_enc_desc_prod),
    .o_enc_cmpl_base(o_enc_cmpl_base),
    .o_enc_cmpl_size(o_enc_cmpl_size),
    .o_enc_cmpl_cons(o_enc_cmpl_cons),
    .o_enc_srst_request(o_enc_srst_request),
    .i_srst_active(srst_active),
    .i_srst_clear(srst_clear),
    .i_busy(busy),
    .i_halted(halted),
    .i_desc_cons(desc_cons),
    .i_cmpl_prod(cmpl_prod),
    .i_time(i_time),
    .i_iter_cycles(i_iter_cycles),
    .i_cmpl_event(cmpl_event),
    .i_cmpl_write_err(cmpl_write_err),
    .i_halt_event(halt_event),
    .i_tag_drop(i_tag_drop),
    .i_desc_err_event(desc_err_event),
    .i_len_err_event(len_err_event),
    .i_harq_err_event(harq_err_event),
    .i_out_err_event(out_err_event),
    .i_harq_acc_err_event(harq_acc_err_event),
    .i_perf_block(i_perf_block),
    .i_perf_core_block(i_perf_core_block),
    .i_perf_iter(i_perf_iter),
    .i_perf_soft_block(i_perf_soft_block),
    .i_budget_stop_event(budget_stop_event),
    .i_deadline_event(deadline_event),
    .i_enc_srst_active(i_enc_srst_active),
    .i_enc_srst_clear(i_enc_srst_clear),
    .i_enc_busy(i_enc_busy),
    .i_enc_halted(i_enc_halted),
    .i_enc_desc_cons(i_enc_desc_cons),
    .i_enc_cmpl_prod(i_enc_cmpl_prod),
    .i_enc_cmpl_event(i_enc_cmpl_event),
    .i_enc_cmpl_write_err(i_enc_cmpl_write_err),
    .i_enc_halt_event(i_enc_halt_event),
    .i_enc_desc_err_event(i_enc_desc_err_event),
    .i_enc_read_err_event(i_enc_read_err_event),
    .i_enc_out_err_event(i_enc_out_err_event),
    .i_enc_perf_block(i_enc_perf_block),
    .o_irq(o_irq)
  );

  ym_srst u_srst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_request(srst_request),
    .i_own_idle(fetch_idle && cmpl_idle),
    .i_axi_idle(i_axi_idle),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .o_active(srst_active)
  );

  assign o_srst_quiesce = srst_quiesce;
  assign o_srst_clear = srst_clear;

  ym_desc_fetch #(
    .DEPTH(DESC_DEPTH)
  ) u_fetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_enable(enable),
    .i_desc_base(desc_base),
    .i_desc_size(desc_size),
    .i_desc_prod(desc_prod),
    .o_desc_cons(desc_cons),
    .o_halted(halted),
    .o_halt_event(halt_event),
    .o_idle(fetch_idle),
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
    .o_job_valid(job_valid),
    .i_job_ready(job_ready && !srst_quiesce),
    .o_job(job)
  );

  // Hold new descriptors back while a soft reset drains the pipeline
  ym_derive #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_derive (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_job_valid(job_valid && !srst_quiesce),
    .o_job_ready(job_ready),
    .i_job(job),
    .o_tb_valid(derive_valid),
    .i_tb_ready(tb_ready),
    .o_tb(derive_tb),
    .o_busy(derive_busy)
  );

  // Check the HARQ window of each record before the fork
  ym_part #(
    .HARQ_CELLS(HARQ_CELLS)
  ) u_part (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_tb_valid(derive_valid),
    .i_tb(derive_tb),
    .o_checked(tb_valid),
    .o_pass(part_pass),
    .o_harq_acc_err(part_harq_acc_err),
    .o_harq_addr(part_harq_addr),
    .i_take(tb_ready),
    .i_win_valid(win_valid),
    .i_win_cell(win_cell),
    .i_win_reg(win_reg),
    .i_win_data(win_data),
    .i_win_strb(win_strb),
    .o_win_done(win_done),
    .o_win_refused(win_refused),
    .i_release(i_part_release),
    .i_release_cell(i_part_release_cell),
    .o_base(harq_base),
    .o_limit(harq_limit),
    .o_enable(harq_enable),
    .o_count(harq_count)
  );

  // Give a passed record its HARQ address, and a failed one zero derived values
  always_comb begin
    tb = derive_tb;
    if (part_pass) tb.job.harq_addr = part_harq_addr;
    if (part_harq_acc_err) begin
      tb.harq_acc_err = 1'b1;
      tb.num_cb = '0;
      tb.kprime = '0;
      tb.zc = '0;
      tb.ils = '0;
      tb.ncb = '0;
      tb.k0 = '0;
      tb.e_lo = '0;
      tb.e_hi = '0;
      tb.num_lo = '0;
      tb.tb_crc24 = 1'b0;
    end
  end

  // Hand a job that failed its check to the units as a descriptor error, so that none runs it
  assign not_run = tb.desc_err || tb.harq_acc_err;

  always_comb begin
    tb_unit = tb;
    tb_unit.desc_err = not_run;
  end

  // Fork each record to the unit queues, the completion queue and the block walker. Only a
  // legal soft_en job enters the soft-output queue.
  assign soft_job = !not_run && tb.job.soft_en;
  assign fork_go = tb_valid && ing_fifo_ready && harq_fifo_ready && out_fifo_ready && info_ready
                && (not_run || gen_ready) && (!soft_job || soft_fifo_ready);
  assign tb_ready = fork_go;

  /* verilator lint_off PINCONNECTEMPTY */
  // The unit queues need no occupancy, because the fork looks only at their ready
  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_ing_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go),
    .o_ready(ing_fifo_ready),
    .i_data(tb_unit),
    .o_valid(o_tb_ing_valid),
    .i_ready(i_tb_ing_ready),
    .o_data(o_tb_ing),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_harq_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go),
    .o_ready(harq_fifo_ready),
    .i_data(tb_unit),
    .o_valid(o_tb_harq_valid),
    .i_ready(i_tb_harq_ready),
    .o_data(o_tb_harq),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go),
    .o_ready(out_fifo_ready),
    .i_data(tb_unit),
    .o_valid(o_tb_out_valid),
    .i_ready(i_tb_out_ready),
    .o_data(o_tb_out),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_soft_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go && soft_job),
    .o_ready(soft_fifo_ready),
    .i_data(tb_unit),
    .o_valid(o_tb_soft_valid),
    .i_ready(i_tb_soft_ready),
    .o_data(o_tb_soft),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ym_cb_gen u_cb_gen (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_tb_valid(fork_go && !not_run),
    .o_tb_ready(gen_ready),
    .i_tb(tb),
    .o_cb_rrec_valid(o_cb_rrec_valid),
    .i_cb_rrec_ready(i_cb_rrec_ready),
    .o_cb_rrec(o_cb_rrec)
  );

  ym_cmpl #(
    .TB_DEPTH(TB_INFLIGHT)
  ) u_cmpl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_info_valid(fork_go),
    .o_info_ready(info_ready),
    .i_info_tag(tb.job.tag),
    .i_info_cookie(tb.job.cookie),
    .i_info_num_cb(tb.num_cb),
    .i_info_desc_err(tb.desc_err),
    .i_info_harq_acc_err(tb.harq_acc_err),
    .i_info_soft(soft_job),
    .i_ing_done_valid(i_ing_done_valid),
    .o_ing_done_ready(o_ing_done_ready),
    .i_ing_done(i_ing_done),
    .i_harq_done_valid(i_harq_done_valid),
    .o_harq_done_ready(o_harq_done_ready),
    .i_harq_done(i_harq_done),
    .i_out_done_valid(i_out_done_valid),
    .o_out_done_ready(o_out_done_ready),
    .i_out_done(i_out_done),
    .i_soft_done_valid(i_soft_done_valid),
    .o_soft_done_ready(o_soft_done_ready),
    .i_soft_done(i_soft_done),
    .i_cb_status_valid(i_cb_status_valid),
    .o_cb_status_ready(o_cb_status_ready),
    .i_cb_status(i_cb_status),
    .i_cmpl_base(cmpl_base),
    .i_cmpl_size(cmpl_size),
    .i_cmpl_cons(cmpl_cons),
    .o_cmpl_prod(cmpl_prod),
    .o_cmpl_awvalid(o_cmpl_awvalid),
    .i_cmpl_awready(i_cmpl_awready),
    .o_cmpl_awaddr(o_cmpl_awaddr),
    .o_cmpl_awlen(o_cmpl_awlen),
    .o_cmpl_wvalid(o_cmpl_wvalid),
    .i_cmpl_wready(i_cmpl_wready),
    .o_cmpl_wdata(o_cmpl_wdata),
    .o_cmpl_wstrb(o_cmpl_wstrb),
    .o_cmpl_wlast(o_cmpl_wlast),
    .i_cmpl_bvalid(i_cmpl_bvalid),
    .o_cmpl_bready(o_cmpl_bready),
    .i_cmpl_bresp(i_cmpl_bresp),
    .o_done_event(cmpl_event),
    .o_write_err_event(cmpl_write_err),
    .o_desc_err_event(desc_err_event),
    .o_len_err_event(len_err_event),
    .o_harq_err_event(harq_err_event),
    .o_out_err_event(out_err_event),
    .o_harq_acc_err_event(harq_acc_err_event),
    .o_deadline_event(deadline_event),
    .o_budget_stop_event(budget_stop_event),
    .o_idle(cmpl_idle),
    .o_tb_count(tb_count)
  );

  // Report busy while any descriptor is fetched, derived, in flight or being completed
  assign busy = (enable && !halted && desc_cons != desc_prod) || !fetch_idle || job_valid
             || derive_busy || derive_valid || (tb_count != '0) || !cmpl_idle;

`ifndef SYNTHESIS
  // Count accepted descriptors and issued completions, both dropped by a soft reset
  logic [31:0] accepted_r;
  logic [31:0] completed_r;
  logic front_empty;
  struct packed {
    logic [TAG_W-1:0] tag;
    logic [63:0] cookie;
  } accepted_queue[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      accepted_r <= '0;
      completed_r <= '0;
      accepted_queue.delete();
    end else begin
      if (u_fetch.fifo_push) begin
        accepted_r <= accepted_r + 1'b1;
        accepted_queue.push_back({i_m_axi_host_rdata[15:0], i_m_axi_host_rdata[383:320]});
      end
      if (u_cmpl.issue) begin
        completed_r <= completed_r + 1'b1;
        if (accepted_queue.size() != 0) void'(accepted_queue.pop_front());
      end
    end
  end

  // Compare each issued completion with the oldest accepted descriptor
  logic issue_in_order;

  always_comb begin
    issue_in_order = accepted_queue.size() != 0
                  && accepted_queue[0].tag == u_cmpl.info.tag
                  && accepted_queue[0].cookie == u_cmpl.info.cookie;
  end

  assign front_empty = !job_valid && !derive_busy && !derive_valid && (tb_count == '0);

  a_complete_at_most_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) completed_r <= accepted_r);
  a_complete_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_empty |-> completed_r == accepted_r);
  a_complete_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_cmpl.issue |-> issue_in_order);
  a_fork_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fork_go |-> ing_fifo_ready && harq_fifo_ready && out_fifo_ready && info_ready
      && (!soft_job || soft_fifo_ready));
  a_tb_ing_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_ing_valid && !i_tb_ing_ready |=> $past(
      srst_clear
  ) || (o_tb_ing_valid && $stable(
      o_tb_ing
  )));
  a_tb_harq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_harq_valid && !i_tb_harq_ready |=> $past(
      srst_clear
  ) || (o_tb_harq_valid && $stable(
      o_tb_harq
  )));
  a_tb_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_out_valid && !i_tb_out_ready |=> $past(
      srst_clear
  ) || (o_tb_out_valid && $stable(
      o_tb_out
  )));
  a_tb_soft_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_soft_valid && !i_tb_soft_ready |=> $past(
      srst_clear
  ) || (o_tb_soft_valid && $stable(
      o_tb_soft
  )));
  a_tb_soft_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tb_soft_valid |-> !o_tb_soft.desc_err && o_tb_soft.job.soft_en && o_tb_soft.job.soft_addr[5:0] == '0);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready
      && !o_s_axil_bvalid && !o_s_axil_rvalid && !o_m_axi_host_arvalid
      && !o_m_axi_host_rready && !o_cmpl_awvalid && !o_cmpl_wvalid && !o_cmpl_bready
      && !o_ing_done_ready && !o_harq_done_ready && !o_out_done_ready && !o_soft_done_ready
      && !o_cb_status_ready && !o_tb_ing_valid && !o_tb_harq_valid && !o_tb_out_valid
      && !o_tb_soft_valid
      && !o_cb_rrec_valid && !o_srst_quiesce && !o_srst_clear);
`endif

endmodule
