// APP array and layer pipeline

module ym_app
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned NUM_SLOTS = 3,
  parameter int unsigned QUEUE_W = 3,
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block parameters
  input  ym_cb_ctx_t i_blk_ctx [2],
  input  logic i_blk_side [2],

  // Issue stage
  input  logic i_iss_valid,
  input  logic i_iss_fire,
  output logic o_iss_stall,
  input  logic [COL_W-1:0] i_iss_col,
  input  logic i_iss_ext,
  input  logic [ZC_W-1:0] i_iss_shift,
  input  logic [SLOT_W-1:0] i_iss_slot,
  input  logic [ROW_W-1:0] i_iss_row,
  input  logic [DEG_W-1:0] i_iss_kdeg,
  input  logic i_iss_first,
  input  logic i_iss_last,
  input  logic i_iss_tag,
  input  logic i_iss_blk_first,
  input  logic i_iss_iter_first,
  input  logic [ITER_CNT_W-1:0] i_iss_iter,

  // Second issue slot
  input  logic [1:0] i_iss_act,
  input  logic [COL_W-1:0] i_iss2_col,
  input  logic i_iss2_ext,
  input  logic [ZC_W-1:0] i_iss2_shift,
  input  logic [SLOT_W-1:0] i_iss2_slot,
  input  logic [ROW_W-1:0] i_iss2_row,
  input  logic [DEG_W-1:0] i_iss2_kdeg,
  input  logic i_iss2_first,
  input  logic i_iss2_last,

  // Soft-output drain through the first read stage: a kernel column from the APP array to
  // natural order, or an extension c2v with its own rotation
  input  logic i_drain_valid,
  input  logic i_drain_ext,
  input  logic [COL_W-1:0] i_drain_col,
  input  logic i_drain_tag,
  input  logic [ZC_W-1:0] i_drain_shift,
  input  logic [ZC_W-1:0] i_drain_up_shift,
  input  logic [Z_MAX*APP_W-1:0] i_drain_c2v,

  // Slot of the issuing layer, to the CNU
  output logic [$clog2(NUM_SLOTS)-1:0] o_rd_slot,
  output logic [Z_MAX*APP_W-1:0] o_rd_data,
  output logic [$clog2(NUM_SLOTS)-1:0] o_rd2_slot,
  output logic [Z_MAX*APP_W-1:0] o_rd2_data,

  // Channel-buffer read ports
  output logic o_ch_rd0_en,
  output logic o_ch_rd0_side,
  output logic [COL_W-1:0] o_ch_rd0_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd0_data,
  output logic o_ch_rd1_en,
  output logic o_ch_rd1_side,
  output logic [COL_W-1:0] o_ch_rd1_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd1_data,

  // Write lanes to and from the CNU
  output logic [1:0] o_ln_valid,
  output logic [1:0] o_ln_first,
  output logic [1:0] o_ln_last,
  output logic [SLOT_W-1:0] o_ln_pos [2],
  output logic [$clog2(NUM_SLOTS)-1:0] o_ln_slot [2],
  output logic [Z_MAX*APP_W-1:0] o_ln_data [2],
  input  logic [1:0] i_ln_valid,
  input  logic [Z_MAX*APP_W-1:0] i_ln_app [2],
  input  logic [Z_MAX-1:0] i_ln_hd [2],
  input  logic [1:0] i_ln_change,
  input  logic [1:0] i_ln_parity_fail,

  // Layer queue of the termination unit
  input  logic i_q_full,
  input  logic [QUEUE_W-1:0] i_q_wptr,

  // Hard decisions in natural order and layer completion
  output logic [1:0] o_hd_valid,
  output logic [COL_W-1:0] o_hd_col [2],
  output logic [Z_MAX-1:0] o_hd_data [2],
  output logic [1:0] o_hd_tag,
  output logic [ITER_CNT_W-1:0] o_hd_iter [2],
  output logic [1:0] o_layer_done,
  output logic [QUEUE_W-1:0] o_layer_qidx [2],
  output logic [1:0] o_layer_fail,

  output logic o_busy,
  output logic o_stall
);

  localparam int unsigned SLOT_AW = $clog2(NUM_SLOTS);
  localparam int unsigned KCOL_W = $clog2(KERNEL_COLS);

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // APP columns, rotations and pending bits
  logic [Z_MAX*APP_W-1:0] app_r [KERNEL_COLS];
  logic [ZC_W-1:0] rot_r [KERNEL_COLS];
  logic [KERNEL_COLS-1:0] pending_r;
  logic [KERNEL_COLS-1:0] touched_r;

  // Final write stage of each lane
  logic [1:0] wr_valid;
  logic [1:0] lane_pop;
  logic [1:0] lane_last;
  logic [$clog2(NUM_SLOTS)-1:0] lane_slot [2];
  logic [KCOL_W-1:0] wr_col [2];
  logic [ZC_W-1:0] wr_shift [2];

  // Issue checks
  logic [KCOL_W-1:0] iss_kcol;
  logic [1:0] iss_bypass;
  logic iss_hazard;
  logic iss_first_touch;
  logic iss_from_ch;
  logic [NUM_SLOTS-1:0] slot_free_r;
  logic [SLOT_AW-1:0] slot_alloc;
  logic slot_any;
  logic [SLOT_AW-1:0] cur_slot_r;
  logic [ZC_W-1:0] iss_zc;
  logic [ZC_W-1:0] iss_rot;
  logic [ZC_W-1:0] iss_delta;
  logic [ZC_W-1:0] iss_up;
  logic [Z_MAX*APP_W-1:0] iss_app;
  logic [KCOL_W-1:0] rd_kcol;
  logic [ZC_W-1:0] rd_shift;
  logic rd_tag;

  // Circulants of the first slot, and of the second slot under dual issue
  logic iss_act;
  logic iss_fire;
  logic iss2_act;
  logic iss2_fire;
  logic iss2_hazard;

  assign iss_act = !DUAL_ISSUE || i_iss_act[0];
  assign iss_fire = i_iss_fire && iss_act;
  assign iss2_act = DUAL_ISSUE && i_iss_act[1];
  assign iss2_fire = i_iss_fire && iss2_act;

  assign iss_kcol = i_iss_col[KCOL_W-1:0];

  // A drained kernel column is read towards shift 0, which is its natural order
  assign rd_kcol = i_drain_valid ? i_drain_col[KCOL_W-1:0] : iss_kcol;
  assign rd_shift = i_drain_valid ? '0 : i_iss_shift;
  assign rd_tag = i_drain_valid ? i_drain_tag : i_iss_tag;
  assign iss_zc = i_blk_ctx[rd_tag].zc;

  for (genvar n = 0; n < 2; n++) begin : g_bypass
    assign iss_bypass[n] = wr_valid[n] && (wr_col[n] == iss_kcol);
  end

  assign iss_hazard = iss_act && !i_iss_ext && ((iss_kcol < KCOL_W'(KERNEL_COLS)) ? pending_r[iss_kcol] : 1'b0) && !(|iss_bypass);
  assign iss_first_touch = !i_iss_ext && (i_iss_blk_first || !((iss_kcol < KCOL_W'(KERNEL_COLS)) ? touched_r[iss_kcol] : 1'b0));
  assign iss_from_ch = !i_drain_valid && (i_iss_ext || iss_first_touch);

  // Pick the lowest free slot
  always_comb begin
    slot_alloc = '0;
    slot_any = 1'b0;
    for (int s = int'(NUM_SLOTS) - 1; s >= 0; s--) begin
      if (slot_free_r[s]) begin
        slot_alloc = SLOT_AW'(s);
        slot_any = 1'b1;
      end
    end
  end

  // A pair stalls as a whole. Its two layers start in different cycles, so one slot is
  // allocated per cycle.
  logic iss_alloc;

  assign iss_alloc = (iss_act && i_iss_first) || (iss2_act && i_iss2_first);
  assign o_iss_stall = iss_hazard || iss2_hazard || (iss_alloc && (!slot_any || i_q_full));
  assign o_stall = i_iss_valid && o_iss_stall;
  assign o_rd_slot = i_iss_first ? slot_alloc : cur_slot_r;

  // Rotation of the stored copy, seen through a same-cycle write. The complement zc - delta
  // is formed beside delta, so that the shift network gets both from registers.
  always_comb begin
    iss_rot = (rd_kcol < KCOL_W'(KERNEL_COLS)) ? rot_r[rd_kcol] : '0;
    iss_app = (rd_kcol < KCOL_W'(KERNEL_COLS)) ? app_r[rd_kcol] : '0;
    for (int n = 0; n < 2; n++) begin
      if (iss_bypass[n]) begin
        iss_rot = wr_shift[n];
        iss_app = i_ln_app[n];
      end
    end
    if (iss_from_ch) begin
      iss_delta = rd_shift;
      iss_up = iss_zc - rd_shift;
    end else if (rd_shift >= iss_rot) begin
      iss_delta = rd_shift - iss_rot;
      iss_up = iss_zc + iss_rot - rd_shift;
    end else begin
      iss_delta = rd_shift + iss_zc - iss_rot;
      iss_up = iss_rot - rd_shift;
    end
  end

  // Channel-buffer reads on first touch and for extension columns. The second slot only
  // runs extension rows, whose kernel columns the core rows touched first, and its extension
  // read never meets one of the first slot, so both slots share the extension port.
  logic iss2_ch;

  assign iss2_ch = iss2_fire && i_iss2_ext;
  assign o_ch_rd0_en = iss_fire && iss_first_touch && (i_iss_col >= COL_W'(2)) && !rst;
  assign o_ch_rd0_side = i_blk_side[i_iss_tag];
  assign o_ch_rd0_col = i_iss_col - COL_W'(2);
  assign o_ch_rd1_en = ((iss_fire && i_iss_ext) || iss2_ch) && !rst;
  assign o_ch_rd1_side = i_blk_side[i_iss_tag];
  assign o_ch_rd1_col = (iss2_ch ? i_iss2_col : i_iss_col) - COL_W'(2);

  // Read stage one cycle after issue
  logic rd1_valid_r;
  logic rd1_from_ch_r;
  logic rd1_ext_r;
  logic rd1_zero_r;
  logic rd1_load_r;
  logic [KCOL_W-1:0] rd1_col_r;
  logic [ZC_W-1:0] rd1_delta_r;
  logic [ZC_W-1:0] rd1_up_r;
  logic rd1_tag_r;
  logic [Z_MAX*APP_W-1:0] rd1_app_r;
  logic [Z_MAX*APP_W-1:0] rd1_data;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      rd1_valid_r <= 1'b0;
      rd1_load_r <= 1'b0;
    end else begin
      rd1_valid_r <= iss_fire || i_drain_valid;
      rd1_load_r <= iss_fire && iss_first_touch;
    end
    rd1_from_ch_r <= iss_from_ch;
    rd1_ext_r <= i_iss_ext;
    rd1_zero_r <= (i_iss_col < COL_W'(2));
    rd1_col_r <= iss_kcol;
    rd1_delta_r <= (i_drain_valid && i_drain_ext) ? i_drain_shift : iss_delta;
    rd1_up_r <= (i_drain_valid && i_drain_ext) ? i_drain_up_shift : iss_up;
    rd1_tag_r <= rd_tag;
    rd1_app_r <= (i_drain_valid && i_drain_ext) ? i_drain_c2v : iss_app;
  end

  always_comb begin
    for (int l = 0; l < int'(Z_MAX); l++) begin
      logic signed [CH_W-1:0] ch;
      ch = rd1_ext_r ? i_ch_rd1_data[l*CH_W+:CH_W] : i_ch_rd0_data[l*CH_W+:CH_W];
      if (!rd1_from_ch_r) rd1_data[l*APP_W+:APP_W] = rd1_app_r[l*APP_W+:APP_W];
      else if (rd1_zero_r) rd1_data[l*APP_W+:APP_W] = '0;
      else rd1_data[l*APP_W+:APP_W] = APP_W'(ch);
    end
  end

  // Rotate read data into the row frame
  /* verilator lint_off PINCONNECTEMPTY */  // The pipeline carries its own valid bits beside the data
  ym_shift #(
    .Z_MAX(Z_MAX),
    .WIDTH(APP_W)
  ) u_rd_shift (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(rd1_valid_r),
    .i_data(rd1_data),
    .i_zc(i_blk_ctx[rd1_tag_r].zc),
    .i_shift(rd1_delta_r),
    .i_up_shift(rd1_up_r),
    .o_valid(),
    .o_data(o_rd_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Second issue slot: its own read stage and shift network
  logic [SLOT_AW-1:0] cur2_slot_r;
  logic [KCOL_W-1:0] iss2_kcol;
  logic [ZC_W-1:0] iss2_delta;
  logic rd2_busy;

  assign iss2_kcol = i_iss2_col[KCOL_W-1:0];
  assign o_rd2_slot = i_iss2_first ? slot_alloc : cur2_slot_r;

  if (DUAL_ISSUE) begin : g_second
    logic [1:0] iss2_bypass;
    logic [ZC_W-1:0] iss2_up;
    logic [ZC_W-1:0] iss2_rot;
    logic [Z_MAX*APP_W-1:0] iss2_app;
    logic rd2_valid_r;
    logic rd2_ext_r;
    logic [ZC_W-1:0] rd2_delta_r;
    logic [ZC_W-1:0] rd2_up_r;
    logic rd2_tag_r;
    logic [Z_MAX*APP_W-1:0] rd2_app_r;
    logic [Z_MAX*APP_W-1:0] rd2_data;

    for (genvar n = 0; n < 2; n++) begin : g_bypass2
      assign iss2_bypass[n] = wr_valid[n] && (wr_col[n] == iss2_kcol);
    end

    assign rd2_busy = rd2_valid_r;

    assign iss2_hazard = iss2_act && !i_iss2_ext && ((iss2_kcol < KCOL_W'(KERNEL_COLS)) ? pending_r[iss2_kcol] : 1'b0) && !(|iss2_bypass);

    // Rotation of the stored copy, as for the first slot
    always_comb begin
      iss2_rot = (iss2_kcol < KCOL_W'(KERNEL_COLS)) ? rot_r[iss2_kcol] : '0;
      iss2_app = (iss2_kcol < KCOL_W'(KERNEL_COLS)) ? app_r[iss2_kcol] : '0;
      for (int n = 0; n < 2; n++) begin
        if (iss2_bypass[n]) begin
          iss2_rot = wr_shift[n];
          iss2_app = i_ln_app[n];
        end
      end
      if (i_iss2_ext) begin
        iss2_delta = i_iss2_shift;
        iss2_up = iss_zc - i_iss2_shift;
      end else if (i_iss2_shift >= iss2_rot) begin
        iss2_delta = i_iss2_shift - iss2_rot;
        iss2_up = iss_zc + iss2_rot - i_iss2_shift;
      end else begin
        iss2_delta = i_iss2_shift + iss_zc - iss2_rot;
        iss2_up = iss2_rot - i_iss2_shift;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rst) begin
        rd2_valid_r <= 1'b0;
      end else begin
        rd2_valid_r <= iss2_fire;
      end
      rd2_ext_r <= i_iss2_ext;
      rd2_delta_r <= iss2_delta;
      rd2_up_r <= iss2_up;
      rd2_tag_r <= i_iss_tag;
      rd2_app_r <= iss2_app;
      if (iss2_fire && i_iss2_first) cur2_slot_r <= slot_alloc;
    end

    always_comb begin
      for (int l = 0; l < int'(Z_MAX); l++) begin
        logic signed [CH_W-1:0] ch;
        ch = i_ch_rd1_data[l*CH_W+:CH_W];
        rd2_data[l*APP_W+:APP_W] = rd2_ext_r ? APP_W'(ch) : rd2_app_r[l*APP_W+:APP_W];
      end
    end

    /* verilator lint_off PINCONNECTEMPTY */  // The pipeline carries its own valid bits beside the data
    ym_shift #(
      .Z_MAX(Z_MAX),
      .WIDTH(APP_W)
    ) u_rd2_shift (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd2_valid_r),
      .i_data(rd2_data),
      .i_zc(i_blk_ctx[rd2_tag_r].zc),
      .i_shift(rd2_delta_r),
      .i_up_shift(rd2_up_r),
      .o_valid(),
      .o_data(o_rd2_data)
    );
    /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
    // The second slot never reads a pending column unless bypassed, never touches a column
    // first, and never meets an extension read of the first slot
    a_no_raw_hazard2 :
    assert property (@(posedge i_clk) disable iff (rst)
      iss2_fire && !i_iss2_ext |-> !pending_r[iss2_kcol] || (|iss2_bypass));
    a_touched2 :
    assert property (@(posedge i_clk) disable iff (rst)
      iss2_fire && !i_iss2_ext |-> touched_r[iss2_kcol] && !i_iss_blk_first);
    a_ext_port :
    assert property (@(posedge i_clk) disable iff (rst)
      iss2_ch |-> !(iss_fire && (i_iss_ext || iss_first_touch)));
    a_pair_columns :
    assert property (@(posedge i_clk) disable iff (rst)
      iss_fire && iss2_fire && !i_iss_ext && !i_iss2_ext |-> (iss_kcol != iss2_kcol));
`endif
  end else begin : g_single
    assign iss2_hazard = 1'b0;
    assign iss2_delta = '0;
    assign cur2_slot_r = '0;
    assign rd2_busy = 1'b0;
    assign o_rd2_data = '0;
  end

  // Slot bookkeeping for the write phase
  logic [ZC_W-1:0] slot_delta_r [NUM_SLOTS][MAX_DEG];
  logic [ZC_W-1:0] slot_shift_r [NUM_SLOTS][MAX_DEG];
  logic [ROW_W-1:0] slot_row_r [NUM_SLOTS];
  logic [DEG_W-1:0] slot_kdeg_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_tag_r;
  logic [ITER_CNT_W-1:0] slot_iter_r [NUM_SLOTS];
  logic [QUEUE_W-1:0] slot_qidx_r [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] slot_release;

  always_ff @(posedge i_clk) begin
    if (iss_fire && i_iss_first) cur_slot_r <= slot_alloc;
    if ((iss_fire && i_iss_first) || (iss2_fire && i_iss2_first)) begin
      slot_row_r[slot_alloc] <= (iss2_fire && i_iss2_first) ? i_iss2_row : i_iss_row;
      slot_kdeg_r[slot_alloc] <= (iss2_fire && i_iss2_first) ? i_iss2_kdeg : i_iss_kdeg;
      slot_tag_r[slot_alloc] <= i_iss_tag;
      slot_iter_r[slot_alloc] <= i_iss_iter;
      slot_qidx_r[slot_alloc] <= i_q_wptr;
    end
    if (iss_fire && !i_iss_ext) begin
      slot_delta_r[o_rd_slot][i_iss_slot] <= iss_delta;
      slot_shift_r[o_rd_slot][i_iss_slot] <= i_iss_shift;
    end
    if (iss2_fire && !i_iss2_ext) begin
      slot_delta_r[o_rd2_slot][i_iss2_slot] <= iss2_delta;
      slot_shift_r[o_rd2_slot][i_iss2_slot] <= i_iss2_shift;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      slot_free_r <= '1;
    end else begin
      for (int s = 0; s < int'(NUM_SLOTS); s++) begin
        if (i_iss_fire && iss_alloc && (slot_alloc == SLOT_AW'(s))) slot_free_r[s] <= 1'b0;
        else if (slot_release[s]) slot_free_r[s] <= 1'b1;
      end
    end
  end

  // Layers whose reads are complete wait here for a write lane
  logic ready_valid_r [NUM_SLOTS];
  logic [SLOT_AW-1:0] ready_slot_r [NUM_SLOTS];

  always_ff @(posedge i_clk) begin
    logic [SLOT_AW-1:0] slot_q [NUM_SLOTS];
    logic valid_q [NUM_SLOTS];
    int count;
    if (rst) begin
      for (int i = 0; i < int'(NUM_SLOTS); i++) ready_valid_r[i] <= 1'b0;
    end else begin
      count = 0;
      for (int i = 0; i < int'(NUM_SLOTS); i++) begin
        valid_q[i] = 1'b0;
        slot_q[i] = '0;
      end
      for (int i = 0; i < int'(NUM_SLOTS); i++) begin
        if (ready_valid_r[i] && !((i == 0) && (|lane_pop))) begin
          valid_q[count] = 1'b1;
          slot_q[count] = ready_slot_r[i];
          count++;
        end
      end
      if (iss_fire && i_iss_last && (count < int'(NUM_SLOTS))) begin
        valid_q[count] = 1'b1;
        slot_q[count] = o_rd_slot;
      end else if (iss2_fire && i_iss2_last && (count < int'(NUM_SLOTS))) begin
        valid_q[count] = 1'b1;
        slot_q[count] = o_rd2_slot;
      end
      for (int i = 0; i < int'(NUM_SLOTS); i++) begin
        ready_valid_r[i] <= valid_q[i];
        ready_slot_r[i] <= slot_q[i];
      end
    end
  end

  // Write lanes
  logic lanes_busy;

  assign wr_valid = i_ln_valid;

  ym_app_lanes #(
    .Z_MAX(Z_MAX),
    .NUM_SLOTS(NUM_SLOTS),
    .QUEUE_W(QUEUE_W)
  ) u_lanes (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_blk_ctx(i_blk_ctx),
    .i_slot_delta(slot_delta_r),
    .i_slot_shift(slot_shift_r),
    .i_slot_row(slot_row_r),
    .i_slot_kdeg(slot_kdeg_r),
    .i_slot_tag(slot_tag_r),
    .i_slot_iter(slot_iter_r),
    .i_slot_qidx(slot_qidx_r),
    .i_ready_valid(ready_valid_r[0]),
    .i_ready_slot(ready_slot_r[0]),
    .o_lane_pop(lane_pop),
    .i_app(app_r),
    .i_written_clear(iss_fire && i_iss_first && i_iss_iter_first),
    .i_written_phase({i_iss_tag, i_iss_iter[0]}),
    .o_ln_valid(o_ln_valid),
    .o_ln_first(o_ln_first),
    .o_ln_last(o_ln_last),
    .o_ln_pos(o_ln_pos),
    .o_ln_slot(o_ln_slot),
    .o_ln_data(o_ln_data),
    .i_ln_valid(i_ln_valid),
    .i_ln_hd(i_ln_hd),
    .i_ln_change(i_ln_change),
    .i_ln_parity_fail(i_ln_parity_fail),
    .o_wr_col(wr_col),
    .o_wr_shift(wr_shift),
    .o_lane_last(lane_last),
    .o_lane_slot(lane_slot),
    .o_hd_valid(o_hd_valid),
    .o_hd_col(o_hd_col),
    .o_hd_data(o_hd_data),
    .o_hd_tag(o_hd_tag),
    .o_hd_iter(o_hd_iter),
    .o_layer_done(o_layer_done),
    .o_layer_qidx(o_layer_qidx),
    .o_layer_fail(o_layer_fail),
    .o_busy(lanes_busy)
  );

  // Free a slot after its last write
  always_comb begin
    for (int s = 0; s < int'(NUM_SLOTS); s++) begin
      slot_release[s] = 1'b0;
      for (int n = 0; n < 2; n++) begin
        if (wr_valid[n] && lane_last[n] && (lane_slot[n] == SLOT_AW'(s))) begin
          slot_release[s] = 1'b1;
        end
      end
    end
  end

  // Update the APP array and rotations. Write each column at a constant index, because
  // writes at a run-time column index turn the array into a memory that synthesis expands
  // slowly at this width.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < int'(KERNEL_COLS); c++) begin
      for (int n = 0; n < 2; n++) begin
        if (wr_valid[n] && (wr_col[n] == KCOL_W'(c))) begin
          app_r[c] <= i_ln_app[n];
          rot_r[c] <= wr_shift[n];
        end
      end
      if (rd1_load_r && (rd1_col_r == KCOL_W'(c))) begin
        app_r[c] <= rd1_data;
        rot_r[c] <= '0;
      end
    end
  end

  // Track pending and touched columns
  always_ff @(posedge i_clk) begin
    if (rst) begin
      pending_r <= '0;
      touched_r <= '0;
    end else begin
      logic [KERNEL_COLS-1:0] pending;
      pending = pending_r;
      for (int n = 0; n < 2; n++) begin
        if (wr_valid[n]) pending[wr_col[n]] = 1'b0;
      end
      if (iss2_fire && !i_iss2_ext) pending[iss2_kcol] = 1'b1;
      if (iss_fire && !i_iss_ext) begin
        pending[iss_kcol] = 1'b1;
        touched_r <= (i_iss_blk_first ? '0 : touched_r) | (KERNEL_COLS'(1) << iss_kcol);
      end else if (iss_fire && i_iss_blk_first) begin
        touched_r <= '0;
      end
      pending_r <= pending;
    end
  end

  assign o_busy = (|pending_r) || rd1_valid_r || ready_valid_r[0] || rd2_busy || lanes_busy;

`ifndef SYNTHESIS
  // No kernel column is read while a write to it is pending, unless bypassed
  a_no_raw_hazard :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_fire && !i_iss_ext |-> !pending_r[iss_kcol] || (|iss_bypass));
  // Two lanes never write one column in a cycle, nor a lane and the load port
  a_lane_distinct :
  assert property (@(posedge i_clk) disable iff (rst)
    wr_valid[0] && wr_valid[1] |-> (wr_col[0] != wr_col[1]));
  a_load_distinct :
  assert property (@(posedge i_clk) disable iff (rst)
    rd1_load_r |-> !(wr_valid[0] && (wr_col[0] == rd1_col_r)) &&
                   !(wr_valid[1] && (wr_col[1] == rd1_col_r)));
  // Every write clears a pending column, so each pending column is written exactly once
  a_write_pending :
  assert property (@(posedge i_clk) disable iff (rst) wr_valid[0] |-> pending_r[wr_col[0]]);
  a_write_pending1 :
  assert property (@(posedge i_clk) disable iff (rst) wr_valid[1] |-> pending_r[wr_col[1]]);
  // The ready queue never overflows
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (rst)
    (iss_fire && i_iss_last) || (iss2_fire && i_iss2_last) |-> !ready_valid_r[NUM_SLOTS-1] || (|lane_pop));
  // The layers of a pair end in different cycles
  a_last_apart :
  assert property (@(posedge i_clk) disable iff (rst) !(iss_fire && i_iss_last && iss2_fire && i_iss2_last));
  // The stall only depends on issue fields
  a_issue_hold :
  assert property (@(posedge i_clk) disable iff (rst) !rst && i_iss_valid && o_iss_stall |=> i_iss_valid);
  // The drain reads only a settled array, while nothing issues
  a_drain_alone :
  assert property (@(posedge i_clk) disable iff (rst)
    i_drain_valid |-> !i_iss_fire && (pending_r == '0) && (wr_valid == '0) && !rd1_load_r);
  a_drain_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    i_drain_valid && !i_drain_ext |-> (i_drain_col >= COL_W'(2)) && (i_drain_col < COL_W'(KERNEL_COLS)));
  // Column indexes stay inside their tables
  a_iss_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_fire && !i_iss_ext |-> (32'(iss_kcol) < KERNEL_COLS));
  a_iss2_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    iss2_fire && !i_iss2_ext |-> (32'(iss2_kcol) < KERNEL_COLS));
`endif

endmodule
