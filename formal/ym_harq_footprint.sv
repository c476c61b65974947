// HARQ burst footprint proof

module ym_harq_footprint
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 16,
  parameter bit HARQ_COMPAND = 1'b1
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_request,
  input  logic i_other_idle,

  input  logic i_tb_harq_valid,
  input  ym_tb_ctx_t i_tb_harq,
  input  logic i_drain_blk_valid,
  input  ym_blk_t i_drain_blk,
  input  logic i_drain_word_valid,
  input  ym_word_t i_drain_word,
  input  logic i_ch_blk_ready,
  input  logic i_ch_word_ready,
  input  logic i_harq_done_ready,

  input  logic i_m_axi_harq_awready,
  input  logic i_m_axi_harq_wready,
  input  logic i_m_axi_harq_bvalid,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_bid,
  input  logic [1:0] i_m_axi_harq_bresp,
  input  logic i_m_axi_harq_arready,
  input  logic i_m_axi_harq_rvalid,
  input  logic [AXI_ID_W-1:0] i_m_axi_harq_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_harq_rdata,
  input  logic [1:0] i_m_axi_harq_rresp,
  input  logic i_m_axi_harq_rlast
);

  localparam int unsigned MAX_OUT = 8;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned CNT_W = 5;
  localparam int unsigned HDR_BEATS = HARQ_HDR_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_W = AXI_ADDR_W - 6;
  localparam int unsigned FOOT_W = 20;

  // Unit under proof and its environment
  logic armed;
  logic srst_clear;
  logic awvalid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic arvalid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic tb_take;
  logic done_take;
  logic ar_take;
  logic r_take;
  logic r_last_take;
  logic aw_take;
  logic w_last_take;
  logic b_take;

  ym_harq_formal_env #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_env (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_request(i_srst_request),
    .i_other_idle(i_other_idle),
    .i_tb_harq_valid(i_tb_harq_valid),
    .i_tb_harq(i_tb_harq),
    .i_drain_blk_valid(i_drain_blk_valid),
    .i_drain_blk(i_drain_blk),
    .i_drain_word_valid(i_drain_word_valid),
    .i_drain_word(i_drain_word),
    .i_ch_blk_ready(i_ch_blk_ready),
    .i_ch_word_ready(i_ch_word_ready),
    .i_harq_done_ready(i_harq_done_ready),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .i_m_axi_harq_wready(i_m_axi_harq_wready),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .i_m_axi_harq_bid(i_m_axi_harq_bid),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .i_m_axi_harq_rid(i_m_axi_harq_rid),
    .i_m_axi_harq_rdata(i_m_axi_harq_rdata),
    .i_m_axi_harq_rresp(i_m_axi_harq_rresp),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast),
    .o_init(),
    .o_armed(armed),
    .o_srst_clear(srst_clear),
    .o_harq_done_valid(),
    .o_harq_done(),
    .o_awvalid(awvalid),
    .o_awaddr(awaddr),
    .o_awlen(awlen),
    .o_arvalid(arvalid),
    .o_araddr(araddr),
    .o_arlen(arlen),
    .o_tb_take(tb_take),
    .o_done_take(done_take),
    .o_ar_take(ar_take),
    .o_r_take(r_take),
    .o_r_last_take(r_last_take),
    .o_aw_take(aw_take),
    .o_w_last_take(w_last_take),
    .o_b_take(b_take)
  );


  // Write bursts and last data beats not yet answered
  logic [CNT_W-1:0] aw_open_r;
  logic [CNT_W-1:0] wl_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      wl_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + CNT_W'(aw_take) - CNT_W'(b_take);
      wl_open_r <= wl_open_r + CNT_W'(w_last_take) - CNT_W'(b_take);
    end
  end

  // Memory: a response only after its address and last data beat
  assume property (@(posedge i_clk) !i_m_axi_harq_bvalid || (aw_open_r != '0 && wl_open_r != '0));

  // Read bursts in address order with their lengths
  logic [CNT_W-1:0] ar_open_r;
  logic [MAX_OUT-1:0][4:0] ar_len_r;
  logic [2:0] ar_rd_r;
  logic [2:0] ar_wr_r;
  logic [4:0] r_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_open_r <= '0;
      ar_rd_r <= '0;
      ar_wr_r <= '0;
      r_beat_r <= '0;
    end else begin
      ar_open_r <= ar_open_r + CNT_W'(ar_take) - CNT_W'(r_last_take);
      if (ar_take) ar_wr_r <= ar_wr_r + 1'b1;
      if (r_last_take) ar_rd_r <= ar_rd_r + 1'b1;
      if (r_take) r_beat_r <= i_m_axi_harq_rlast ? '0 : r_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) ar_len_r[ar_wr_r] <= 5'(arlen) + 5'd1;
  end

  // Memory: read data only for an issued read, RLAST on the burst's last beat
  logic [4:0] r_len;

  assign r_len = ar_len_r[ar_rd_r];

  assume property (@(posedge i_clk) !i_m_axi_harq_rvalid
    || (ar_open_r != '0 && i_m_axi_harq_rlast == (r_beat_r + 5'd1 == r_len)));

  // Transport-block records as the derivation gives them; the HARQ address
  // is 64-byte aligned and its buffer does not wrap, as the partition check ensures
  logic tb_harq_traffic;
  logic [BEAT_W:0] tb_end;

  assign tb_harq_traffic = i_tb_harq.job.harq_en && !i_tb_harq.desc_err && !i_tb_harq.harq_acc_err;
  assign tb_end = {1'b0, i_tb_harq.job.harq_addr[AXI_ADDR_W-1:6]}
                  + (BEAT_W + 1)'(footprint(i_tb_harq.num_cb, i_tb_harq.zc, i_tb_harq.job.bg2,
                                            HARQ_COMPAND && i_tb_harq.job.compand));

  assume property (@(posedge i_clk) !i_tb_harq_valid || i_tb_harq.desc_err
    || (i_tb_harq.zc >= ZC_W'(2) && 32'(i_tb_harq.zc) <= Z_MAX
        && i_tb_harq.num_cb != '0 && 32'(i_tb_harq.num_cb) <= MAX_CB
        && (HARQ_COMPAND || !i_tb_harq.job.compand)));
  assume property (@(posedge i_clk) !i_tb_harq_valid || !tb_harq_traffic
    || (i_tb_harq.job.harq_addr[5:0] == '0 && !tb_end[BEAT_W]));

  // Buffer size in beats: the header, then C blocks of S / 64 beats
  function automatic logic [FOOT_W-1:0] footprint(
      input logic [CB_IDX_W-1:0] num_cb, input logic [ZC_W-1:0] zc, input logic bg2, input logic compand);
    logic [FOOT_W-1:0] cols;
    logic [FOOT_W-1:0] beats;
    cols = bg2 ? FOOT_W'(BG2_COLS - 2) : FOOT_W'(BG1_COLS - 2);
    beats = compand ? FOOT_W'((5 * FOOT_W'(zc) + 511) >> 9) : FOOT_W'((FOOT_W'(zc) + 63) >> 6);
    return FOOT_W'(HDR_BEATS) + FOOT_W'(num_cb) * cols * beats;
  endfunction

  // Buffer of each slot, filled in turn as records are taken and freed as outcomes are
  logic [1:0] own_valid_r;
  logic [1:0][BEAT_W-1:0] own_first_r;
  logic [1:0][BEAT_W:0] own_end_r;
  logic own_alloc_r;
  logic own_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      own_valid_r <= '0;
      own_alloc_r <= 1'b0;
      own_done_r <= 1'b0;
    end else begin
      if (done_take) begin
        own_valid_r[own_done_r] <= 1'b0;
        own_done_r <= !own_done_r;
      end
      if (tb_take) begin
        own_valid_r[own_alloc_r] <= tb_harq_traffic;
        own_alloc_r <= !own_alloc_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tb_take) begin
      own_first_r[own_alloc_r] <= i_tb_harq.job.harq_addr[AXI_ADDR_W-1:6];
      own_end_r[own_alloc_r] <= tb_end;
    end
  end

  // Slot of the burst on each address channel, taken from the grant that issued it
  logic ar_slot_r;
  logic aw_slot_r;

  always_ff @(posedge i_clk) begin
    if (u_env.u_dut.u_axi.ar_hdr_grant) ar_slot_r <= u_env.u_dut.hr_slot;
    else if (u_env.u_dut.u_axi.ar_data_grant) ar_slot_r <= u_env.u_dut.rd_ptr;
    if (u_env.u_dut.u_axi.aw_hdr_grant) aw_slot_r <= u_env.u_dut.hw_slot;
    else if (u_env.u_dut.u_axi.aw_data_grant) aw_slot_r <= u_env.u_dut.awd_slot;
  end

  // Burst extent in beats
  logic [BEAT_W-1:0] ar_first;
  logic [BEAT_W:0] ar_end;
  logic [BEAT_W-1:0] aw_first;
  logic [BEAT_W:0] aw_end;

  assign ar_first = araddr[AXI_ADDR_W-1:6];
  assign ar_end = {1'b0, ar_first} + (BEAT_W + 1)'(arlen) + 1'b1;
  assign aw_first = awaddr[AXI_ADDR_W-1:6];
  assign aw_end = {1'b0, aw_first} + (BEAT_W + 1)'(awlen) + 1'b1;

  // Every burst lies inside the buffer of the slot that issued it
  a_ar_footprint :
  assert property (@(posedge i_clk) !armed || !i_rst_n || !arvalid
    || (own_valid_r[ar_slot_r] && ar_first >= own_first_r[ar_slot_r] && ar_end <= own_end_r[ar_slot_r]));
  a_aw_footprint :
  assert property (@(posedge i_clk) !armed || !i_rst_n || !awvalid
    || (own_valid_r[aw_slot_r] && aw_first >= own_first_r[aw_slot_r] && aw_end <= own_end_r[aw_slot_r]));

  // A stored-data read and a header write are reached within the depth
  logic ar_data_r;

  always_ff @(posedge i_clk) begin
    if (u_env.u_dut.u_axi.ar_hdr_grant) ar_data_r <= 1'b0;
    else if (u_env.u_dut.u_axi.ar_data_grant) ar_data_r <= 1'b1;
  end

  c_ar_data :
  cover property (@(posedge i_clk) armed && i_rst_n && arvalid && ar_data_r);
  c_aw_header :
  cover property (@(posedge i_clk) armed && i_rst_n && awvalid);

endmodule
