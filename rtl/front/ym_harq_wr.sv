// HARQ write buffer, burst builder and write data

module ym_harq_wr
  import ym_pkg::*;
#(
  parameter int unsigned WB_DEPTH = 64,
  parameter int unsigned AWQ_DEPTH = 8,
  parameter int unsigned WQ_DEPTH = 16,
  parameter int unsigned MAP_RAM_DEPTH = 128
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Beats from the packer
  input  logic i_beat_valid,
  output logic o_beat_ready,
  input  logic [AXI_DATA_W-1:0] i_beat_data,
  input  logic [15:0] i_beat_off,
  input  logic [3:0] i_beat_lo,
  input  logic i_beat_run_end,
  input  logic i_beat_slot,
  input  logic i_beat_marker,

  // Bookkeeping toward the control
  output logic o_burst_closed,
  output logic o_burst_slot,
  output logic o_tb_end,
  output logic o_tb_end_slot,

  // Closed data bursts waiting for their address
  output logic o_aw_req,
  output logic [15:0] o_aw_off,
  output logic [4:0] o_aw_len,
  output logic o_aw_slot,
  input  logic i_aw_take,

  // Write-data order, one entry per granted or dropped burst
  input  logic i_wq_push,
  input  logic i_wq_header,
  input  logic i_wq_drop,
  input  logic i_wq_final,
  input  logic i_wq_slot,
  input  logic [5:0] i_wq_first,
  input  logic [4:0] i_wq_len,
  output logic o_wq_ready,

  // Header beat 0 of each slot, state field clear
  input  logic [AXI_DATA_W-1:0] i_hdr_beat0 [2],

  // New-map RAM read port
  output logic o_nm_re,
  output logic [$clog2(MAP_RAM_DEPTH)-1:0] o_nm_raddr,
  input  logic [4*CB_COLS-1:0] i_nm_rdata,

  // Write data channel
  output logic o_w_valid,
  input  logic i_w_ready,
  output logic [AXI_DATA_W-1:0] o_w_data,
  output logic o_w_last
);

  localparam int unsigned WB_AW = $clog2(WB_DEPTH);
  localparam int unsigned WB_CNT_W = $clog2(WB_DEPTH + 1);
  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);
  localparam int unsigned AWQ_W = 16 + 5 + 1;
  localparam int unsigned WQ_W = 1 + 1 + 1 + 1 + 6 + 5;
  localparam int unsigned OUT_DEPTH = 4;

  // Burst builder
  logic open_r;
  logic [15:0] start_r;
  logic [4:0] len_r;
  logic [WB_AW-1:0] wb_wptr_r;
  logic [WB_CNT_W-1:0] wb_count_r;
  logic awq_in_ready;
  logic [$clog2(AWQ_DEPTH+1)-1:0] awq_count;
  logic beat_take;
  logic data_take;
  logic close;
  logic [4:0] len_next;
  logic [15:0] start_next;
  logic [WB_CNT_W-1:0] wb_freed;

  assign o_beat_ready = i_beat_marker ? 1'b1
                        : ((wb_count_r != WB_CNT_W'(WB_DEPTH)) && awq_in_ready);
  assign beat_take = i_beat_valid && o_beat_ready;
  assign data_take = beat_take && !i_beat_marker;
  assign len_next = len_r + 1'b1;
  assign start_next = open_r ? start_r : i_beat_off;

  // Close at each 16-beat address boundary and at the end of a run of columns
  assign close = (i_beat_lo == 4'hF) || i_beat_run_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      open_r <= 1'b0;
      len_r <= '0;
      wb_wptr_r <= '0;
    end else if (data_take) begin
      wb_wptr_r <= wb_wptr_r + 1'b1;
      open_r <= !close;
      len_r <= close ? '0 : len_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_take) start_r <= start_next;
  end

  assign o_burst_closed = data_take && close;
  assign o_burst_slot = i_beat_slot;
  assign o_tb_end = beat_take && i_beat_marker;
  assign o_tb_end_slot = i_beat_slot;

  logic awq_valid;
  logic [AWQ_W-1:0] awq_out;

  ym_fifo #(
    .WIDTH(AWQ_W),
    .DEPTH(AWQ_DEPTH)
  ) u_aw_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(data_take && close),
    .o_ready(awq_in_ready),
    .i_data({start_next, len_next, i_beat_slot}),
    .o_valid(awq_valid),
    .i_ready(i_aw_take),
    .o_data(awq_out),
    .o_count(awq_count)
  );

  assign o_aw_req = awq_valid;
  assign {o_aw_off, o_aw_len, o_aw_slot} = awq_out;

  // Write-data order
  logic wq_valid;
  logic wq_pop;
  logic [WQ_W-1:0] wq_out;
  logic wq_header;
  logic wq_drop;
  logic wq_final;
  logic wq_slot;
  logic [5:0] wq_first;
  logic [4:0] wq_len;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  ym_fifo #(
    .WIDTH(WQ_W),
    .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(i_wq_push),
    .o_ready(o_wq_ready),
    .i_data({i_wq_header, i_wq_drop, i_wq_final, i_wq_slot, i_wq_first, i_wq_len}),
    .o_valid(wq_valid),
    .i_ready(wq_pop),
    .o_data(wq_out),
    .o_count(wq_count)
  );

  assign {wq_header, wq_drop, wq_final, wq_slot, wq_first, wq_len} = wq_out;

  // Read beats from the write buffer or the header sources
  logic [4:0] beat_r;
  logic [WB_AW-1:0] wb_rptr_r;
  logic rd_inflight_r;
  logic rd_last_r;
  logic [1:0] rd_src_r;
  logic rd_final_r;
  logic rd_slot_r;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_ready;
  logic room;
  logic step;
  logic beat_last;
  logic [5:0] hdr_index;
  logic [AXI_DATA_W-1:0] wb_rdata;
  logic [AXI_DATA_W-1:0] rd_data;

  localparam logic [1:0] SRC_WB = 2'd0;
  localparam logic [1:0] SRC_MAP = 2'd1;
  localparam logic [1:0] SRC_BEAT0 = 2'd2;

  assign room = (32'(out_count) + 32'(rd_inflight_r)) < OUT_DEPTH;
  assign step = wq_valid && (wq_drop || room);
  assign beat_last = (beat_r == wq_len - 1'b1);
  assign wq_pop = step && (wq_drop || beat_last);
  assign hdr_index = wq_first + 6'(beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      beat_r <= '0;
      wb_rptr_r <= '0;
      rd_inflight_r <= 1'b0;
    end else begin
      rd_inflight_r <= step && !wq_drop;
      if (step) begin
        if (wq_drop) begin
          wb_rptr_r <= wb_rptr_r + WB_AW'(wq_len);
        end else begin
          beat_r <= beat_last ? '0 : beat_r + 1'b1;
          if (!wq_header) wb_rptr_r <= wb_rptr_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step && !wq_drop) begin
      rd_last_r <= beat_last;
      rd_final_r <= wq_final;
      rd_slot_r <= wq_slot;
      if (!wq_header) rd_src_r <= SRC_WB;
      else if (hdr_index == '0) rd_src_r <= SRC_BEAT0;
      else rd_src_r <= SRC_MAP;
    end
  end

  assign o_nm_re = step && !wq_drop && wq_header && (hdr_index != '0);
  assign o_nm_raddr = MAP_AW'({wq_slot, hdr_index - 1'b1});

  // Buffer occupancy
  assign wb_freed = (step && wq_drop) ? WB_CNT_W'(wq_len)
                    : WB_CNT_W'(step && !wq_header);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      wb_count_r <= '0;
    end else begin
      wb_count_r <= wb_count_r + WB_CNT_W'(data_take) - wb_freed;
    end
  end

  ym_ram_1r1w #(
    .WIDTH(AXI_DATA_W),
    .DEPTH(WB_DEPTH)
  ) u_wb (
    .i_clk(i_clk),
    .i_we(data_take),
    .i_waddr(wb_wptr_r),
    .i_wdata(i_beat_data),
    .i_re(step && !wq_drop && !wq_header),
    .i_raddr(wb_rptr_r),
    .o_rdata(wb_rdata)
  );

  // Assemble header beats: four 128-bit map fields per beat
  always_comb begin
    rd_data = wb_rdata;
    if (rd_src_r == SRC_BEAT0) begin
      rd_data = i_hdr_beat0[rd_slot_r];
      rd_data[1:0] = rd_final_r ? HARQ_VALID : HARQ_UPDATING;
    end else if (rd_src_r == SRC_MAP) begin
      rd_data = '0;
      for (int j = 0; j < 4; j++) begin
        rd_data[j*128+:CB_COLS] = i_nm_rdata[j*CB_COLS+:CB_COLS];
      end
    end
  end

  logic [AXI_DATA_W:0] out_data;

  ym_fifo #(
    .WIDTH(AXI_DATA_W + 1),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(rd_inflight_r),
    .o_ready(out_ready),
    .i_data({rd_last_r, rd_data}),
    .o_valid(o_w_valid),
    .i_ready(i_w_ready),
    .o_data(out_data),
    .o_count(out_count)
  );

  assign {o_w_last, o_w_data} = out_data;

`ifndef SYNTHESIS
  a_wb_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    !i_clr |-> wb_count_r <= WB_CNT_W'(WB_DEPTH));
  a_wb_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    step && !wq_header && !i_clr
      |-> (wq_drop ? (wb_count_r >= WB_CNT_W'(wq_len)) : (wb_count_r != '0)));
  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) rd_inflight_r && !i_clr |-> out_ready);
  a_burst_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    data_take && open_r && !i_clr |-> i_beat_off == start_r + 16'(len_r));
  a_marker_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    beat_take && i_beat_marker && !i_clr |-> !open_r);
  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    data_take && close && !i_clr |-> (len_next <= 5'd16));
  a_awq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awq_count <= $bits(awq_count)'(AWQ_DEPTH));
  a_wq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= $bits(wq_count)'(WQ_DEPTH));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    o_w_valid && !i_w_ready && !i_clr |=> o_w_valid && $stable(
      o_w_data
  ) && $stable(
      o_w_last
  ));
`endif

endmodule
