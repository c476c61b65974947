// Encode descriptor front end and completion ring

module ym_enc_front
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit HARQ_COMPAND = 1'b1
) (
  input  logic i_clk,
  input  logic i_rst_n,

  // Encode ring registers
  input  logic i_enable,
  input  logic [AXI_ADDR_W-1:0] i_desc_base,
  input  logic [16:0] i_desc_size,
  input  logic [15:0] i_desc_prod,
  input  logic [AXI_ADDR_W-1:0] i_cmpl_base,
  input  logic [16:0] i_cmpl_size,
  input  logic [15:0] i_cmpl_cons,
  input  logic i_srst_request,
  output logic o_srst_active,
  output logic o_busy,
  output logic o_halted,
  output logic [15:0] o_desc_cons,
  output logic [15:0] o_cmpl_prod,

  // Events for the counters and the interrupt
  output logic o_cmpl_event,
  output logic o_cmpl_write_err,
  output logic o_halt_event,
  output logic o_desc_err_event,
  output logic o_read_err_event,
  output logic o_out_err_event,

  // Descriptor reads toward the host read arbiter
  output logic o_arvalid,
  input  logic i_arready,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [AXI_LEN_W-1:0] o_arlen,
  input  logic i_rvalid,
  output logic o_rready,
  input  logic [AXI_ID_W-1:0] i_rid,
  input  logic [AXI_DATA_W-1:0] i_rdata,
  input  logic [1:0] i_rresp,
  input  logic i_rlast,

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

  // Records to the encode pipeline, legal jobs only
  output logic o_tb_in_valid,
  input  logic i_tb_in_ready,
  output ym_tb_ctx_t o_tb_in,
  output logic o_tb_out_valid,
  input  logic i_tb_out_ready,
  output ym_tb_ctx_t o_tb_out,
  output logic o_cb_valid,
  input  logic i_cb_ready,
  output ym_enc_cb_t o_cb,

  // Reports of legal jobs
  input  logic i_in_done_valid,
  output logic o_in_done_ready,
  input  ym_tb_done_t i_in_done,
  input  logic i_out_done_valid,
  output logic o_out_done_ready,
  input  ym_tb_done_t i_out_done,

  // Encode soft reset
  output logic o_srst_quiesce,
  output logic o_srst_clear,
  input  logic i_axi_idle
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned TB_FIFO_DEPTH = 2;
  localparam int unsigned TB_INFLIGHT = 8;
  localparam int unsigned TB_CNT_W = $clog2(TB_INFLIGHT + 1);
  localparam int unsigned QM_DEPTH = 2;

  logic srst_quiesce;
  logic srst_clear;
  logic halted;
  logic fetch_idle;
  logic cmpl_idle;
  logic [15:0] desc_cons;

  logic job_valid;
  logic job_ready;
  ym_job_t job;
  ym_job_t job_clean;
  logic derive_busy;
  logic tb_valid;
  logic tb_ready;
  ym_tb_ctx_t tb;
  ym_tb_ctx_t tb_checked;
  logic tb_addr_err;
  logic split_err;
  logic legal;

  logic in_fifo_ready;
  logic out_fifo_ready;
  logic info_ready;
  logic gen_ready;
  logic qm_ready;
  logic fork_go;
  logic [TB_CNT_W-1:0] tb_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // The decode-only fields of the block context are not used by the encoder
  ym_cb_ctx_t cb;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] cb_qm;
  logic qm_valid;
  logic cb_take;

  ym_srst u_srst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_request(i_srst_request),
    .i_own_idle(fetch_idle && cmpl_idle),
    .i_axi_idle(i_axi_idle),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .o_active(o_srst_active)
  );

  assign o_srst_quiesce = srst_quiesce;
  assign o_srst_clear = srst_clear;

  /* verilator lint_off PINCONNECTEMPTY */
  // The read arbiter gives the ID and the fixed burst attributes
  ym_desc_fetch #(
    .DEPTH(DESC_DEPTH),
    .ARID(HOST_ID_ENC_DESC)
  ) u_fetch (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .i_enable(i_enable),
    .i_desc_base(i_desc_base),
    .i_desc_size(i_desc_size),
    .i_desc_prod(i_desc_prod),
    .o_desc_cons(desc_cons),
    .o_halted(halted),
    .o_halt_event(o_halt_event),
    .o_idle(fetch_idle),
    .o_m_axi_host_arvalid(o_arvalid),
    .i_m_axi_host_arready(i_arready),
    .o_m_axi_host_arid(),
    .o_m_axi_host_araddr(o_araddr),
    .o_m_axi_host_arlen(o_arlen),
    .o_m_axi_host_arsize(),
    .o_m_axi_host_arburst(),
    .o_m_axi_host_arcache(),
    .o_m_axi_host_arprot(),
    .i_m_axi_host_rvalid(i_rvalid),
    .o_m_axi_host_rready(o_rready),
    .i_m_axi_host_rid(i_rid),
    .i_m_axi_host_rdata(i_rdata),
    .i_m_axi_host_rresp(i_rresp),
    .i_m_axi_host_rlast(i_rlast),
    .o_job_valid(job_valid),
    .i_job_ready(job_ready && !srst_quiesce),
    .o_job(job)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Turn the decode-only fields off and legal, so that the derivation checks only what
  // applies to encoding
  always_comb begin
    job_clean = job;
    job_clean.harq_en = 1'b0;
    job_clean.compand = 1'b0;
    job_clean.max_iter = MAX_ITER_W'(1);
    job_clean.pre_iter = '0;
    job_clean.budget_en = 1'b0;
    job_clean.soft_en = 1'b0;
  end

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
    .i_job(job_clean),
    .o_tb_valid(tb_valid),
    .i_tb_ready(tb_ready),
    .o_tb(tb),
    .o_busy(derive_busy)
  );

  // Apply the encode checks. A block boundary off a byte boundary shows as K' not a
  // multiple of 8, because K' - 24 bits of payload go into each of C > 1 blocks.
  assign tb_addr_err = (tb.job.harq_addr[5:0] != 6'd0);
  assign split_err = (tb.num_cb != CB_IDX_W'(1)) && (tb.kprime[2:0] != 3'd0);
  assign legal = !tb.desc_err && !tb_addr_err && !split_err;

  always_comb begin
    tb_checked = tb;
    tb_checked.desc_err = !legal;
  end

  // Fork each record to the unit queues, the completion queue and the block walker. Only
  // legal jobs enter the pipeline.
  assign fork_go = tb_valid && in_fifo_ready && out_fifo_ready && info_ready
                && (!legal || (gen_ready && qm_ready));
  assign tb_ready = fork_go;

  /* verilator lint_off PINCONNECTEMPTY */
  // The unit queues need no occupancy, because the fork looks only at their ready
  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_in_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go && legal),
    .o_ready(in_fifo_ready),
    .i_data(tb_checked),
    .o_valid(o_tb_in_valid),
    .i_ready(i_tb_in_ready),
    .o_data(o_tb_in),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_ctx_t)),
    .DEPTH(TB_FIFO_DEPTH)
  ) u_tb_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go && legal),
    .o_ready(out_fifo_ready),
    .i_data(tb_checked),
    .o_valid(o_tb_out_valid),
    .i_ready(i_tb_out_ready),
    .o_data(o_tb_out),
    .o_count()
  );

  // Keep Qm beside the walker. The walker holds one transport block and its output register
  // the last block of the one before, so two entries cover it.
  ym_fifo #(
    .WIDTH(4),
    .DEPTH(QM_DEPTH)
  ) u_qm_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(srst_clear),
    .i_valid(fork_go && legal),
    .o_ready(qm_ready),
    .i_data(tb.job.qm),
    .o_valid(qm_valid),
    .i_ready(cb_take && cb.cb_last),
    .o_data(cb_qm),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ym_cb_gen u_cb_gen (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(srst_clear),
    .i_tb_valid(fork_go && legal),
    .o_tb_ready(gen_ready),
    .i_tb(tb_checked),
    .o_cb_rrec_valid(o_cb_valid),
    .i_cb_rrec_ready(i_cb_ready),
    .o_cb_rrec(cb)
  );

  assign cb_take = o_cb_valid && i_cb_ready;

  // Form the encoder's block record
  always_comb begin
    o_cb.tag = cb.tag;
    o_cb.cb_idx = cb.cb_idx;
    o_cb.num_cb = cb.num_cb;
    o_cb.cb_last = cb.cb_last;
    o_cb.bg2 = cb.bg2;
    o_cb.zc = cb.zc;
    o_cb.ils = cb.ils;
    o_cb.kprime = cb.kprime;
    o_cb.ncb = cb.ncb;
    o_cb.k0 = cb.k0;
    o_cb.e = cb.e;
    o_cb.qm = cb_qm;
    o_cb.tb_crc24 = cb.tb_crc24;
  end

  ym_enc_cmpl #(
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
    .i_info_desc_err(!legal),
    .i_in_done_valid(i_in_done_valid),
    .o_in_done_ready(o_in_done_ready),
    .i_in_done(i_in_done),
    .i_out_done_valid(i_out_done_valid),
    .o_out_done_ready(o_out_done_ready),
    .i_out_done(i_out_done),
    .i_cmpl_base(i_cmpl_base),
    .i_cmpl_size(i_cmpl_size),
    .i_cmpl_cons(i_cmpl_cons),
    .o_cmpl_prod(o_cmpl_prod),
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
    .o_done_event(o_cmpl_event),
    .o_write_err_event(o_cmpl_write_err),
    .o_desc_err_event(o_desc_err_event),
    .o_read_err_event(o_read_err_event),
    .o_out_err_event(o_out_err_event),
    .o_idle(cmpl_idle),
    .o_tb_count(tb_count)
  );

  // Report busy while encode descriptors wait, are in flight or are being completed, or a
  // burst of the encode direction is outstanding
  assign o_busy = (i_enable && !halted && desc_cons != i_desc_prod) || !fetch_idle || job_valid
               || derive_busy || tb_valid || (tb_count != '0) || !cmpl_idle || !i_axi_idle;
  assign o_halted = halted;
  assign o_desc_cons = desc_cons;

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
        accepted_queue.push_back({i_rdata[15:0], i_rdata[383:320]});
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

  assign front_empty = !job_valid && !derive_busy && !tb_valid && (tb_count == '0);

  a_complete_at_most_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) completed_r <= accepted_r);
  a_complete_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_empty |-> completed_r == accepted_r);
  a_complete_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_cmpl.issue |-> issue_in_order);
  a_fork_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fork_go |-> in_fifo_ready && out_fifo_ready && info_ready && (!legal || (gen_ready && qm_ready)));
  a_qm_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cb_valid |-> qm_valid);
  a_tb_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_in_valid && !i_tb_in_ready |=> $past(
      srst_clear
  ) || (o_tb_in_valid && $stable(
      o_tb_in
  )));
  a_tb_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tb_out_valid && !i_tb_out_ready |=> $past(
      srst_clear
  ) || (o_tb_out_valid && $stable(
      o_tb_out
  )));
  a_cb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cb_valid && !i_cb_ready |=> $past(
      srst_clear
  ) || (o_cb_valid && $stable(
      o_cb
  )));
  a_tb_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tb_in_valid |-> !o_tb_in.desc_err && o_tb_in.job.harq_addr[5:0] == '0)
      and (o_tb_out_valid |-> !o_tb_out.desc_err));
  a_fetch_quiet_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) srst_quiesce && !o_arvalid |=> !o_arvalid);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_arvalid && !o_rready && !o_cmpl_awvalid && !o_cmpl_wvalid
      && !o_cmpl_bready && !o_tb_in_valid && !o_tb_out_valid && !o_cb_valid
      && !o_in_done_ready && !o_out_done_ready && !o_srst_quiesce && !o_srst_clear);
`endif

endmodule
