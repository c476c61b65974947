// Transport-block assembly and output

module ym_out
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
  input  logic [TIME_W-1:0] i_time,

  // Transport blocks in descriptor order
  input  logic i_tb_out_valid,
  output logic o_tb_out_ready,
  /* verilator lint_off UNUSEDSIGNAL */ // only the output fields of the record are used
  input  ym_tb_ctx_t i_tb_out,
  /* verilator lint_on UNUSEDSIGNAL */

  // Decoded blocks, one channel per core: the result, then the information columns
  input  logic [DEC_CORES-1:0] i_dec_res_valid,
  output logic [DEC_CORES-1:0] o_dec_res_ready,
  input  ym_cb_result_t i_dec_res [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_dec_col_valid,
  output logic [DEC_CORES-1:0] o_dec_col_ready,
  input  logic [Z_MAX-1:0] i_dec_col_data [DEC_CORES],
  input  logic [4:0] i_dec_col_index [DEC_CORES],
  input  logic [DEC_CORES-1:0] i_dec_col_last,

  // Dispatch order from the channel buffer
  input  logic i_order_push,
  input  logic [CORE_W-1:0] i_order_core,
  output logic o_order_full,

  // Per-block status and transport-block outcome
  output logic o_cb_status_valid,
  input  logic i_cb_status_ready,
  output ym_cb_status_t o_cb_status,
  output logic o_out_done_valid,
  input  logic i_out_done_ready,
  output ym_tb_done_t o_out_done,

  // Write request toward the host write arbiter
  output logic o_out_awvalid,
  input  logic i_out_awready,
  output logic [AXI_ADDR_W-1:0] o_out_awaddr,
  output logic [AXI_LEN_W-1:0] o_out_awlen,
  output logic o_out_wvalid,
  input  logic i_out_wready,
  output logic [AXI_DATA_W-1:0] o_out_wdata,
  output logic [AXI_STRB_W-1:0] o_out_wstrb,
  output logic o_out_wlast,
  input  logic i_out_bvalid,
  output logic o_out_bready,
  input  logic [1:0] i_out_bresp
);

  localparam int unsigned BADDR_W = AXI_ADDR_W - 6;
  localparam int unsigned BLK_BITS_W = KP_W;
  localparam int unsigned REC_W = TAG_W + BADDR_W + TBS_W + 1 + CB_IDX_W + KP_W + ZC_W + 1;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_START,
    OUT_BLOCK,
    OUT_COLUMNS,
    OUT_FLUSH
  } out_state_e;

  logic clr;
  assign clr = i_srst_clear;

  // Transport-block records, only the fields used here
  logic tb_valid;
  logic tb_fifo_ready;
  logic tb_pop;
  logic [1:0] tb_count;
  logic [REC_W-1:0] tb_in;
  logic [REC_W-1:0] tb_out;
  logic [TAG_W-1:0] tb_tag;
  logic [BADDR_W-1:0] tb_beat;
  logic [TBS_W-1:0] tb_tbs;
  logic tb_desc_err;
  logic [CB_IDX_W-1:0] tb_num_cb;
  logic [KP_W-1:0] tb_kprime;
  logic [ZC_W-1:0] tb_zc;
  logic tb_crc24;

  assign tb_in = {
    i_tb_out.job.tag,
    i_tb_out.job.out_addr[AXI_ADDR_W-1:6],
    i_tb_out.job.tbs,
    i_tb_out.desc_err,
    i_tb_out.num_cb,
    i_tb_out.kprime,
    i_tb_out.zc,
    i_tb_out.tb_crc24
  };

  ym_fifo #(
    .WIDTH(REC_W),
    .DEPTH(2)
  ) u_tb_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(i_tb_out_valid && i_rst_n),
    .o_ready(tb_fifo_ready),
    .i_data(tb_in),
    .o_valid(tb_valid),
    .i_ready(tb_pop),
    .o_data(tb_out),
    .o_count(tb_count)
  );

  assign {tb_tag, tb_beat, tb_tbs, tb_desc_err, tb_num_cb, tb_kprime, tb_zc, tb_crc24} = tb_out;
  assign o_tb_out_ready = tb_fifo_ready && i_rst_n;

  // Core at the head of the dispatch order
  logic dec_res_valid;
  logic dec_res_ready;
  ym_cb_result_t dec_res;
  logic dec_col_valid;
  logic dec_col_ready;
  logic [Z_MAX-1:0] dec_col_data;
  logic [4:0] dec_col_index;
  logic dec_col_last;

  ym_out_sel #(
    .Z_MAX(Z_MAX),
    .DEC_CORES(DEC_CORES)
  ) u_sel (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_order_push(i_order_push),
    .i_order_core(i_order_core),
    .o_order_full(o_order_full),
    .i_dec_res_valid(i_dec_res_valid),
    .o_dec_res_ready(o_dec_res_ready),
    .i_dec_res(i_dec_res),
    .i_dec_col_valid(i_dec_col_valid),
    .o_dec_col_ready(o_dec_col_ready),
    .i_dec_col_data(i_dec_col_data),
    .i_dec_col_index(i_dec_col_index),
    .i_dec_col_last(i_dec_col_last),
    .o_res_valid(dec_res_valid),
    .i_res_ready(dec_res_ready),
    .o_res(dec_res),
    .o_col_valid(dec_col_valid),
    .i_col_ready(dec_col_ready),
    .o_col_data(dec_col_data),
    .o_col_index(dec_col_index),
    .o_col_last(dec_col_last)
  );

  // Block walk
  out_state_e state_r;
  logic [ZC_W-1:0] zc_r;
  logic [BLK_BITS_W-1:0] blk_bits_r;
  logic [BLK_BITS_W-1:0] left_r;
  logic last_blk_r;
  logic [TAG_W-1:0] tag_r;
  logic [4:0] col_r;
  logic status_valid_r;
  ym_cb_status_t status_r;
  logic budget_en_r;
  logic [TIME_W-1:0] deadline_r;

  logic rec_ready;
  logic crc_sel_ready;
  logic pack_ready;
  logic start_take;
  logic res_take;
  logic col_take;
  logic flush_take;
  logic end_take;
  logic [TIME_W-1:0] overrun;
  logic late;
  logic [ZC_W-1:0] take_bits;
  logic [Z_MAX-1:0] lane_mask;
  logic [Z_MAX-1:0] col_bits;

  assign start_take = (state_r == OUT_START) && tb_valid && rec_ready
                      && (tb_desc_err || crc_sel_ready);
  assign tb_pop = start_take;
  assign res_take = (state_r == OUT_BLOCK) && dec_res_valid
                    && (!status_valid_r || i_cb_status_ready);
  assign dec_res_ready = res_take;
  assign col_take = (state_r == OUT_COLUMNS) && dec_col_valid && pack_ready;
  assign dec_col_ready = col_take;
  assign flush_take = (state_r == OUT_FLUSH) && pack_ready;
  assign end_take = col_take && dec_col_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      state_r <= OUT_IDLE;
      col_r <= '0;
    end else begin
      case (state_r)
        OUT_IDLE: if (tb_valid) state_r <= OUT_START;
        OUT_START: if (start_take) state_r <= tb_desc_err ? OUT_IDLE : OUT_BLOCK;
        OUT_BLOCK: begin
          if (res_take) begin
            col_r <= '0;
            state_r <= OUT_COLUMNS;
          end
        end
        OUT_COLUMNS: begin
          if (col_take) begin
            col_r <= col_r + 1'b1;
            if (dec_col_last) state_r <= last_blk_r ? OUT_FLUSH : OUT_BLOCK;
          end
        end
        OUT_FLUSH: if (flush_take) state_r <= OUT_IDLE;
        default: state_r <= OUT_IDLE;
      endcase
    end
  end

  // Bits each block contributes: all of K' for one block, else K' less its CRC24B
  always_ff @(posedge i_clk) begin
    if (start_take) begin
      zc_r <= tb_zc;
      tag_r <= tb_tag;
      blk_bits_r <= (tb_num_cb > CB_IDX_W'(1)) ? tb_kprime - KP_W'(24) : tb_kprime;
    end
    if (res_take) begin
      left_r <= blk_bits_r;
      last_blk_r <= dec_res.ctx.cb_last;
    end
    if (col_take) begin
      left_r <= left_r - BLK_BITS_W'(take_bits);
    end
  end

  // Keep the first take_bits lanes of the column
  assign take_bits = (left_r < BLK_BITS_W'(zc_r)) ? ZC_W'(left_r) : zc_r;
  always_comb begin
    for (int l = 0; l < Z_MAX; l++) lane_mask[l] = (ZC_W'(l) < take_bits);
  end
  assign col_bits = dec_col_data & lane_mask;

  // Judge the end time against the deadline by the signed difference
  assign overrun = i_time - deadline_r;
  assign late = budget_en_r && !overrun[TIME_W-1] && (overrun != '0);

  // Per-block status, taken with the result and released with its end time at the last column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      status_valid_r <= 1'b0;
    end else if (end_take) begin
      status_valid_r <= 1'b1;
    end else if (i_cb_status_ready) begin
      status_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_take) begin
      status_r.cb_idx <= dec_res.ctx.cb_idx;
      status_r.cb_last <= dec_res.ctx.cb_last;
      status_r.crc_ok <= dec_res.crc_ok;
      status_r.iters <= dec_res.iters;
      status_r.budget_stop <= dec_res.budget_stop;
      budget_en_r <= dec_res.ctx.budget_en;
      deadline_r <= dec_res.ctx.deadline;
    end
    if (end_take) begin
      status_r.end_time <= i_time;
      status_r.late <= late;
    end
  end

  assign o_cb_status_valid = status_valid_r;
  assign o_cb_status = status_r;

  // Gearbox
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_stream;
  logic beat_last;
  logic [AXI_DATA_W-1:0] beat_wire;

  ym_out_pack #(
    .Z_MAX(Z_MAX)
  ) u_pack (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(col_take || flush_take),
    .o_ready(pack_ready),
    .i_data(flush_take ? '0 : col_bits),
    .i_count(flush_take ? '0 : take_bits),
    .i_flush(flush_take),
    .o_valid(beat_valid),
    .i_ready(beat_ready),
    .o_beat(beat_stream),
    .o_last(beat_last)
  );

  // Byte n holds stream bits 8n to 8n+7, the first of them in the MSB
  always_comb begin
    for (int n = 0; n < AXI_STRB_W; n++) begin
      for (int k = 0; k < 8; k++) beat_wire[8*n+7-k] = beat_stream[8*n+k];
    end
  end

  // CRC type of each block in flight
  logic crc_sel_valid;
  logic crc_sel;
  logic [1:0] crc_sel_count;
  logic crc_valid;
  logic crc_ok;

  ym_fifo #(
    .WIDTH(1),
    .DEPTH(2)
  ) u_crc_sel (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_valid(start_take && !tb_desc_err),
    .o_ready(crc_sel_ready),
    .i_data(tb_crc24),
    .o_valid(crc_sel_valid),
    .i_ready(beat_valid && beat_ready && beat_last),
    .o_data(crc_sel),
    .o_count(crc_sel_count)
  );

  ym_crc_tb u_crc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(clr),
    .i_beat_valid(beat_valid && beat_ready),
    .i_beat(beat_stream),
    .i_last(beat_last),
    .i_crc24(crc_sel),
    .o_valid(crc_valid),
    .o_ok(crc_ok)
  );

  // Stage two full bursts and write out
  ym_wr_run #(
    .STAGE_DEPTH(2 * AXI_MAX_BURST),
    .BEATS_W(16),
    .HAS_CHECK(1'b1)
  ) u_wr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_quiesce(i_srst_quiesce),
    .i_clr(clr),
    .o_axi_idle(o_axi_idle),
    .i_rec_valid(start_take),
    .o_rec_ready(rec_ready),
    .i_rec_tag(tb_tag),
    .i_rec_beat(tb_beat),
    .i_rec_beats(16'((tb_tbs + TBS_W'(511)) >> 9)),
    .i_rec_tail(tb_tbs[8:3]),
    .i_rec_skip(tb_desc_err),
    .i_beat_valid(beat_valid),
    .o_beat_ready(beat_ready),
    .i_beat_data(beat_wire),
    .i_beat_last(beat_last),
    .i_check_valid(crc_valid),
    .i_check_ok(crc_ok),
    .o_awvalid(o_out_awvalid),
    .i_awready(i_out_awready),
    .o_awaddr(o_out_awaddr),
    .o_awlen(o_out_awlen),
    .o_wvalid(o_out_wvalid),
    .i_wready(i_out_wready),
    .o_wdata(o_out_wdata),
    .o_wstrb(o_out_wstrb),
    .o_wlast(o_out_wlast),
    .i_bvalid(i_out_bvalid),
    .o_bready(o_out_bready),
    .i_bresp(i_out_bresp),
    .o_done_valid(o_out_done_valid),
    .i_done_ready(i_out_done_ready),
    .o_done(o_out_done)
  );

`ifndef SYNTHESIS
  a_col_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    col_take && !clr |-> dec_col_index == col_r);
  a_col_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    col_take && dec_col_last && !clr
      |-> (col_r == 5'(BG1_INFO_COLS - 1)) || (col_r == 5'(BG2_INFO_COLS - 1)));
  a_block_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    res_take && !clr |-> dec_res.ctx.tag == tag_r);
  a_crc_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    beat_valid && beat_ready && !clr |-> crc_sel_valid);
  a_status_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) end_take |-> !status_valid_r);
  a_status_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_cb_status_valid && !i_cb_status_ready && !clr |=> o_cb_status_valid && $stable(
      o_cb_status
  ));
  a_tb_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tb_count <= 2'd2 && crc_sel_count <= 2'd2);
  a_zc_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    start_take && !tb_desc_err && !clr |-> 32'(tb_zc) <= Z_MAX);
`endif

endmodule
