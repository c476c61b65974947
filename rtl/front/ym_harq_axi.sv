// HARQ master address channels and response routing

module ym_harq_axi
  import ym_pkg::*;
  import ym_harq_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,
  input  logic i_srst_quiesce,
  output logic o_axi_idle,

  // Header reads
  input  logic i_hr_req,
  input  logic i_hr_slot,
  input  logic [BADDR_W-1:0] i_hr_beat,
  input  logic [4:0] i_hr_len,
  output logic o_hr_grant,

  // Stored-column reads of the read slot
  input  logic i_rd_req,
  input  logic i_rd_slot,
  input  logic [15:0] i_rd_off,
  input  logic [4:0] i_rd_len,
  output logic o_rd_grant,

  // Header writes
  input  logic i_hw_req,
  input  logic i_hw_slot,
  input  logic i_hw_map,
  input  logic i_hw_commit,
  input  logic [BADDR_W-1:0] i_hw_beat,
  input  logic [4:0] i_hw_len,
  output logic o_hw_grant,

  // Closed data bursts, granted once their slot's UPDATING write is answered
  input  logic i_wd_req,
  input  logic i_wd_slot,
  input  logic [15:0] i_wd_off,
  input  logic [4:0] i_wd_len,
  input  logic [1:0] i_upd [2],
  output logic o_wd_grant,
  output logic o_wd_drop,

  // Buffer of every slot
  input  logic [BADDR_W-1:0] i_base [2],
  input  logic [BADDR_W-17:0] i_base_inc [2],

  // Write-data order
  output logic o_wq_push,
  output logic o_wq_header,
  output logic o_wq_drop,
  output logic o_wq_slot,
  output logic [4:0] o_wq_len,
  input  logic i_wq_ready,

  // Read data and write responses, routed by address order
  output logic o_r_take,
  output logic o_r_header,
  output logic o_r_slot,
  output logic o_b_take,
  output logic [1:0] o_b_kind,
  output logic o_b_slot,
  output logic o_b_err,

  // Address channels
  output logic o_m_axi_harq_awvalid,
  input  logic i_m_axi_harq_awready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_awid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  output logic [2:0] o_m_axi_harq_awsize,
  output logic [1:0] o_m_axi_harq_awburst,
  output logic [3:0] o_m_axi_harq_awcache,
  output logic [2:0] o_m_axi_harq_awprot,
  input  logic i_m_axi_harq_bvalid,
  output logic o_m_axi_harq_bready,
  input  logic [1:0] i_m_axi_harq_bresp,
  output logic o_m_axi_harq_arvalid,
  input  logic i_m_axi_harq_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_harq_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen,
  output logic [2:0] o_m_axi_harq_arsize,
  output logic [1:0] o_m_axi_harq_arburst,
  output logic [3:0] o_m_axi_harq_arcache,
  output logic [2:0] o_m_axi_harq_arprot,
  input  logic i_m_axi_harq_rvalid,
  output logic o_m_axi_harq_rready,
  input  logic i_m_axi_harq_rlast
);

  logic clr;
  assign clr = i_clr;

  // Accept responses from the cycle after reset
  logic ready_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ready_en_r <= 1'b0;
    else ready_en_r <= 1'b1;
  end

  // AR arbitration: header reads ahead of data reads
  logic ar_valid_r;
  logic [BADDR_W-1:0] ar_beat_r;
  logic [4:0] ar_len_r;
  logic [OUT_W-1:0] rd_out_r;
  logic ar_free;
  logic ar_grant_ok;
  logic ar_hdr_grant;
  logic ar_data_grant;
  logic rk_ready;
  logic r_take;
  logic r_last_take;

  assign ar_free = !ar_valid_r || i_m_axi_harq_arready;
  assign ar_grant_ok = ar_free && !i_srst_quiesce && (rd_out_r < OUT_W'(MAX_OUT)) && rk_ready;
  assign ar_hdr_grant = ar_grant_ok && i_hr_req;
  assign ar_data_grant = ar_grant_ok && !i_hr_req && i_rd_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      ar_valid_r <= 1'b0;
    end else if (ar_hdr_grant || ar_data_grant) begin
      ar_valid_r <= 1'b1;
    end else if (i_m_axi_harq_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hdr_grant) begin
      ar_beat_r <= i_hr_beat;
      ar_len_r <= i_hr_len;
    end else if (ar_data_grant) begin
      ar_beat_r <= beat_at(i_base[i_rd_slot], i_base_inc[i_rd_slot], i_rd_off);
      ar_len_r <= i_rd_len;
    end
  end

  assign o_m_axi_harq_arvalid = ar_valid_r;
  assign o_m_axi_harq_arid = '0;
  assign o_m_axi_harq_araddr = {ar_beat_r, 6'b0};
  assign o_m_axi_harq_arlen = AXI_LEN_W'(ar_len_r - 1'b1);
  assign o_m_axi_harq_arsize = AXI_SIZE_64B;
  assign o_m_axi_harq_arburst = AXI_BURST_INCR;
  assign o_m_axi_harq_arcache = 4'b0011;
  assign o_m_axi_harq_arprot = '0;

  assign o_hr_grant = ar_hdr_grant;
  assign o_rd_grant = ar_data_grant;

  // Route read data by the order of the read addresses
  logic rk_valid;
  logic [1:0] rk_out;
  logic rk_header;
  logic rk_slot;
  logic [$clog2(MAX_OUT+1)-1:0] rk_count;

  ym_fifo #(
    .WIDTH(2),
    .DEPTH(MAX_OUT)
  ) u_read_kind (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(ar_hdr_grant || ar_data_grant),
    .o_ready(rk_ready),
    .i_data({ar_hdr_grant, ar_hdr_grant ? i_hr_slot : i_rd_slot}),
    .o_valid(rk_valid),
    .i_ready(r_last_take),
    .o_data(rk_out),
    .o_count(rk_count)
  );

  assign {rk_header, rk_slot} = rk_out;
  assign o_m_axi_harq_rready = ready_en_r;
  assign r_take = i_m_axi_harq_rvalid && ready_en_r;
  assign r_last_take = r_take && i_m_axi_harq_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      rd_out_r <= '0;
    end else begin
      rd_out_r <= rd_out_r + OUT_W'(ar_hdr_grant || ar_data_grant) - OUT_W'(r_last_take);
    end
  end

  assign o_r_take = r_take;
  assign o_r_header = rk_header;
  assign o_r_slot = rk_slot;

  // AW arbitration; a burst of a slot whose UPDATING write failed is dropped
  logic aw_valid_r;
  logic [BADDR_W-1:0] aw_beat_r;
  logic [4:0] aw_len_r;
  logic [OUT_W-1:0] wr_out_r;
  logic aw_free;
  logic aw_grant_ok;
  logic aw_hdr_grant;
  logic aw_data_grant;
  logic aw_drop;
  logic bk_ready;

  assign aw_free = !aw_valid_r || i_m_axi_harq_awready;
  assign aw_grant_ok = aw_free && !i_srst_quiesce && (wr_out_r < OUT_W'(MAX_OUT)) && i_wq_ready
                       && bk_ready;
  assign aw_hdr_grant = aw_grant_ok && i_hw_req;
  assign aw_data_grant = aw_grant_ok && !i_hw_req && i_wd_req && (i_upd[i_wd_slot] == STEP_OK);
  assign aw_drop = !aw_hdr_grant && i_wd_req && (i_upd[i_wd_slot] == STEP_ERR) && i_wq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      aw_valid_r <= 1'b0;
    end else if (aw_hdr_grant || aw_data_grant) begin
      aw_valid_r <= 1'b1;
    end else if (i_m_axi_harq_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hdr_grant) begin
      aw_beat_r <= i_hw_beat;
      aw_len_r <= i_hw_len;
    end else if (aw_data_grant) begin
      aw_beat_r <= beat_at(i_base[i_wd_slot], i_base_inc[i_wd_slot], i_wd_off);
      aw_len_r <= i_wd_len;
    end
  end

  assign o_m_axi_harq_awvalid = aw_valid_r;
  assign o_m_axi_harq_awid = '0;
  assign o_m_axi_harq_awaddr = {aw_beat_r, 6'b0};
  assign o_m_axi_harq_awlen = AXI_LEN_W'(aw_len_r - 1'b1);
  assign o_m_axi_harq_awsize = AXI_SIZE_64B;
  assign o_m_axi_harq_awburst = AXI_BURST_INCR;
  assign o_m_axi_harq_awcache = 4'b0011;
  assign o_m_axi_harq_awprot = '0;

  assign o_hw_grant = aw_hdr_grant;
  assign o_wd_grant = aw_data_grant;
  assign o_wd_drop = aw_drop;

  assign o_wq_push = aw_hdr_grant || aw_data_grant || aw_drop;
  assign o_wq_header = aw_hdr_grant;
  assign o_wq_drop = aw_drop;
  assign o_wq_slot = aw_hdr_grant ? i_hw_slot : i_wd_slot;
  assign o_wq_len = aw_hdr_grant ? i_hw_len : i_wd_len;

  // Write responses come back in address order
  logic bk_valid;
  logic [2:0] bk_out;
  logic [1:0] bk_kind;
  logic bk_slot;
  logic [$clog2(MAX_OUT+1)-1:0] bk_count;
  logic b_take;

  ym_fifo #(
    .WIDTH(3),
    .DEPTH(MAX_OUT)
  ) u_resp_kind (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(aw_hdr_grant || aw_data_grant),
    .o_ready(bk_ready),
    .i_data({aw_hdr_grant ? ((i_hw_map || i_hw_commit) ? KIND_FINAL : KIND_UPD) : KIND_DATA,
             aw_hdr_grant ? i_hw_slot : i_wd_slot}),
    .o_valid(bk_valid),
    .i_ready(b_take),
    .o_data(bk_out),
    .o_count(bk_count)
  );

  assign {bk_kind, bk_slot} = bk_out;
  assign o_m_axi_harq_bready = ready_en_r;
  assign b_take = i_m_axi_harq_bvalid && ready_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + OUT_W'(aw_hdr_grant || aw_data_grant) - OUT_W'(b_take);
    end
  end

  assign o_b_take = b_take;
  assign o_b_kind = bk_kind;
  assign o_b_slot = bk_slot;
  assign o_b_err = (i_m_axi_harq_bresp != AXI_RESP_OKAY);

  assign o_axi_idle = (rd_out_r == '0) && (wr_out_r == '0);

`ifndef SYNTHESIS
  // Outstanding bursts per direction
  a_rd_out_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= OUT_W'(MAX_OUT));
  a_wr_out_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_out_r <= OUT_W'(MAX_OUT));
  a_rk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rk_count <= $bits(rk_count)'(MAX_OUT));
  a_bk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bk_count <= $bits(bk_count)'(MAX_OUT));

  // Data bursts only behind an answered UPDATING write
  a_no_data_before_upd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    aw_data_grant && !clr |-> i_upd[i_wd_slot] == STEP_OK);
  a_responses_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    (r_take && !clr |-> rk_valid) and (b_take && !clr |-> bk_valid));

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_arvalid && !i_m_axi_harq_arready && !clr |=>
      o_m_axi_harq_arvalid && $stable(
      o_m_axi_harq_araddr
  ) && $stable(
      o_m_axi_harq_arlen
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_m_axi_harq_awvalid && !i_m_axi_harq_awready && !clr |=>
      o_m_axi_harq_awvalid && $stable(
      o_m_axi_harq_awaddr
  ) && $stable(
      o_m_axi_harq_awlen
  ));
`endif

endmodule
