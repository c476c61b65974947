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
  logic [KERNEL_COLS-1:0] written_r [4];

  // Final write stage of each lane
  logic [1:0] wr_valid;
  logic [1:0] lane_last;
  logic [1:0] lane_phase [2];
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
  assign iss_zc = i_blk_ctx[i_iss_tag].zc;

  for (genvar n = 0; n < 2; n++) begin : g_bypass
    assign iss_bypass[n] = wr_valid[n] && (wr_col[n] == iss_kcol);
  end

  assign iss_hazard = iss_act && !i_iss_ext && ((iss_kcol < KCOL_W'(KERNEL_COLS)) ? pending_r[iss_kcol] : 1'b0) && !(|iss_bypass);
  assign iss_first_touch = !i_iss_ext && (i_iss_blk_first || !((iss_kcol < KCOL_W'(KERNEL_COLS)) ? touched_r[iss_kcol] : 1'b0));
  assign iss_from_ch = i_iss_ext || iss_first_touch;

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
    iss_rot = (iss_kcol < KCOL_W'(KERNEL_COLS)) ? rot_r[iss_kcol] : '0;
    iss_app = (iss_kcol < KCOL_W'(KERNEL_COLS)) ? app_r[iss_kcol] : '0;
    for (int n = 0; n < 2; n++) begin
      if (iss_bypass[n]) begin
        iss_rot = wr_shift[n];
        iss_app = i_ln_app[n];
      end
    end
    if (iss_from_ch) begin
      iss_delta = i_iss_shift;
      iss_up = iss_zc - i_iss_shift;
    end else if (i_iss_shift >= iss_rot) begin
      iss_delta = i_iss_shift - iss_rot;
      iss_up = iss_zc + iss_rot - i_iss_shift;
    end else begin
      iss_delta = i_iss_shift + iss_zc - iss_rot;
      iss_up = iss_rot - i_iss_shift;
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
      rd1_valid_r <= iss_fire;
      rd1_load_r <= iss_fire && iss_first_touch;
    end
    rd1_from_ch_r <= iss_from_ch;
    rd1_ext_r <= i_iss_ext;
    rd1_zero_r <= (i_iss_col < COL_W'(2));
    rd1_col_r <= iss_kcol;
    rd1_delta_r <= iss_delta;
    rd1_up_r <= iss_up;
    rd1_tag_r <= i_iss_tag;
    rd1_app_r <= iss_app;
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
  logic [1:0] lane_pop;
  logic [1:0] lane_free_next;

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
  logic [1:0] seq_valid_r;
  logic [SLOT_AW-1:0] seq_slot_r [2];
  logic [DEG_W-1:0] seq_k_r [2];

  for (genvar n = 0; n < 2; n++) begin : g_free
    assign lane_free_next[n] = !seq_valid_r[n] ||
                               (seq_k_r[n] == ((32'(seq_slot_r[n]) < NUM_SLOTS) ? slot_kdeg_r[seq_slot_r[n]] : '0) - 1'b1);
  end

  assign lane_pop[0] = ready_valid_r[0] && lane_free_next[0];
  assign lane_pop[1] = ready_valid_r[0] && lane_free_next[1] && !lane_free_next[0];

  // Kernel column of each write position, from the base graph
  logic [KCOL_W-1:0] write_col[NUM_GRAPHS][MAX_ROWS][MAX_DEG];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_wgraph
    for (genvar r = 0; r < int'(MAX_ROWS); r++) begin : g_wrow
      for (genvar k = 0; k < int'(MAX_DEG); k++) begin : g_wpos
        assign write_col[g][r][k] = KCOL_W'(ROW_COL[g][r][WRITE_SLOT[g][r][k]]);
      end
    end
  end

  for (genvar n = 0; n < 2; n++) begin : g_lane
    logic [SLOT_AW-1:0] seq_slot_nxt;
    logic [DEG_W-1:0] seq_k_nxt;
    logic [ROW_W-1:0] seq_row_nxt;
    logic seq_bg2_nxt;
    logic [SLOT_W-1:0] w_pos_r;
    logic [KCOL_W-1:0] w_col_r;
    logic w_last;
    logic w_tag;

    // Stage meta from the second read to the write
    logic [5:1] m_valid_r;
    logic [5:1] m_first_r;
    logic [5:1] m_last_r;
    logic [5:1] m_tag_r;
    logic [KCOL_W-1:0] m_col_r [6];
    logic [ZC_W-1:0] m_shift_r [6];
    logic [SLOT_AW-1:0] m_slot_r [6];
    logic [SLOT_W-1:0] m_pos_r [6];
    logic [ITER_CNT_W-1:0] m_iter_r [6];
    logic [QUEUE_W-1:0] m_qidx_r [6];
    logic [ZC_W-1:0] m_delta_r;
    logic [ZC_W-1:0] m_up_r;
    logic [Z_MAX*APP_W-1:0] ln1_data_r;

    logic fail_r;
    logic fail_nxt;
    logic [ZC_W-1:0] hd_shift_r;
    logic [ZC_W-1:0] hd_up_r;
    logic [2:1] h_valid_r;
    logic [2:1] h_last_r;
    logic [2:1] h_fail_r;
    logic [2:1] h_tag_r;
    logic [KCOL_W-1:0] h_col_r [3];
    logic [ITER_CNT_W-1:0] h_iter_r [3];
    logic [QUEUE_W-1:0] h_qidx_r [3];

    // Step through the layer's kernel columns in write order
    always_ff @(posedge i_clk) begin
      if (rst) begin
        seq_valid_r[n] <= 1'b0;
        seq_k_r[n] <= '0;
      end else if (lane_pop[n]) begin
        seq_valid_r[n] <= 1'b1;
        seq_slot_r[n] <= ready_slot_r[0];
        seq_k_r[n] <= '0;
      end else if (lane_free_next[n]) begin
        seq_valid_r[n] <= 1'b0;
      end else begin
        seq_k_r[n] <= seq_k_r[n] + 1'b1;
      end
    end

    // Look the next write position up a cycle ahead, so that the column select of the APP
    // read below comes straight from a register
    assign seq_slot_nxt = lane_pop[n] ? ready_slot_r[0] : seq_slot_r[n];
    assign seq_k_nxt = lane_pop[n] ? '0 :
                       ((seq_k_r[n] < DEG_W'(MAX_DEG - 1)) ? seq_k_r[n] + 1'b1 : '0);
    assign seq_row_nxt = (32'(seq_slot_nxt) < NUM_SLOTS) ? slot_row_r[seq_slot_nxt] : '0;
    assign seq_bg2_nxt = (32'(seq_slot_nxt) < NUM_SLOTS) ? i_blk_ctx[slot_tag_r[seq_slot_nxt]].bg2 : 1'b0;

    always_ff @(posedge i_clk) begin
      w_pos_r <= (seq_row_nxt < ROW_W'(MAX_ROWS)) ? ((seq_k_nxt < DEG_W'(MAX_DEG)) ? WRITE_SLOT[seq_bg2_nxt][seq_row_nxt][seq_k_nxt] : '0) : '0;
      w_col_r <= (seq_row_nxt < ROW_W'(MAX_ROWS)) ? ((seq_k_nxt < DEG_W'(MAX_DEG)) ? write_col[seq_bg2_nxt][seq_row_nxt][seq_k_nxt] : '0) : '0;
    end

    assign w_tag = (32'(seq_slot_r[n]) < NUM_SLOTS) ? slot_tag_r[seq_slot_r[n]] : 1'b0;
    assign w_last = (seq_k_r[n] == ((32'(seq_slot_r[n]) < NUM_SLOTS) ? slot_kdeg_r[seq_slot_r[n]] : '0) - 1'b1);

    // Second read of the column
    always_ff @(posedge i_clk) begin
      if (rst) begin
        m_valid_r <= '0;
      end else begin
        m_valid_r <= {m_valid_r[4:1], seq_valid_r[n]};
      end
      m_first_r <= {m_first_r[4:1], seq_k_r[n] == '0};
      m_last_r <= {m_last_r[4:1], w_last};
      m_tag_r <= {m_tag_r[4:1], w_tag};
      m_col_r[1] <= w_col_r;
      m_shift_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? slot_shift_r[seq_slot_r[n]][w_pos_r] : '0) : '0;
      m_slot_r[1] <= seq_slot_r[n];
      m_pos_r[1] <= w_pos_r;
      m_iter_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? slot_iter_r[seq_slot_r[n]] : '0;
      m_qidx_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? slot_qidx_r[seq_slot_r[n]] : '0;
      for (int i = 2; i <= 5; i++) begin
        m_col_r[i] <= m_col_r[i-1];
        m_shift_r[i] <= m_shift_r[i-1];
        m_slot_r[i] <= m_slot_r[i-1];
        m_pos_r[i] <= m_pos_r[i-1];
        m_iter_r[i] <= m_iter_r[i-1];
        m_qidx_r[i] <= m_qidx_r[i-1];
      end
      m_delta_r <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? slot_delta_r[seq_slot_r[n]][w_pos_r] : '0) : '0;
      m_up_r <= i_blk_ctx[w_tag].zc - ((32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? slot_delta_r[seq_slot_r[n]][w_pos_r] : '0) : '0);
      ln1_data_r <= (w_col_r < KCOL_W'(KERNEL_COLS)) ? app_r[w_col_r] : '0;
    end

    /* verilator lint_off PINCONNECTEMPTY */  // The lane carries its own valid bits
    ym_shift #(
      .Z_MAX(Z_MAX),
      .WIDTH(APP_W)
    ) u_wr_shift (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(m_valid_r[1]),
      .i_data(ln1_data_r),
      .i_zc(i_blk_ctx[m_tag_r[1]].zc),
      .i_shift(m_delta_r),
      .i_up_shift(m_up_r),
      .o_valid(),
      .o_data(o_ln_data[n])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Lane fields lead the rotated data by one cycle
    assign o_ln_valid[n] = m_valid_r[2];
    assign o_ln_first[n] = m_first_r[2];
    assign o_ln_last[n] = m_last_r[2];
    assign o_ln_pos[n] = m_pos_r[2];
    assign o_ln_slot[n] = m_slot_r[2];

    // Write back five cycles after the second read
    assign wr_valid[n] = i_ln_valid[n];
    assign wr_col[n] = m_col_r[5];
    assign wr_shift[n] = m_shift_r[5];

    assign fail_nxt = (m_first_r[5] ? 1'b0 : fail_r) | i_ln_parity_fail[n] |
                      (i_ln_change[n] && ((m_col_r[5] < KCOL_W'(KERNEL_COLS)) ? written_r[lane_phase[n]][m_col_r[5]] : 1'b0));

    always_ff @(posedge i_clk) begin
      if (wr_valid[n]) fail_r <= fail_nxt;
    end

    assign lane_last[n] = m_last_r[5];
    assign lane_slot[n] = m_slot_r[5];

    // Track written columns per block and iteration parity, because the dropped speculative
    // iteration of a block still writes while the next block runs its first iteration
    assign lane_phase[n] = {m_tag_r[5], m_iter_r[5][0]};

    // Undo the row rotation of the hard decisions
    always_ff @(posedge i_clk) begin
      hd_shift_r <= (m_shift_r[4] == '0) ? '0 : i_blk_ctx[m_tag_r[4]].zc - m_shift_r[4];
      hd_up_r <= (m_shift_r[4] == '0) ? i_blk_ctx[m_tag_r[4]].zc : m_shift_r[4];
    end

    /* verilator lint_off PINCONNECTEMPTY */  // The lane carries its own valid bits
    ym_shift #(
      .Z_MAX(Z_MAX),
      .WIDTH(1)
    ) u_hd_shift (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_valid[n]),
      .i_data(i_ln_hd[n]),
      .i_zc(i_blk_ctx[m_tag_r[5]].zc),
      .i_shift(hd_shift_r),
      .i_up_shift(hd_up_r),
      .o_valid(),
      .o_data(o_hd_data[n])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge i_clk) begin
      if (rst) begin
        h_valid_r <= '0;
      end else begin
        h_valid_r <= {h_valid_r[1], wr_valid[n]};
      end
      h_last_r <= {h_last_r[1], m_last_r[5]};
      h_fail_r <= {h_fail_r[1], fail_nxt};
      h_tag_r <= {h_tag_r[1], m_tag_r[5]};
      h_col_r[1] <= m_col_r[5];
      h_col_r[2] <= h_col_r[1];
      h_iter_r[1] <= m_iter_r[5];
      h_iter_r[2] <= h_iter_r[1];
      h_qidx_r[1] <= m_qidx_r[5];
      h_qidx_r[2] <= h_qidx_r[1];
    end

    assign o_hd_valid[n] = h_valid_r[2];
    assign o_hd_col[n] = COL_W'(h_col_r[2]);
    assign o_hd_tag[n] = h_tag_r[2];
    assign o_hd_iter[n] = h_iter_r[2];
    assign o_layer_done[n] = h_valid_r[2] && h_last_r[2];
    assign o_layer_qidx[n] = h_qidx_r[2];
    assign o_layer_fail[n] = h_fail_r[2];
  end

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

  // Track pending, touched and written columns
  always_ff @(posedge i_clk) begin
    if (rst) begin
      pending_r <= '0;
      touched_r <= '0;
      for (int i = 0; i < 4; i++) written_r[i] <= '0;
    end else begin
      logic [KERNEL_COLS-1:0] pending;
      logic [KERNEL_COLS-1:0] written [4];
      pending = pending_r;
      written = written_r;
      for (int n = 0; n < 2; n++) begin
        if (wr_valid[n]) begin
          pending[wr_col[n]] = 1'b0;
          written[lane_phase[n]][wr_col[n]] = 1'b1;
        end
      end
      if (iss_fire && i_iss_first && i_iss_iter_first) written[{i_iss_tag, i_iss_iter[0]}] = '0;
      if (iss2_fire && !i_iss2_ext) pending[iss2_kcol] = 1'b1;
      if (iss_fire && !i_iss_ext) begin
        pending[iss_kcol] = 1'b1;
        touched_r <= (i_iss_blk_first ? '0 : touched_r) | (KERNEL_COLS'(1) << iss_kcol);
      end else if (iss_fire && i_iss_blk_first) begin
        touched_r <= '0;
      end
      pending_r <= pending;
      written_r <= written;
    end
  end

  assign o_busy = (|pending_r) || (|seq_valid_r) || rd1_valid_r || ready_valid_r[0] ||
                  rd2_busy ||
                  (|g_lane[0].m_valid_r) || (|g_lane[1].m_valid_r) ||
                  (|g_lane[0].h_valid_r) || (|g_lane[1].h_valid_r);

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
  // A lane takes a layer only when it is free
  a_lane_pop :
  assert property (@(posedge i_clk) disable iff (rst) !(lane_pop[0] && lane_pop[1]));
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
  // Column and slot indexes stay inside their tables
  a_iss_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    iss_fire && !i_iss_ext |-> (32'(iss_kcol) < KERNEL_COLS));
  a_iss2_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    iss2_fire && !i_iss2_ext |-> (32'(iss2_kcol) < KERNEL_COLS));
  for (genvar n = 0; n < 2; n++) begin : g_lane_checks
    a_seq_slot_range :
    assert property (@(posedge i_clk) disable iff (rst) seq_valid_r[n] |-> (32'(seq_slot_r[n]) < NUM_SLOTS));
    a_wr_col_range :
    assert property (@(posedge i_clk) disable iff (rst) wr_valid[n] |-> (32'(wr_col[n]) < KERNEL_COLS));
  end
`endif

endmodule
