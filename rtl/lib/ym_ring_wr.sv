// Completion ring entry write

module ym_ring_wr
  import ym_pkg::*;
#(
  parameter int unsigned ENTRY_BYTES = 64,
  parameter int unsigned MAX_WRITES = 4,
  parameter int unsigned FLAG_W = 1,
  parameter bit CLEAR_ADDR = 1'b0,
  localparam int unsigned BEATS = ENTRY_BYTES / AXI_STRB_W,
  localparam int unsigned BEAT_CNT_W = $clog2(BEATS + 1),
  localparam int unsigned WRITE_CNT_W = $clog2(MAX_WRITES + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  // Ring registers
  input  logic [AXI_ADDR_W-1:0] i_base,
  input  logic [16:0] i_size,
  input  logic [15:0] i_cons,
  output logic [15:0] o_prod,

  // Entry at the head, taken in the issue cycle with its error flags
  input  logic i_entry_valid,
  input  logic i_fill_busy,
  output logic o_issue,
  input  logic [FLAG_W-1:0] i_flags,

  // Index after the issue index and writes awaiting their response
  output logic [15:0] o_next_index,
  output logic [WRITE_CNT_W-1:0] o_writes,

  // Beats of the issued entry, the last one marked
  input  logic i_beat_valid,
  input  logic [AXI_DATA_W-1:0] i_beat_data,
  input  logic i_beat_last,
  output logic [BEAT_CNT_W-1:0] o_beat_count,

  // Write channels toward the arbiter
  output logic o_awvalid,
  input  logic i_awready,
  output logic [AXI_ADDR_W-1:0] o_awaddr,
  output logic [AXI_LEN_W-1:0] o_awlen,
  output logic o_wvalid,
  input  logic i_wready,
  output logic [AXI_DATA_W-1:0] o_wdata,
  output logic [AXI_STRB_W-1:0] o_wstrb,
  output logic o_wlast,
  input  logic i_bvalid,
  output logic o_bready,
  input  logic [1:0] i_bresp,

  // Write response, with the flags of the entry it completes
  output logic o_done,
  output logic o_write_err,
  output logic [FLAG_W-1:0] o_flags,
  output logic o_idle
);

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ENTRY_LSB = $clog2(ENTRY_BYTES);
  localparam int unsigned HIGH_LSB = ENTRY_LSB + INDEX_W;
  localparam int unsigned HIGH_W = AXI_ADDR_W - HIGH_LSB;

  // Advance a ring index with wrap at the ring size
  function automatic logic [15:0] ring_next(input logic [15:0] index, input logic [16:0] size);
    if (17'(index) + 17'd1 >= size) return '0;
    return index + 16'd1;
  endfunction

  logic up_r;
  logic [15:0] prod_r;
  logic [15:0] iidx_r;
  logic [WRITE_CNT_W-1:0] writes_r;
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic issue;
  logic response;
  logic [15:0] iidx_next;
  logic [HIGH_W-1:0] base_high_inc_r;
  logic [INDEX_W:0] entry_low;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic flags_ready;
  logic flags_valid;
  logic w_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Issue when the ring has room and fewer than MAX_WRITES writes are unanswered
  assign iidx_next = ring_next(iidx_r, i_size);
  assign issue = up_r && i_entry_valid && !i_srst_quiesce && !awvalid_r && !i_fill_busy
              && (32'(writes_r) < MAX_WRITES) && (iidx_next != i_cons);
  assign o_issue = issue;
  assign o_next_index = iidx_next;
  assign o_writes = writes_r;
  assign response = i_bvalid && o_bready;

  // Increment the upper base bits a cycle ahead
  // The entry address takes these bits when the index add carries out of the low
  // bits, to keep a 64-bit carry chain out of the issue cycle. The sum lags the
  // base by one cycle, which is safe because the base changes only while the ring
  // is idle and two register writes are at least two cycles apart.
  always_ff @(posedge i_clk) begin
    base_high_inc_r <= i_base[AXI_ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  // Add the index to the low base bits and select the upper bits by the carry
  assign entry_low = {1'b0, i_base[HIGH_LSB-1:ENTRY_LSB]} + {1'b0, iidx_r};
  assign entry_addr = {
    entry_low[INDEX_W] ? base_high_inc_r : i_base[AXI_ADDR_W-1:HIGH_LSB],
    entry_low[INDEX_W-1:0],
    i_base[ENTRY_LSB-1:0]
  };

  // Issue addresses and count responses. The address is requested only once the last beat
  // of the entry is queued, so a granted burst never waits for its data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      prod_r <= '0;
      iidx_r <= '0;
      writes_r <= '0;
      awvalid_r <= 1'b0;
    end else begin
      if (issue) iidx_r <= iidx_next;

      if (i_beat_valid && i_beat_last) awvalid_r <= 1'b1;
      else if (i_awready) awvalid_r <= 1'b0;

      if (issue && !response) writes_r <= writes_r + 1'b1;
      else if (response && !issue) writes_r <= writes_r - 1'b1;

      if (response) prod_r <= ring_next(prod_r, i_size);
    end
  end

  // Load the entry address at issue. Only CLEAR_ADDR builds clear it, because the clear
  // joins the load enable and lengthens the issue path.
  always_ff @(posedge i_clk) begin
    if (CLEAR_ADDR && (!i_rst_n || i_srst_clear)) begin
      awaddr_r <= '0;
    end else if (issue) begin
      awaddr_r <= entry_addr;
    end
  end

  // Hold the flags of each issued entry until the producer index passes it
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
    .i_data(i_flags),
    .o_valid(flags_valid),
    .i_ready(response),
    .o_data(o_flags),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Queue the beats of one entry, in a plain register when it has one beat
  if (BEATS == 1) begin : g_w_reg
    logic wvalid_r;
    logic [AXI_DATA_W-1:0] wdata_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_srst_clear) begin
        wvalid_r <= 1'b0;
      end else if (i_beat_valid) begin
        wvalid_r <= 1'b1;
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_beat_valid) wdata_r <= i_beat_data;
    end

    assign w_ready = !wvalid_r;
    assign o_beat_count = BEAT_CNT_W'(wvalid_r);
    assign o_wvalid = wvalid_r;
    assign o_wdata = wdata_r;
    assign o_wlast = 1'b1;
  end else begin : g_w_fifo
    logic [AXI_DATA_W:0] w_fifo_out;

    ym_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(BEATS)
    ) u_w_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clr(i_srst_clear),
      .i_valid(i_beat_valid),
      .o_ready(w_ready),
      .i_data({i_beat_last, i_beat_data}),
      .o_valid(o_wvalid),
      .i_ready(i_wready),
      .o_data(w_fifo_out),
      .o_count(o_beat_count)
    );

    assign o_wdata = w_fifo_out[AXI_DATA_W-1:0];
    assign o_wlast = w_fifo_out[AXI_DATA_W];
  end

  assign o_wstrb = '1;
  assign o_awvalid = awvalid_r;
  assign o_awaddr = awaddr_r;
  assign o_awlen = AXI_LEN_W'(BEATS - 1);
  assign o_bready = up_r;
  assign o_prod = prod_r;

  // Report the response in the cycle the producer index advances
  assign o_done = response;
  assign o_write_err = response && (i_bresp != AXI_RESP_OKAY);

  // An entry whose address the arbiter has not taken when the soft reset starts is never
  // written, so its address and beats do not hold the quiesce phase
  assign o_idle = (!awvalid_r && !i_fill_busy && !o_wvalid && (writes_r == '0))
               || (i_srst_quiesce && awvalid_r && (writes_r == WRITE_CNT_W'(1)));

`ifndef SYNTHESIS
  logic [AXI_ADDR_W-1:0] full_addr;
  assign full_addr = i_base + AXI_ADDR_W'({iidx_r, ENTRY_LSB'(0)});

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid && !i_awready |=> $past(
      i_srst_clear
  ) || (o_awvalid && $stable(
      o_awaddr
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wvalid && !i_wready |=> $past(
      i_srst_clear
  ) || (o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  )));
  // The issue index runs ahead of the producer index by the unanswered writes
  logic [INDEX_W:0] index_sum;
  assign index_sum = 17'(prod_r) + 17'(writes_r);

  a_index_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    writes_r != '0 |-> 17'(iidx_r) == (index_sum >= i_size ? index_sum - i_size : index_sum));
  a_index_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_r == '0 |-> iidx_r == prod_r);
  a_entry_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> entry_addr == full_addr);
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> w_ready);
  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response |-> writes_r != '0 && flags_valid);
  a_flags_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> flags_ready);
  a_no_write_in_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_quiesce |=> writes_r <= $past(writes_r));
`endif

endmodule
