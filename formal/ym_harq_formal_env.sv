// HARQ unit formal environment

module ym_harq_formal_env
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
  input  logic i_m_axi_harq_rlast,

  output logic o_init,
  output logic o_armed,
  output logic o_srst_clear,
  output logic o_harq_done_valid,
  output ym_tb_done_t o_harq_done,
  output logic o_awvalid,
  output logic [AXI_ADDR_W-1:0] o_awaddr,
  output logic [AXI_LEN_W-1:0] o_awlen,
  output logic o_arvalid,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [AXI_LEN_W-1:0] o_arlen,

  output logic o_tb_take,
  output logic o_done_take,
  output logic o_ar_take,
  output logic o_r_take,
  output logic o_r_last_take,
  output logic o_aw_take,
  output logic o_w_last_take,
  output logic o_b_take
);

  logic srst_quiesce;
  logic srst_clear;
  logic srst_active;
  logic axi_idle;

  logic tb_harq_ready;
  logic drain_blk_ready;
  logic drain_word_ready;
  logic ch_blk_valid;
  ym_blk_t ch_blk;
  logic ch_word_valid;
  ym_word_t ch_word;
  logic harq_done_valid;
  ym_tb_done_t harq_done;

  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rready;

  ym_srst u_srst (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_request(i_srst_request),
    .i_own_idle(i_other_idle),
    .i_axi_idle(axi_idle),
    .o_srst_quiesce(srst_quiesce),
    .o_srst_clear(srst_clear),
    .o_active(srst_active)
  );

  ym_harq #(
    .Z_MAX(Z_MAX),
    .HARQ_COMPAND(HARQ_COMPAND)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(srst_quiesce),
    .i_srst_clear(srst_clear),
    .o_axi_idle(axi_idle),
    .i_tb_harq_valid(i_tb_harq_valid),
    .o_tb_harq_ready(tb_harq_ready),
    .i_tb_harq(i_tb_harq),
    .i_drain_blk_valid(i_drain_blk_valid),
    .o_drain_blk_ready(drain_blk_ready),
    .i_drain_blk(i_drain_blk),
    .i_drain_word_valid(i_drain_word_valid),
    .o_drain_word_ready(drain_word_ready),
    .i_drain_word(i_drain_word),
    .o_ch_blk_valid(ch_blk_valid),
    .i_ch_blk_ready(i_ch_blk_ready),
    .o_ch_blk(ch_blk),
    .o_ch_word_valid(ch_word_valid),
    .i_ch_word_ready(i_ch_word_ready),
    .o_ch_word(ch_word),
    .o_harq_done_valid(harq_done_valid),
    .i_harq_done_ready(i_harq_done_ready),
    .o_harq_done(harq_done),
    .o_m_axi_harq_awvalid(awvalid),
    .i_m_axi_harq_awready(i_m_axi_harq_awready),
    .o_m_axi_harq_awid(awid),
    .o_m_axi_harq_awaddr(awaddr),
    .o_m_axi_harq_awlen(awlen),
    .o_m_axi_harq_awsize(awsize),
    .o_m_axi_harq_awburst(awburst),
    .o_m_axi_harq_awcache(awcache),
    .o_m_axi_harq_awprot(awprot),
    .o_m_axi_harq_wvalid(wvalid),
    .i_m_axi_harq_wready(i_m_axi_harq_wready),
    .o_m_axi_harq_wdata(wdata),
    .o_m_axi_harq_wstrb(wstrb),
    .o_m_axi_harq_wlast(wlast),
    .i_m_axi_harq_bvalid(i_m_axi_harq_bvalid),
    .o_m_axi_harq_bready(bready),
    .i_m_axi_harq_bid(i_m_axi_harq_bid),
    .i_m_axi_harq_bresp(i_m_axi_harq_bresp),
    .o_m_axi_harq_arvalid(arvalid),
    .i_m_axi_harq_arready(i_m_axi_harq_arready),
    .o_m_axi_harq_arid(arid),
    .o_m_axi_harq_araddr(araddr),
    .o_m_axi_harq_arlen(arlen),
    .o_m_axi_harq_arsize(arsize),
    .o_m_axi_harq_arburst(arburst),
    .o_m_axi_harq_arcache(arcache),
    .o_m_axi_harq_arprot(arprot),
    .i_m_axi_harq_rvalid(i_m_axi_harq_rvalid),
    .o_m_axi_harq_rready(rready),
    .i_m_axi_harq_rid(i_m_axi_harq_rid),
    .i_m_axi_harq_rdata(i_m_axi_harq_rdata),
    .i_m_axi_harq_rresp(i_m_axi_harq_rresp),
    .i_m_axi_harq_rlast(i_m_axi_harq_rlast)
  );

  // Reset in the first cycle
  logic init_r = 1'b1;
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    armed_r <= armed_r || !i_rst_n;
  end

  assume property (@(posedge i_clk) !init_r || !i_rst_n);
  assume property (@(posedge i_clk) !i_srst_request || !srst_active);

  // Handshakes
  logic tb_take;
  logic done_take;
  logic ar_take;
  logic r_take;
  logic r_last_take;
  logic aw_take;
  logic w_take;
  logic w_last_take;
  logic b_take;

  assign tb_take = i_tb_harq_valid && tb_harq_ready;
  assign done_take = harq_done_valid && i_harq_done_ready;
  assign ar_take = arvalid && i_m_axi_harq_arready;
  assign r_take = i_m_axi_harq_rvalid && rready;
  assign r_last_take = r_take && i_m_axi_harq_rlast;
  assign aw_take = awvalid && i_m_axi_harq_awready;
  assign w_take = wvalid && i_m_axi_harq_wready;
  assign w_last_take = w_take && wlast;
  assign b_take = i_m_axi_harq_bvalid && bready;

  // Unit channels: valid held until taken, with stable contents
  typedef struct packed {
    logic desc_err;
    logic harq_acc_err;
    logic harq_en;
    logic compand;
    logic bg2;
    logic ndi;
    logic harq_flush;
    logic [CB_IDX_W-1:0] num_cb;
    logic [ZC_W-1:0] zc;
    logic [TAG_W-1:0] tag;
    logic [AXI_ADDR_W-1:0] harq_addr;
  } tb_used_t;

  tb_used_t tb_used;
  tb_used_t tb_held_r;
  logic tb_wait_r;
  logic blk_wait_r;
  logic word_wait_r;
  logic [CB_COLS-1:0] rx_map_held_r;

  assign tb_used = '{
          desc_err: i_tb_harq.desc_err,
          harq_acc_err: i_tb_harq.harq_acc_err,
          harq_en: i_tb_harq.job.harq_en,
          compand: i_tb_harq.job.compand,
          bg2: i_tb_harq.job.bg2,
          ndi: i_tb_harq.job.ndi,
          harq_flush: i_tb_harq.job.harq_flush,
          num_cb: i_tb_harq.num_cb,
          zc: i_tb_harq.zc,
          tag: i_tb_harq.job.tag,
          harq_addr: i_tb_harq.job.harq_addr
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || srst_clear) begin
      tb_wait_r <= 1'b0;
      blk_wait_r <= 1'b0;
      word_wait_r <= 1'b0;
    end else begin
      tb_wait_r <= i_tb_harq_valid && !tb_harq_ready;
      blk_wait_r <= i_drain_blk_valid && !drain_blk_ready;
      word_wait_r <= i_drain_word_valid && !drain_word_ready;
    end
    tb_held_r <= tb_used;
    rx_map_held_r <= i_drain_blk.rx_map;
  end

  assume property (@(posedge i_clk) !tb_wait_r || (i_tb_harq_valid && tb_used == tb_held_r));
  assume property (@(posedge i_clk) !blk_wait_r
    || (i_drain_blk_valid && i_drain_blk.rx_map == rx_map_held_r));
  assume property (@(posedge i_clk) !word_wait_r || i_drain_word_valid);

  // Outputs to the properties
  assign o_init = init_r;
  assign o_armed = armed_r;
  assign o_srst_clear = srst_clear;
  assign o_harq_done_valid = harq_done_valid;
  assign o_harq_done = harq_done;
  assign o_awvalid = awvalid;
  assign o_awaddr = awaddr;
  assign o_awlen = awlen;
  assign o_arvalid = arvalid;
  assign o_araddr = araddr;
  assign o_arlen = arlen;
  assign o_tb_take = tb_take;
  assign o_done_take = done_take;
  assign o_ar_take = ar_take;
  assign o_r_take = r_take;
  assign o_r_last_take = r_last_take;
  assign o_aw_take = aw_take;
  assign o_w_last_take = w_last_take;
  assign o_b_take = b_take;

endmodule
