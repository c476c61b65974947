// APP write lanes

module ym_app_lanes
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned NUM_SLOTS = 3,
  parameter int unsigned QUEUE_W = 3
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  input  ym_cb_ctx_t i_blk_ctx [2],

  // Slot tables of the layers in flight
  input  logic [ZC_W-1:0] i_slot_delta [NUM_SLOTS][MAX_DEG],
  input  logic [ZC_W-1:0] i_slot_shift [NUM_SLOTS][MAX_DEG],
  input  logic [ROW_W-1:0] i_slot_row [NUM_SLOTS],
  input  logic [DEG_W-1:0] i_slot_kdeg [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] i_slot_tag,
  input  logic [ITER_CNT_W-1:0] i_slot_iter [NUM_SLOTS],
  input  logic [QUEUE_W-1:0] i_slot_qidx [NUM_SLOTS],

  // Head of the ready queue
  input  logic i_ready_valid,
  input  logic [$clog2(NUM_SLOTS)-1:0] i_ready_slot,
  output logic [1:0] o_lane_pop,

  // APP array, and the written-column clear at the start of an iteration
  input  logic [Z_MAX*APP_W-1:0] i_app [KERNEL_COLS],
  input  logic i_written_clear,
  input  logic [1:0] i_written_phase,

  // Write lanes to and from the CNU
  output logic [1:0] o_ln_valid,
  output logic [1:0] o_ln_first,
  output logic [1:0] o_ln_last,
  output logic [SLOT_W-1:0] o_ln_pos [2],
  output logic [$clog2(NUM_SLOTS)-1:0] o_ln_slot [2],
  output logic [Z_MAX*APP_W-1:0] o_ln_data [2],
  input  logic [1:0] i_ln_valid,
  input  logic [Z_MAX-1:0] i_ln_hd [2],
  input  logic [1:0] i_ln_change,
  input  logic [1:0] i_ln_parity_fail,

  // Column write of each lane
  output logic [$clog2(KERNEL_COLS)-1:0] o_wr_col [2],
  output logic [ZC_W-1:0] o_wr_shift [2],
  output logic [1:0] o_lane_last,
  output logic [$clog2(NUM_SLOTS)-1:0] o_lane_slot [2],

  // Hard decisions in natural order and layer completion
  output logic [1:0] o_hd_valid,
  output logic [COL_W-1:0] o_hd_col [2],
  output logic [Z_MAX-1:0] o_hd_data [2],
  output logic [1:0] o_hd_tag,
  output logic [ITER_CNT_W-1:0] o_hd_iter [2],
  output logic [1:0] o_layer_done,
  output logic [QUEUE_W-1:0] o_layer_qidx [2],
  output logic [1:0] o_layer_fail,

  output logic o_busy
);

  localparam int unsigned SLOT_AW = $clog2(NUM_SLOTS);
  localparam int unsigned KCOL_W = $clog2(KERNEL_COLS);

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  logic [KERNEL_COLS-1:0] written_r [4];
  logic [1:0] wr_valid;
  logic [1:0] lane_last;
  logic [1:0] lane_phase [2];
  logic [SLOT_AW-1:0] lane_slot [2];
  logic [KCOL_W-1:0] wr_col [2];
  logic [ZC_W-1:0] wr_shift [2];
  logic [1:0] lane_pop;
  logic [1:0] lane_free_next;

  // Lane sequencers
  logic [1:0] seq_valid_r;
  logic [SLOT_AW-1:0] seq_slot_r [2];
  logic [DEG_W-1:0] seq_k_r [2];

  for (genvar n = 0; n < 2; n++) begin : g_free
    assign lane_free_next[n] = !seq_valid_r[n] ||
                               (seq_k_r[n] == ((32'(seq_slot_r[n]) < NUM_SLOTS) ? i_slot_kdeg[seq_slot_r[n]] : '0) - 1'b1);
  end

  assign lane_pop[0] = i_ready_valid && lane_free_next[0];
  assign lane_pop[1] = i_ready_valid && lane_free_next[1] && !lane_free_next[0];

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
        seq_slot_r[n] <= i_ready_slot;
        seq_k_r[n] <= '0;
      end else if (lane_free_next[n]) begin
        seq_valid_r[n] <= 1'b0;
      end else begin
        seq_k_r[n] <= seq_k_r[n] + 1'b1;
      end
    end

    // Look the next write position up a cycle ahead, so that the column select of the APP
    // read below comes straight from a register
    assign seq_slot_nxt = lane_pop[n] ? i_ready_slot : seq_slot_r[n];
    assign seq_k_nxt = lane_pop[n] ? '0 :
                       ((seq_k_r[n] < DEG_W'(MAX_DEG - 1)) ? seq_k_r[n] + 1'b1 : '0);
    assign seq_row_nxt = (32'(seq_slot_nxt) < NUM_SLOTS) ? i_slot_row[seq_slot_nxt] : '0;
    assign seq_bg2_nxt = (32'(seq_slot_nxt) < NUM_SLOTS) ? i_blk_ctx[i_slot_tag[seq_slot_nxt]].bg2 : 1'b0;

    always_ff @(posedge i_clk) begin
      w_pos_r <= (seq_row_nxt < ROW_W'(MAX_ROWS)) ? ((seq_k_nxt < DEG_W'(MAX_DEG)) ? WRITE_SLOT[seq_bg2_nxt][seq_row_nxt][seq_k_nxt] : '0) : '0;
      w_col_r <= (seq_row_nxt < ROW_W'(MAX_ROWS)) ? ((seq_k_nxt < DEG_W'(MAX_DEG)) ? write_col[seq_bg2_nxt][seq_row_nxt][seq_k_nxt] : '0) : '0;
    end

    assign w_tag = (32'(seq_slot_r[n]) < NUM_SLOTS) ? i_slot_tag[seq_slot_r[n]] : 1'b0;
    assign w_last = (seq_k_r[n] == ((32'(seq_slot_r[n]) < NUM_SLOTS) ? i_slot_kdeg[seq_slot_r[n]] : '0) - 1'b1);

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
      m_shift_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? i_slot_shift[seq_slot_r[n]][w_pos_r] : '0) : '0;
      m_slot_r[1] <= seq_slot_r[n];
      m_pos_r[1] <= w_pos_r;
      m_iter_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? i_slot_iter[seq_slot_r[n]] : '0;
      m_qidx_r[1] <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? i_slot_qidx[seq_slot_r[n]] : '0;
      for (int i = 2; i <= 5; i++) begin
        m_col_r[i] <= m_col_r[i-1];
        m_shift_r[i] <= m_shift_r[i-1];
        m_slot_r[i] <= m_slot_r[i-1];
        m_pos_r[i] <= m_pos_r[i-1];
        m_iter_r[i] <= m_iter_r[i-1];
        m_qidx_r[i] <= m_qidx_r[i-1];
      end
      m_delta_r <= (32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? i_slot_delta[seq_slot_r[n]][w_pos_r] : '0) : '0;
      m_up_r <= i_blk_ctx[w_tag].zc - ((32'(seq_slot_r[n]) < NUM_SLOTS) ? ((32'(w_pos_r) < MAX_DEG) ? i_slot_delta[seq_slot_r[n]][w_pos_r] : '0) : '0);
      ln1_data_r <= (w_col_r < KCOL_W'(KERNEL_COLS)) ? i_app[w_col_r] : '0;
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

  assign o_lane_pop = lane_pop;
  assign o_wr_col = wr_col;
  assign o_wr_shift = wr_shift;
  assign o_lane_last = lane_last;
  assign o_lane_slot = lane_slot;

  // Track written columns per block and iteration parity
  always_ff @(posedge i_clk) begin
    if (rst) begin
      for (int i = 0; i < 4; i++) written_r[i] <= '0;
    end else begin
      logic [KERNEL_COLS-1:0] written[4];
      written = written_r;
      for (int n = 0; n < 2; n++) begin
        if (wr_valid[n]) written[lane_phase[n]][wr_col[n]] = 1'b1;
      end
      if (i_written_clear) written[i_written_phase] = '0;
      written_r <= written;
    end
  end

  assign o_busy = (|seq_valid_r) || (|g_lane[0].m_valid_r) || (|g_lane[1].m_valid_r) ||
                  (|g_lane[0].h_valid_r) || (|g_lane[1].h_valid_r);

`ifndef SYNTHESIS
  // A lane takes a layer only when it is free
  a_lane_pop :
  assert property (@(posedge i_clk) disable iff (rst) !(lane_pop[0] && lane_pop[1]));
  // Slot and column indexes stay inside their tables
  for (genvar n = 0; n < 2; n++) begin : g_lane_checks
    a_seq_slot_range :
    assert property (@(posedge i_clk) disable iff (rst) seq_valid_r[n] |-> (32'(seq_slot_r[n]) < NUM_SLOTS));
    a_wr_col_range :
    assert property (@(posedge i_clk) disable iff (rst) wr_valid[n] |-> (32'(wr_col[n]) < KERNEL_COLS));
  end
`endif

endmodule
