// Rate recovery into the soft buffer

module ym_rrec
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Code-block contexts
  input  logic i_cb_rrec_valid,
  output logic o_cb_rrec_ready,
  input  ym_cb_ctx_t i_cb_rrec,

  // Row segments
  input  logic i_seg_valid,
  output logic o_seg_ready,
  input  ym_seg_t i_seg,

  // Drain
  output logic o_drain_blk_valid,
  input  logic i_drain_blk_ready,
  output ym_blk_t o_drain_blk,
  output logic o_drain_word_valid,
  input  logic i_drain_word_ready,
  output ym_word_t o_drain_word
);

  localparam int unsigned LANES = WORD_POS;
  localparam int unsigned NCB_MAX = CB_COLS * Z_MAX;
  localparam int unsigned NWORDS = (NCB_MAX + LANES - 1) / LANES;
  localparam int unsigned BANK_DEPTH = (NWORDS + 1) / 2;
  localparam int unsigned BADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned SETUP_CYCLES = 7;
  localparam int unsigned RANGES = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_FILL,
    ST_DRAIN,
    ST_CLEAR
  } state_t;

  state_t state_r;
  logic [2:0] setup_cnt_r;

  // Context queue
  logic ctx_valid;
  logic ctx_pop;
  ym_cb_ctx_t ctx;

  // Block geometry: filler range, non-filler length and start index
  logic [NCB_W-1:0] geom_fs;
  logic [NCB_W-1:0] geom_nf;
  logic [NCB_W-1:0] geom_len;
  logic [NCB_W-1:0] geom_v0;
  logic geom_fs_is_len;
  logic kernel_final_r;
  logic [POS_W-1:0] va_lo_r;
  logic [POS_W-1:0] va_hi_r;
  logic [POS_W-1:0] vb_hi_r;
  logic vb_valid_r;
  logic [RANGES-1:0] range_valid_r;
  logic [POS_W-1:0] range_lo_r [RANGES];
  logic [POS_W-1:0] range_hi_r [RANGES];

  // Kernel end and the kernel indices this transmission writes
  logic [POS_W-1:0] kernel_raw_r;
  logic [NCB_W-1:0] kernel_pos_r;
  logic [NCB_W-1:0] kernel_end_r;
  logic [NCB_W-1:0] kernel_count_r;
  logic kernel_ready_r;

  // Segment input
  logic head_valid;
  logic head_ready;
  ym_seg_t head;

  // Runs between the walker and the read-modify-write
  logic run_valid;
  logic [NCB_W-1:0] run_p;
  logic [6:0] run_len;
  logic [5:0] run_lane;
  logic [WORD_W-1:0] run_data;
  logic run_kernel_last;
  logic last_taken;
  logic walk_busy;
  logic rmw_busy;
  logic kernel_written;

  // Soft-buffer reads of the drain
  logic [1:0] bank_busy;
  logic [1:0] drain_re;
  logic [BADDR_W-1:0] drain_raddr [2];
  logic [WORD_W-1:0] soft_rdata [2];
  logic [NWORDS-1:0] word_valid;

  // Column map and drain
  logic map_start;
  logic map_done;
  logic [CB_COLS-1:0] rx_map;
  logic blk_valid_r;
  logic blk_sent_r;
  logic drain_started_r;
  logic drained_r;
  logic fill_done;
  logic fill_end;
  logic drain_go;
  logic drain_done;
  logic [CB_COLS-1:0] drain_map;
  logic [CB_COLS-1:0] kernel_map;
  logic [COL_W-1:0] ext_base;

  ym_fifo #(
    .WIDTH($bits(ym_cb_ctx_t)),
    .DEPTH(2)
  ) u_ctx_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_cb_rrec_valid),
    .o_ready(o_cb_rrec_ready),
    .i_data(i_cb_rrec),
    .o_valid(ctx_valid),
    .i_ready(ctx_pop),
    .o_data(ctx),
    /* verilator lint_off PINCONNECTEMPTY */
    // The block sequencer only looks at the head
    .o_count()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  ym_skid #(
    .WIDTH($bits(ym_seg_t))
  ) u_seg_skid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(i_seg_valid),
    .o_ready(o_seg_ready),
    .i_data(i_seg),
    .o_valid(head_valid),
    .i_ready(head_ready),
    .o_data(head)
  );

  // Block sequencer
  assign fill_done = last_taken && !walk_busy && !rmw_busy;
  assign fill_end = (state_r == ST_FILL) && fill_done && map_done && blk_sent_r;
  assign map_start = (state_r == ST_SETUP) && (setup_cnt_r == 3'(SETUP_CYCLES - 1));
  assign ctx_pop = (state_r == ST_CLEAR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      state_r <= ST_IDLE;
      setup_cnt_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          setup_cnt_r <= '0;
          if (ctx_valid) state_r <= ST_SETUP;
        end
        ST_SETUP: begin
          setup_cnt_r <= setup_cnt_r + 1'b1;
          if (map_start) state_r <= ST_FILL;
        end
        ST_FILL: if (fill_end) state_r <= ST_DRAIN;
        ST_DRAIN: if (drained_r || drain_done) state_r <= ST_CLEAR;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Derive the block geometry over the setup cycles
  ym_rm_geom u_geom (
    .i_clk(i_clk),
    .i_bg2(ctx.bg2),
    .i_zc(ctx.zc),
    .i_kprime(ctx.kprime),
    .i_ncb(ctx.ncb),
    .i_k0(ctx.k0),
    .o_fs(geom_fs),
    .o_nf(geom_nf),
    .o_len(geom_len),
    .o_v0(geom_v0),
    .o_fs_is_len(geom_fs_is_len)
  );

  // Derive the kernel end and the received ranges
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] v_end_all;
    logic [POS_W-1:0] range_a [2];
    logic [POS_W-1:0] range_b [2];
    logic [1:0] range_ok;

    kernel_final_r <= (ctx.k0 == '0) && (ctx.e <= E_W'(geom_len));

    // Virtual index of the kernel end; the fillers all lie below it
    kernel_raw_r <= ctx.bg2 ? POS_W'({ctx.zc, 3'b0}) + POS_W'({ctx.zc, 2'b0}) :
                              POS_W'({ctx.zc, 4'b0}) + POS_W'({ctx.zc, 3'b0});
    kernel_pos_r <= (kernel_raw_r < POS_W'(ctx.ncb)) ? NCB_W'(kernel_raw_r) : ctx.ncb;
    kernel_end_r <= kernel_pos_r - geom_nf;
    kernel_count_r <= (ctx.e < E_W'(kernel_end_r)) ? NCB_W'(ctx.e) : kernel_end_r;

    // Received virtual ranges: [v0, v0 + E) modulo the non-filler length
    v_end_all = POS_W'(geom_v0) + POS_W'(ctx.e);
    if (ctx.e >= E_W'(geom_len)) begin
      va_lo_r <= '0;
      va_hi_r <= POS_W'(geom_len);
      vb_valid_r <= 1'b0;
      vb_hi_r <= '0;
    end else if (v_end_all <= POS_W'(geom_len)) begin
      va_lo_r <= POS_W'(geom_v0);
      va_hi_r <= v_end_all;
      vb_valid_r <= 1'b0;
      vb_hi_r <= '0;
    end else begin
      va_lo_r <= POS_W'(geom_v0);
      va_hi_r <= POS_W'(geom_len);
      vb_valid_r <= 1'b1;
      vb_hi_r <= v_end_all - POS_W'(geom_len);
    end

    // Map each virtual range to the positions below and above the fillers
    range_a[0] = va_lo_r;
    range_b[0] = va_hi_r;
    range_a[1] = '0;
    range_b[1] = vb_hi_r;
    range_ok = {vb_valid_r, va_hi_r > va_lo_r};
    for (int k = 0; k < 2; k++) begin
      range_valid_r[2*k] <= range_ok[k] && (range_a[k] < POS_W'(geom_fs));
      range_lo_r[2*k] <= range_a[k];
      range_hi_r[2*k] <= (range_b[k] < POS_W'(geom_fs)) ? range_b[k] : POS_W'(geom_fs);
      range_valid_r[2*k+1] <= range_ok[k] && (range_b[k] > POS_W'(geom_fs));
      range_lo_r[2*k+1] <= ((range_a[k] > POS_W'(geom_fs)) ? range_a[k] : POS_W'(geom_fs)) +
                           POS_W'(geom_nf);
      range_hi_r[2*k+1] <= range_b[k] + POS_W'(geom_nf);
    end
  end

  ym_rrec_colmap #(
    .RANGES(RANGES)
  ) u_colmap (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(map_start),
    .i_zc(ctx.zc),
    .i_num_cols(ctx.bg2 ? COL_W'(BG2_COLS - 2) : COL_W'(BG1_COLS - 2)),
    .i_range_valid(range_valid_r),
    .i_range_lo(range_lo_r),
    .i_range_hi(range_hi_r),
    .o_done(map_done),
    .o_map(rx_map)
  );

  // Block header, sent once the map is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      blk_valid_r <= 1'b0;
      blk_sent_r <= 1'b0;
    end else begin
      if (map_start) blk_sent_r <= 1'b0;
      if (state_r == ST_FILL && map_done && !blk_valid_r && !blk_sent_r) blk_valid_r <= 1'b1;
      if (blk_valid_r && i_drain_blk_ready) begin
        blk_valid_r <= 1'b0;
        blk_sent_r <= 1'b1;
      end
    end
  end

  assign o_drain_blk_valid = blk_valid_r;
  assign o_drain_blk.ctx = ctx;
  assign o_drain_blk.rx_map = rx_map;
  assign o_drain_blk.kernel_final = kernel_final_r;

  // Walk the segments into runs
  ym_rrec_walk u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(map_start),
    .i_fill(state_r == ST_FILL),
    .i_empty(ctx.e == '0),
    .i_fs(geom_fs),
    .i_nf(geom_nf),
    .i_len(geom_len),
    .i_v0(geom_v0),
    .i_fs_is_len(geom_fs_is_len),
    .i_kernel_final(kernel_final_r),
    .i_kernel_end(kernel_end_r),
    .i_kernel_count(kernel_count_r),
    .i_seg_valid(head_valid),
    .o_seg_ready(head_ready),
    .i_seg_llr(head.llr),
    .i_seg_count(head.count),
    .i_seg_e_index(head.e_index),
    .i_seg_last(head.cb_last_seg),
    .o_run_valid(run_valid),
    .o_run_p(run_p),
    .o_run_len(run_len),
    .o_run_lane(run_lane),
    .o_run_data(run_data),
    .o_run_kernel_last(run_kernel_last),
    .o_last_taken(last_taken),
    .o_busy(walk_busy)
  );

  // Accumulate the runs into the soft buffer
  ym_rrec_rmw #(
    .NWORDS(NWORDS),
    .BANK_DEPTH(BANK_DEPTH)
  ) u_rmw (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_invalidate(state_r == ST_CLEAR),
    .i_run_valid(run_valid),
    .i_run_p(run_p),
    .i_run_len(run_len),
    .i_run_lane(run_lane),
    .i_run_data(run_data),
    .i_run_kernel_last(run_kernel_last),
    .o_busy(rmw_busy),
    .o_kernel_written(kernel_written),
    .o_bank_busy(bank_busy),
    .i_drain_re(drain_re),
    .i_drain_raddr(drain_raddr),
    .o_rdata(soft_rdata),
    .o_word_valid(word_valid)
  );

  // Kernel of a kernel-final block written, fill pipeline included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      kernel_ready_r <= 1'b0;
    end else if (map_start) begin
      kernel_ready_r <= 1'b0;
    end else if (kernel_written) begin
      kernel_ready_r <= 1'b1;
    end
  end

  // Start the drain when the fill ends, or for a kernel-final block as soon as
  // its kernel is written. The extension columns always wait for the fill end.
  assign drain_go = (state_r == ST_FILL) && !drain_started_r && map_done && blk_sent_r &&
                    (fill_done || (kernel_final_r && kernel_ready_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      drain_started_r <= 1'b0;
      drained_r <= 1'b0;
    end else if (map_start) begin
      drain_started_r <= 1'b0;
      drained_r <= 1'b0;
    end else begin
      if (drain_go) drain_started_r <= 1'b1;
      if (drain_done) drained_r <= 1'b1;
    end
  end

  // Drain every kernel column and every received column
  assign kernel_map = ctx.bg2 ? CB_COLS'((1 << (BG2_INFO_COLS + 2)) - 1) :
                                CB_COLS'((1 << (BG1_INFO_COLS + 2)) - 1);
  assign drain_map = kernel_map | rx_map;
  assign ext_base = ctx.bg2 ? COL_W'(BG2_INFO_COLS + 2) : COL_W'(BG1_INFO_COLS + 2);

  ym_rrec_drain #(
    .NWORDS(NWORDS),
    .BANK_DEPTH(BANK_DEPTH)
  ) u_drain (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_start(drain_go),
    .i_zc(ctx.zc),
    .i_map(drain_map),
    .i_word_valid(word_valid),
    .i_ext_base(ext_base),
    .i_ext_en(state_r == ST_DRAIN),
    .o_done(drain_done),
    .i_bank_busy(bank_busy),
    .o_re(drain_re),
    .o_raddr(drain_raddr),
    .i_rdata(soft_rdata),
    .o_word_valid(o_drain_word_valid),
    .i_word_ready(i_drain_word_ready),
    .o_word(o_drain_word)
  );

`ifndef SYNTHESIS
  a_blk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_blk_valid && !i_drain_blk_ready && !i_srst_clear |=> o_drain_blk_valid && $stable(
      o_drain_blk
  ));
  a_seg_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head_ready |-> head.cb_idx == ctx.cb_idx);
  a_run_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_valid |-> 32'(run_p) + 32'(run_len) <= 32'(ctx.ncb));
  a_no_fill_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DRAIN |-> !walk_busy && !rmw_busy);
  a_early_drain_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_go && !fill_done |-> kernel_final_r && kernel_ready_r);
  a_kernel_run_in_kernel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_kernel_last |-> kernel_final_r && 32'(run_p) < 32'(kernel_pos_r));
  a_no_kernel_write_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kernel_ready_r && run_valid |-> 32'(run_p) >= 32'(kernel_pos_r));
  a_drain_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_done |-> drain_started_r && !drained_r);
  a_ctx_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE |-> ctx_valid);
`endif

endmodule
