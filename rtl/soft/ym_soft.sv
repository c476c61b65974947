// Soft-output export

module ym_soft
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned DEC_CORES = 2,
  localparam int unsigned CORE_W = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,
  output logic o_axi_idle,

  // Dispatch order from the channel buffer
  input  logic i_order_push,
  input  logic [CORE_W-1:0] i_order_core,
  input  logic i_order_soft,
  output logic o_soft_full,

  // Transport blocks with soft_en in descriptor order
  input  logic i_tb_soft_valid,
  output logic o_tb_soft_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // only the export fields of the record are used
  input  ym_tb_ctx_t i_tb_soft,
  /* verilator lint_on UNUSEDSIGNAL */

  // Drains, one set per core
  input  logic [DEC_CORES-1:0] i_soft_req,
  /* verilator lint_off UNUSEDSIGNAL */ // only the geometry fields of the context are used
  input  ym_cb_ctx_t i_soft_ctx [DEC_CORES],
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [DEC_CORES-1:0] o_soft_grant,
  input  logic [DEC_CORES-1:0] i_soft_col_valid,
  input  logic [Z_MAX*LLR_W-1:0] i_soft_col_data [DEC_CORES],
  input  logic [COL_W-1:0] i_soft_col_index [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_soft_col_last,

  // Transport-block outcome and block count
  output logic o_soft_done_valid,
  input  logic i_soft_done_ready,
  output ym_tb_done_t o_soft_done,
  output logic o_perf_soft_block,

  // Write request toward the host write arbiter
  output logic o_soft_awvalid,
  input  logic i_soft_awready,
  output logic [AXI_ADDR_W-1:0] o_soft_awaddr,
  output logic [AXI_LEN_W-1:0] o_soft_awlen,
  output logic o_soft_wvalid,
  input  logic i_soft_wready,
  output logic [AXI_DATA_W-1:0] o_soft_wdata,
  output logic [AXI_STRB_W-1:0] o_soft_wstrb,
  output logic o_soft_wlast,
  input  logic i_soft_bvalid,
  output logic o_soft_bready,
  input  logic [1:0] i_soft_bresp
);

  localparam int unsigned NWORDS = (CB_COLS * Z_MAX + WORD_POS - 1) / WORD_POS;
  localparam int unsigned BANK_DEPTH = (NWORDS + SOFT_BANKS - 1) / SOFT_BANKS;
  localparam int unsigned BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int unsigned BEATS_W = G_W - 6;

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_DRAIN,
    BUF_READ
  } buf_state_e;

  logic clr;
  assign clr = i_srst_clear;

  // Split each transport-block record between the rate matcher (Qm) and the writer (the run)
  logic qm_valid;
  logic qm_ready;
  logic qm_pop;
  logic [3:0] qm_head;
  logic wr_rec_ready;
  logic tb_take;
  logic [G_W:0] g_rounded;

  assign o_tb_soft_ready = qm_ready && wr_rec_ready && i_rst_n && !clr;
  assign tb_take = i_tb_soft_valid && o_tb_soft_ready;
  assign g_rounded = {1'b0, i_tb_soft.job.g} + (G_W + 1)'(WORD_POS - 1);

  ym_fifo #(
    .WIDTH(4),
    .DEPTH(2)
  ) u_qm_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(tb_take),
    .o_ready(qm_ready),
    .i_data(i_tb_soft.job.qm),
    .o_valid(qm_valid),
    .i_ready(qm_pop),
    .o_data(qm_head),
    /* verilator lint_off PINCONNECTEMPTY */
    // Only the head is read
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Drain selection in dispatch order
  buf_state_e buf_r;
  logic start;
  /* verilator lint_off UNUSEDSIGNAL */ // only the geometry fields of the context are used
  ym_cb_ctx_t start_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic col_valid;
  logic [Z_MAX*LLR_W-1:0] col_data;
  logic [COL_W-1:0] col_index;
  logic col_last;
  logic draining;
  logic accept;

  assign accept = (buf_r == BUF_FREE) && qm_valid && !clr;

  ym_soft_order #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_order (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_order_push(i_order_push),
    .i_order_core(i_order_core),
    .i_order_soft(i_order_soft),
    .o_soft_full(o_soft_full),
    .i_accept(accept),
    .i_soft_req(i_soft_req),
    .i_soft_ctx(i_soft_ctx),
    .o_soft_grant(o_soft_grant),
    .i_soft_col_valid(i_soft_col_valid),
    .i_soft_col_data(i_soft_col_data),
    .i_soft_col_index(i_soft_col_index),
    .i_soft_col_last(i_soft_col_last),
    .o_start(start),
    .o_start_ctx(start_ctx),
    .o_col_valid(col_valid),
    .o_col_data(col_data),
    .o_col_index(col_index),
    .o_col_last(col_last),
    .o_draining(draining)
  );

  assign qm_pop = start && start_ctx.cb_last;

  // Take the block geometry at the grant
  logic blk_bg2_r;
  logic [ZC_W-1:0] blk_zc_r;
  logic [KP_W-1:0] blk_kprime_r;
  logic [NCB_W-1:0] blk_ncb_r;
  logic [NCB_W-1:0] blk_k0_r;
  logic [E_W-1:0] blk_e_r;
  logic [3:0] blk_qm_r;
  logic blk_tb_last_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      blk_bg2_r <= start_ctx.bg2;
      blk_zc_r <= start_ctx.zc;
      blk_kprime_r <= start_ctx.kprime;
      blk_ncb_r <= start_ctx.ncb;
      blk_k0_r <= start_ctx.k0;
      blk_e_r <= start_ctx.e;
      blk_qm_r <= qm_head;
      blk_tb_last_r <= start_ctx.cb_last;
    end
  end

  // Pass the buffer from the drain to the read-out and back to the next drain
  logic pack_done;
  logic pack_busy;
  logic match_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      buf_r <= BUF_FREE;
    end else begin
      case (buf_r)
        BUF_FREE: if (start) buf_r <= BUF_DRAIN;
        BUF_DRAIN: if (pack_done) buf_r <= BUF_READ;
        BUF_READ: if (match_done) buf_r <= BUF_FREE;
        default: buf_r <= BUF_FREE;
      endcase
    end
  end

  // Export buffer banks
  logic [SOFT_BANKS-1:0] bank_we;
  logic [BANK_AW-1:0] bank_waddr [SOFT_BANKS];
  logic [WORD_W-1:0] bank_wdata [SOFT_BANKS];
  logic [SOFT_BANKS-1:0] bank_re;
  logic [BANK_AW-1:0] bank_raddr [SOFT_BANKS];
  logic [WORD_W-1:0] bank_rdata [SOFT_BANKS];

  ym_soft_pack #(
    .Z_MAX(Z_MAX),
    .BANK_DEPTH(BANK_DEPTH)
  ) u_pack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_zc(blk_zc_r),
    .i_col_valid(col_valid),
    .i_col_data(col_data),
    .i_col_index(col_index),
    .i_col_last(col_last),
    .o_bank_we(bank_we),
    .o_bank_addr(bank_waddr),
    .o_bank_wdata(bank_wdata),
    .o_done(pack_done),
    .o_busy(pack_busy)
  );

  // Keep the banks idle in reset. The bank depth is not a power of two, so a
  // random start state could present an address past the end.
  for (genvar b = 0; b < SOFT_BANKS; b++) begin : g_bank
    ym_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(BANK_DEPTH)
    ) u_bank (
      .i_clk(i_clk),
      .i_en(i_rst_n && (bank_we[b] || bank_re[b])),
      .i_we(bank_we[b]),
      .i_addr(bank_we[b] ? bank_waddr[b] : bank_raddr[b]),
      .i_wdata(bank_wdata[b]),
      .o_rdata(bank_rdata[b])
    );
  end

  // Read out in packet order
  logic seg_valid;
  logic seg_ready;
  logic [WORD_W-1:0] seg_data;
  logic [6:0] seg_count;
  logic [2:0] seg_row;
  logic [3:0] seg_qm;
  logic seg_round_end;
  logic seg_blk_last;
  logic seg_tb_last;

  ym_soft_match #(
    .BANK_DEPTH(BANK_DEPTH)
  ) u_match (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_setup(start),
    .i_bg2(blk_bg2_r),
    .i_zc(blk_zc_r),
    .i_kprime(blk_kprime_r),
    .i_ncb(blk_ncb_r),
    .i_k0(blk_k0_r),
    .i_e(blk_e_r),
    .i_qm(blk_qm_r),
    .i_tb_last(blk_tb_last_r),
    .i_go(pack_done),
    .o_bank_re(bank_re),
    .o_bank_raddr(bank_raddr),
    .i_bank_rdata(bank_rdata),
    .o_seg_valid(seg_valid),
    .i_seg_ready(seg_ready),
    .o_seg_data(seg_data),
    .o_seg_count(seg_count),
    .o_seg_row(seg_row),
    .o_seg_qm(seg_qm),
    .o_seg_round_end(seg_round_end),
    .o_seg_blk_last(seg_blk_last),
    .o_seg_tb_last(seg_tb_last),
    .o_done(match_done)
  );

  logic chunk_valid;
  logic chunk_ready;
  logic [WORD_W-1:0] chunk_data;
  logic [6:0] chunk_count;
  logic chunk_blk_last;
  logic chunk_tb_last;

  ym_rm_ilv #(
    .LANES(WORD_POS),
    .ELEM_W(LLR_W)
  ) u_ilv (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_seg_valid(seg_valid),
    .o_seg_ready(seg_ready),
    .i_seg_data(seg_data),
    .i_seg_count(seg_count),
    .i_seg_row(seg_row),
    .i_seg_qm(seg_qm),
    .i_seg_round_end(seg_round_end),
    .i_seg_blk_last(seg_blk_last),
    .i_seg_tb_last(seg_tb_last),
    .o_chunk_valid(chunk_valid),
    .i_chunk_ready(chunk_ready),
    .o_chunk_data(chunk_data),
    .o_chunk_count(chunk_count),
    .o_chunk_blk_last(chunk_blk_last),
    .o_chunk_tb_last(chunk_tb_last)
  );

  // Stage and write to the host
  ym_soft_wr u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_clr(clr),
    .o_axi_idle(o_axi_idle),
    .i_rec_valid(tb_take),
    .o_rec_ready(wr_rec_ready),
    .i_rec_tag(i_tb_soft.job.tag),
    .i_rec_beat(i_tb_soft.job.soft_addr[AXI_ADDR_W-1:6]),
    .i_rec_beats(BEATS_W'(g_rounded >> 6)),
    .i_rec_tail(i_tb_soft.job.g[5:0]),
    .i_chunk_valid(chunk_valid),
    .o_chunk_ready(chunk_ready),
    .i_chunk_data(chunk_data),
    .i_chunk_count(chunk_count),
    .i_chunk_tb_last(chunk_tb_last),
    .o_awvalid(o_soft_awvalid),
    .i_awready(i_soft_awready),
    .o_awaddr(o_soft_awaddr),
    .o_awlen(o_soft_awlen),
    .o_wvalid(o_soft_wvalid),
    .i_wready(i_soft_wready),
    .o_wdata(o_soft_wdata),
    .o_wstrb(o_soft_wstrb),
    .o_wlast(o_soft_wlast),
    .i_bvalid(i_soft_bvalid),
    .o_bready(o_soft_bready),
    .i_bresp(i_soft_bresp),
    .o_done_valid(o_soft_done_valid),
    .i_done_ready(i_soft_done_ready),
    .o_done(o_soft_done)
  );

  // Count each block at the end of its read-out
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      o_perf_soft_block <= 1'b0;
    end else begin
      o_perf_soft_block <= match_done;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_flags = chunk_blk_last ^ draining;

  // Track the words written by the drain of the block in the buffer
  logic [NWORDS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      written_r <= '0;
    end else begin
      if (start) written_r <= '0;
      for (int b = 0; b < SOFT_BANKS; b++) begin
        if (bank_we[b]) written_r[32'(bank_waddr[b])*SOFT_BANKS+b] <= 1'b1;
      end
    end
  end

  logic [SOFT_BANKS-1:0] read_unwritten;

  always_comb begin
    for (int b = 0; b < SOFT_BANKS; b++) begin
      read_unwritten[b] = bank_re[b] && !written_r[32'(bank_raddr[b])*SOFT_BANKS+b];
    end
  end

  a_bank_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_we & bank_re) == '0);
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) read_unwritten == '0);
  a_write_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) bank_we != '0 |-> buf_r == BUF_DRAIN);
  a_read_in_read_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) bank_re != '0 |-> buf_r == BUF_READ);
  a_grant_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) start |-> buf_r == BUF_FREE && !pack_busy);
  a_no_cols_outside_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) col_valid |-> buf_r == BUF_DRAIN);
  a_tb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_soft_done_valid && !i_soft_done_ready && !clr |=> o_soft_done_valid && $stable(
      o_soft_done
  ));
  a_tb_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    tb_take |-> i_tb_soft.job.soft_addr[5:0] == '0 && i_tb_soft.job.g != '0);
`endif

endmodule
