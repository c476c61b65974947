// Encode completion write

module ym_enc_cmpl
  import ym_pkg::*;
#(
  parameter int unsigned TB_DEPTH = 8,
  parameter int unsigned MAX_WRITES = 4,
  localparam int unsigned TB_CNT_W = $clog2(TB_DEPTH + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  input  logic i_info_valid,
  output logic o_info_ready,
  input  logic [TAG_W-1:0] i_info_tag,
  input  logic [63:0] i_info_cookie,
  input  logic [CB_IDX_W-1:0] i_info_num_cb,
  input  logic i_info_desc_err,

  input  logic i_in_done_valid,
  output logic o_in_done_ready,
  input  ym_tb_done_t i_in_done,
  input  logic i_out_done_valid,
  output logic o_out_done_ready,
  input  ym_tb_done_t i_out_done,

  input  logic [AXI_ADDR_W-1:0] i_cmpl_base,
  input  logic [16:0] i_cmpl_size,
  input  logic [15:0] i_cmpl_cons,
  output logic [15:0] o_cmpl_prod,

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

  output logic o_done_event,
  output logic o_write_err_event,
  output logic o_desc_err_event,
  output logic o_read_err_event,
  output logic o_out_err_event,
  output logic o_idle,
  output logic [TB_CNT_W-1:0] o_tb_count
);

  localparam int unsigned WRITE_CNT_W = $clog2(MAX_WRITES + 1);
  localparam int unsigned FLAG_W = 3;
  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ENTRY_LSB = $clog2(ENC_CMPL_BYTES);
  localparam int unsigned HIGH_LSB = ENTRY_LSB + INDEX_W;
  localparam int unsigned HIGH_W = AXI_ADDR_W - HIGH_LSB;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [63:0] cookie;
    logic [CB_IDX_W-1:0] num_cb;
    logic desc_err;
  } info_t;

  // Advance a ring index with wrap at the ring size
  function automatic logic [15:0] ring_next(input logic [15:0] index, input logic [16:0] size);
    if (17'(index) + 17'd1 >= size) return '0;
    return index + 16'd1;
  endfunction

  logic up_r;

  info_t info_in;
  info_t info;
  logic info_valid;
  logic info_pop;
  logic [TB_CNT_W-1:0] info_count;

  /* verilator lint_off UNUSEDSIGNAL */
  // The encode reports carry no CRC verdict
  ym_tb_done_t in_done;
  ym_tb_done_t out_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_valid;
  logic out_valid;
  logic in_fifo_ready;
  logic out_fifo_ready;
  logic done_pop;

  logic [15:0] prod_r;
  logic [15:0] iidx_r;
  logic [WRITE_CNT_W-1:0] writes_r;
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic head_ready;
  logic issue;
  logic response;
  logic [15:0] iidx_next;
  logic [HIGH_W-1:0] base_high_inc_r;
  logic [INDEX_W:0] entry_low;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic [7:0] status;
  logic [AXI_DATA_W-1:0] entry;

  logic [FLAG_W-1:0] issued_flags;
  logic [FLAG_W-1:0] posted_flags;
  logic flags_ready;
  logic flags_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Queue the transport blocks in flight
  assign info_in.tag = i_info_tag;
  assign info_in.cookie = i_info_cookie;
  assign info_in.num_cb = i_info_desc_err ? '0 : i_info_num_cb;
  assign info_in.desc_err = i_info_desc_err;

  ym_fifo #(
    .WIDTH($bits(info_t)),
    .DEPTH(TB_DEPTH)
  ) u_info_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_info_valid),
    .o_ready(o_info_ready),
    .i_data(info_in),
    .o_valid(info_valid),
    .i_ready(info_pop),
    .o_data(info),
    .o_count(info_count)
  );

  // Queue the reports of legal jobs. The info queue bounds both, because a job enters the
  // pipeline only together with its info entry.
  /* verilator lint_off PINCONNECTEMPTY */
  ym_fifo #(
    .WIDTH($bits(ym_tb_done_t)),
    .DEPTH(TB_DEPTH)
  ) u_in_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_in_done_valid && up_r),
    .o_ready(in_fifo_ready),
    .i_data(i_in_done),
    .o_valid(in_valid),
    .i_ready(done_pop),
    .o_data(in_done),
    .o_count()
  );

  ym_fifo #(
    .WIDTH($bits(ym_tb_done_t)),
    .DEPTH(TB_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_out_done_valid && up_r),
    .o_ready(out_fifo_ready),
    .i_data(i_out_done),
    .o_valid(out_valid),
    .i_ready(done_pop),
    .o_data(out_done),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_in_done_ready = up_r && in_fifo_ready;
  assign o_out_done_ready = up_r && out_fifo_ready;

  // Decide whether the head transport block can be written
  assign iidx_next = ring_next(iidx_r, i_cmpl_size);
  assign head_ready = info_valid && (info.desc_err || (in_valid && out_valid));
  assign issue = up_r && head_ready && !i_srst_quiesce && !awvalid_r && !wvalid_r
              && (32'(writes_r) < MAX_WRITES) && (iidx_next != i_cmpl_cons);
  assign info_pop = issue;
  assign done_pop = issue && !info.desc_err;
  assign response = i_cmpl_bvalid && o_cmpl_bready;

  // Increment the upper base bits a cycle ahead
  // The entry address takes these bits when the index add carries out of the low
  // bits, to keep a 64-bit carry chain out of the issue cycle. The sum lags the
  // base by one cycle, which is safe because the base changes only while the ring
  // is idle and two register writes are at least two cycles apart.
  always_ff @(posedge i_clk) begin
    base_high_inc_r <= i_cmpl_base[AXI_ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  // Add the index to the low base bits and select the upper bits by the carry
  assign entry_low = {1'b0, i_cmpl_base[HIGH_LSB-1:ENTRY_LSB]} + {1'b0, iidx_r};
  assign entry_addr = {
    entry_low[INDEX_W] ? base_high_inc_r : i_cmpl_base[AXI_ADDR_W-1:HIGH_LSB],
    entry_low[INDEX_W-1:0],
    i_cmpl_base[ENTRY_LSB-1:0]
  };

  // Form the entry
  always_comb begin
    status = '0;
    status[ECST_DESC_ERR] = info.desc_err;
    status[ECST_READ_ERR] = !info.desc_err && in_done.err;
    status[ECST_OUT_ERR] = !info.desc_err && out_done.err;
    entry = '0;
    entry[15:0] = info.tag;
    entry[8*ENC_CMPL_STATUS_BYTE+:8] = status;
    entry[8*ENC_CMPL_NUM_CB_BYTE+:16] = 16'(info.num_cb);
    entry[8*ENC_CMPL_COOKIE_BYTE+:64] = info.cookie;
  end

  // Hand each entry to the arbiter as one beat and count the responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      prod_r <= '0;
      iidx_r <= '0;
      writes_r <= '0;
      awvalid_r <= 1'b0;
      wvalid_r <= 1'b0;
    end else begin
      if (issue) iidx_r <= iidx_next;

      if (issue) awvalid_r <= 1'b1;
      else if (i_cmpl_awready) awvalid_r <= 1'b0;

      if (issue) wvalid_r <= 1'b1;
      else if (i_cmpl_wready) wvalid_r <= 1'b0;

      if (issue && !response) writes_r <= writes_r + 1'b1;
      else if (response && !issue) writes_r <= writes_r - 1'b1;

      if (response) prod_r <= ring_next(prod_r, i_cmpl_size);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      awaddr_r <= entry_addr;
      wdata_r <= entry;
    end
  end

  // Hold the error flags of each issued entry until ENC_CMPL_PROD passes it
  assign issued_flags = {status[ECST_OUT_ERR], status[ECST_READ_ERR], status[ECST_DESC_ERR]};

  /* verilator lint_off PINCONNECTEMPTY */
  // The write count already bounds this queue, so its occupancy is not needed
  ym_fifo #(
    .WIDTH(FLAG_W),
    .DEPTH(MAX_WRITES)
  ) u_flags_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(issue),
    .o_ready(flags_ready),
    .i_data(issued_flags),
    .o_valid(flags_valid),
    .i_ready(response),
    .o_data(posted_flags),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_cmpl_awvalid = awvalid_r;
  assign o_cmpl_awaddr = awaddr_r;
  assign o_cmpl_awlen = '0;
  assign o_cmpl_wvalid = wvalid_r;
  assign o_cmpl_wdata = wdata_r;
  assign o_cmpl_wstrb = '1;
  assign o_cmpl_wlast = 1'b1;
  assign o_cmpl_bready = up_r;
  assign o_cmpl_prod = prod_r;

  // Report events in the cycle ENC_CMPL_PROD advances
  assign o_done_event = response;
  assign o_write_err_event = response && (i_cmpl_bresp != AXI_RESP_OKAY);
  assign o_desc_err_event = response && posted_flags[0];
  assign o_read_err_event = response && posted_flags[1];
  assign o_out_err_event = response && posted_flags[2];

  // An entry whose address the arbiter has not taken when the soft reset starts is never
  // written, so it does not hold the quiesce phase
  assign o_idle = (!awvalid_r && !wvalid_r && (writes_r == '0))
               || (i_srst_quiesce && awvalid_r && (writes_r == WRITE_CNT_W'(1)));
  assign o_tb_count = info_count;

`ifndef SYNTHESIS
  logic [AXI_ADDR_W-1:0] full_addr;
  assign full_addr = i_cmpl_base + AXI_ADDR_W'({iidx_r, ENTRY_LSB'(0)});

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmpl_awvalid && !i_cmpl_awready |=> $past(
      i_srst_clear
  ) || (o_cmpl_awvalid && $stable(
      o_cmpl_awaddr
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmpl_wvalid && !i_cmpl_wready |=> $past(
      i_srst_clear
  ) || (o_cmpl_wvalid && $stable(
      o_cmpl_wdata
  )));
  a_ring_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> iidx_next != i_cmpl_cons);
  a_entry_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> entry_addr == full_addr);
  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response |-> writes_r != '0 && flags_valid);
  a_flags_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> flags_ready);
  a_reports_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_in_done_valid |-> in_fifo_ready) and (i_out_done_valid |-> out_fifo_ready));
  a_tags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pop |-> in_done.tag == info.tag && out_done.tag == info.tag);
  a_no_write_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !i_srst_quiesce);
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> !o_cmpl_awvalid && !o_cmpl_wvalid && !o_cmpl_bready
      && !o_in_done_ready && !o_out_done_ready);
`endif

endmodule
