// Soft-output drain of a decoder core

module ym_drain
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter int unsigned Z_MAX = 384
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block parameters by tag, and the active extension rows of each block
  input  ym_cb_ctx_t i_blk_ctx [2],
  input  logic i_blk_side [2],
  input  logic i_blk_take,
  input  logic [EXT_ROWS-1:0] i_blk_active,
  input  logic i_blk_start,
  input  logic i_blk_start_tag,

  // Ended soft_en block and the state of the core
  input  logic i_end_valid,
  input  logic i_end_tag,
  input  logic i_app_idle,
  input  logic [1:0] i_side_complete,
  output logic o_done,
  output logic o_release,
  output logic o_release_side,

  // Export handshake
  output logic o_soft_req,
  output ym_cb_ctx_t o_soft_ctx,
  input  logic i_soft_grant,

  // Record read of the CNU, position two cycles later
  output logic o_rec_re,
  output logic [ROW_W-1:0] o_rec_row,
  output logic o_rec_tag,
  output logic [SLOT_W-1:0] o_rec_pos,

  // First read stage of the APP array, rotated data three cycles later
  output logic o_rd_valid,
  output logic o_rd_ext,
  output logic [COL_W-1:0] o_rd_col,
  output logic o_rd_tag,
  output logic [ZC_W-1:0] o_rd_shift,
  output logic [ZC_W-1:0] o_rd_up_shift,
  input  logic [Z_MAX*APP_W-1:0] i_rd_data,

  // Channel-buffer reads
  output logic o_ch_rd0_en,
  output logic o_ch_rd0_side,
  output logic [COL_W-1:0] o_ch_rd0_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd0_data,
  output logic o_ch_rd1_en,
  output logic o_ch_rd1_side,
  output logic [COL_W-1:0] o_ch_rd1_col,
  input  logic [Z_MAX*CH_W-1:0] i_ch_rd1_data,

  // Drained columns in natural order
  output logic o_col_valid,
  output logic [Z_MAX*LLR_W-1:0] o_col_data,
  output logic [COL_W-1:0] o_col_index,
  output logic o_col_last,

  output logic o_busy
);

  // Stages from the column sequencer to the output register
  localparam int unsigned STAGES = 8;
  localparam int unsigned REC_STAGE = 2;
  localparam int unsigned POS_STAGE = 4;
  localparam int unsigned RD_STAGE = 4;
  localparam int unsigned CH_STAGE = 6;
  localparam int unsigned DATA_STAGE = 7;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_SETTLE,
    DRAIN_REQ,
    DRAIN_RUN
  } drain_state_t;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // Active extension rows by tag, following the scheduler's holding register
  logic [EXT_ROWS-1:0] next_active_r;
  logic [EXT_ROWS-1:0] active_r [2];

  always_ff @(posedge i_clk) begin
    if (i_blk_take) next_active_r <= i_blk_active;
    if (i_blk_start) active_r[i_blk_start_tag] <= next_active_r;
  end

  // Kernel degree of every row, padded to every code of the row index so that no read
  // passes the end of the table
  localparam int unsigned ROW_CODES = 1 << ROW_W;

  logic [DEG_W-1:0] kernel_deg[NUM_GRAPHS][ROW_CODES];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
    for (genvar r = 0; r < int'(ROW_CODES); r++) begin : g_deg
      if (r < int'(MAX_ROWS)) begin : g_row
        assign kernel_deg[g][r] = ROW_KERNEL_DEG[g][r];
      end else begin : g_none
        assign kernel_deg[g][r] = '0;
      end
    end
  end

  // Drained block
  drain_state_t state_r;
  logic tag_r;
  ym_cb_ctx_t ctx;
  logic side;
  logic [COL_W-1:0] kernel_end_r;
  logic mode_r;
  logic [Z_MAX-1:0] lane_on_r;

  assign ctx = i_blk_ctx[tag_r];
  assign side = i_blk_side[tag_r];

  // Column sequencer
  logic emit_r;
  logic ext_phase_r;
  logic [COL_W-1:0] kcol_r;
  logic [EXT_ROWS-1:0] rem_r;
  logic [EXT_ROWS-1:0] below;
  logic [EXT_ROWS-1:0] first_hot;
  logic [ROW_W-1:0] first_row;
  logic [EXT_ROWS-1:0] rem_next;
  logic kernel_last;

  // Find the lowest remaining extension row
  always_comb begin
    for (int j = 0; j < int'(EXT_ROWS); j++) begin
      below[j] = |(rem_r & ({EXT_ROWS{1'b1}} >> (int'(EXT_ROWS) - j)));
    end
    first_hot = rem_r & ~below;
    first_row = '0;
    for (int j = 0; j < int'(EXT_ROWS); j++) begin
      if (first_hot[j]) first_row = first_row | ROW_W'(j);
    end
    first_row = first_row + ROW_W'(CORE_ROWS);
    rem_next = rem_r & ~first_hot;
  end

  assign kernel_last = (kcol_r == kernel_end_r);

  // Stage registers, index 0 holds the column just emitted
  logic [STAGES-1:0] st_valid_r;
  logic [STAGES-1:0] st_ext_r;
  logic [STAGES-1:0] st_last_r;
  logic [COL_W-1:0] st_col_r [STAGES];
  logic [ROW_W-1:0] st_row_r [STAGES];
  logic [SLOT_W-1:0] st_pos_r [1:POS_STAGE];

  always_ff @(posedge i_clk) begin
    if (rst) begin
      state_r <= DRAIN_IDLE;
      emit_r <= 1'b0;
      ext_phase_r <= 1'b0;
    end else begin
      case (state_r)
        DRAIN_IDLE: begin
          if (i_end_valid) state_r <= DRAIN_SETTLE;
        end
        // Ask for the export once the last writes have landed and the side holds every column
        DRAIN_SETTLE: begin
          if (i_app_idle && i_side_complete[side]) state_r <= DRAIN_REQ;
        end
        DRAIN_REQ: begin
          if (i_soft_grant) begin
            state_r <= DRAIN_RUN;
            emit_r <= 1'b1;
            ext_phase_r <= 1'b0;
          end
        end
        default: begin
          if (emit_r && (ext_phase_r ? (rem_next == '0) : (kernel_last && (rem_r == '0)))) emit_r <= 1'b0;
          if (emit_r && !ext_phase_r && kernel_last) ext_phase_r <= 1'b1;
          if (st_valid_r[REC_STAGE] && st_last_r[REC_STAGE]) state_r <= DRAIN_IDLE;
        end
      endcase
    end
    if ((state_r == DRAIN_IDLE) && i_end_valid) tag_r <= i_end_tag;
    if (state_r == DRAIN_SETTLE) begin
      kernel_end_r <= NUM_KERNEL_COLS[ctx.bg2] - 1'b1;
      mode_r <= ctx.soft_mode;
      for (int l = 0; l < int'(Z_MAX); l++) lane_on_r[l] <= ZC_W'(l) < ctx.zc;
    end
    if ((state_r == DRAIN_REQ) && i_soft_grant) begin
      kcol_r <= COL_W'(2);
      rem_r <= active_r[tag_r] & EXT_ROWS'((64'(1) << (NUM_ROWS[ctx.bg2] - ROW_W'(CORE_ROWS))) - 1);
    end else if (emit_r && !ext_phase_r) begin
      kcol_r <= kcol_r + 1'b1;
    end else if (emit_r) begin
      rem_r <= rem_next;
    end
  end

  // Emit one column a cycle, the kernel columns first
  always_ff @(posedge i_clk) begin
    if (rst) begin
      st_valid_r <= '0;
    end else begin
      st_valid_r <= {st_valid_r[STAGES-2:0], emit_r};
    end
    st_ext_r <= {st_ext_r[STAGES-2:0], ext_phase_r};
    st_last_r <= {st_last_r[STAGES-2:0], ext_phase_r ? (rem_next == '0) : (kernel_last && (rem_r == '0))};
    st_col_r[0] <= ext_phase_r ? (NUM_KERNEL_COLS[ctx.bg2] + COL_W'(first_row) - COL_W'(CORE_ROWS)) : kcol_r;
    st_row_r[0] <= first_row;
    for (int i = 1; i < int'(STAGES); i++) begin
      st_col_r[i] <= st_col_r[i-1];
      st_row_r[i] <= st_row_r[i-1];
    end
  end

  // The extension column sits in the slot after the row's kernel columns
  always_ff @(posedge i_clk) begin
    st_pos_r[1] <= kernel_deg[ctx.bg2][st_row_r[0]];
    for (int i = 2; i <= int'(POS_STAGE); i++) st_pos_r[i] <= st_pos_r[i-1];
  end

  // Pass every drained column at rotation 0. Every extension circulant of both base
  // graphs has shift 0 (checked in simulation below), so the row frame of an extension
  // column is already its natural order.
  logic [ZC_W-1:0] up_shift_r;

  always_ff @(posedge i_clk) begin
    up_shift_r <= ctx.zc;
  end

  // Record read, then the kernel or extension column through the APP read stage
  assign o_rec_re = st_valid_r[REC_STAGE] && st_ext_r[REC_STAGE] && !rst;
  assign o_rec_row = st_row_r[REC_STAGE];
  assign o_rec_tag = tag_r;
  assign o_rec_pos = st_pos_r[POS_STAGE];

  assign o_rd_valid = st_valid_r[RD_STAGE] && !rst;
  assign o_rd_ext = st_ext_r[RD_STAGE];
  assign o_rd_col = st_col_r[RD_STAGE];
  assign o_rd_tag = tag_r;
  assign o_rd_shift = '0;
  assign o_rd_up_shift = up_shift_r;

  // Channel values arrive with the rotated data
  assign o_ch_rd0_en = st_valid_r[CH_STAGE] && !st_ext_r[CH_STAGE] && !rst;
  assign o_ch_rd0_side = side;
  assign o_ch_rd0_col = st_col_r[CH_STAGE] - COL_W'(2);
  assign o_ch_rd1_en = st_valid_r[CH_STAGE] && st_ext_r[CH_STAGE] && !rst;
  assign o_ch_rd1_side = side;
  assign o_ch_rd1_col = st_col_r[CH_STAGE] - COL_W'(2);

  // Form the exported value: APP or ch + c2v, or their extrinsic parts
  function automatic logic [LLR_W-1:0] sat_sum(input logic signed [APP_W-1:0] a,
                                               input logic signed [APP_W-1:0] b);
    logic signed [APP_W:0] sum;
    sum = (APP_W + 1)'(a) + (APP_W + 1)'(b);
    if (sum > (APP_W + 1)'(LLR_MAX)) return LLR_W'(LLR_MAX);
    if (sum < -(APP_W + 1)'(LLR_MAX)) return LLR_W'(-LLR_MAX);
    return sum[LLR_W-1:0];
  endfunction

  logic col_valid_r;
  logic [Z_MAX*LLR_W-1:0] col_data_r;
  logic [COL_W-1:0] col_index_r;
  logic col_last_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      col_valid_r <= 1'b0;
    end else begin
      col_valid_r <= st_valid_r[DATA_STAGE];
    end
    col_index_r <= st_col_r[DATA_STAGE];
    col_last_r <= st_last_r[DATA_STAGE];
    for (int l = 0; l < int'(Z_MAX); l++) begin
      logic signed [APP_W-1:0] value;
      logic signed [APP_W-1:0] ch;
      value = i_rd_data[l*APP_W+:APP_W];
      ch = st_ext_r[DATA_STAGE] ? APP_W'($signed(i_ch_rd1_data[l*CH_W+:CH_W])) :
                                  APP_W'($signed(i_ch_rd0_data[l*CH_W+:CH_W]));
      if (!lane_on_r[l]) begin
        col_data_r[l*LLR_W+:LLR_W] <= '0;
      end else if (mode_r) begin
        col_data_r[l*LLR_W+:LLR_W] <= st_ext_r[DATA_STAGE] ? value : sat_sum(value, -ch);
      end else begin
        col_data_r[l*LLR_W+:LLR_W] <= st_ext_r[DATA_STAGE] ? sat_sum(value, ch) : value;
      end
    end
  end

  assign o_col_valid = col_valid_r && !rst;
  assign o_col_data = col_data_r;
  assign o_col_index = col_index_r;
  assign o_col_last = col_last_r;

  // The next block may start once no read of the drain can meet one of its own. Its first
  // circulant issues at least four cycles after the scheduler sees this, past the last
  // channel read of the drain.
  assign o_done = st_valid_r[REC_STAGE] && st_last_r[REC_STAGE] && !rst;

  // Hand the side back after the last channel read
  assign o_release = st_valid_r[DATA_STAGE] && st_last_r[DATA_STAGE] && !rst;
  assign o_release_side = side;

  assign o_soft_req = (state_r == DRAIN_REQ) && !rst;
  assign o_soft_ctx = ctx;
  assign o_busy = (state_r != DRAIN_IDLE) || (|st_valid_r) || col_valid_r;

`ifndef SYNTHESIS
  initial begin
    for (int g = 0; g < int'(NUM_GRAPHS); g++) begin
      for (int set = 0; set < int'(NUM_SETS); set++) begin
        for (int r = CORE_ROWS; r < int'(NUM_ROWS[g]); r++) begin
          a_ext_shift_zero : assert (ROW_SHIFT[g][set][r][ROW_KERNEL_DEG[g][r]] == '0);
        end
      end
    end
  end

  // A grant comes only while the request is up, and the request holds until granted
  a_grant_req :
  assert property (@(posedge i_clk) disable iff (rst) i_soft_grant |-> o_soft_req);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (rst) o_soft_req && !i_soft_grant |=> o_soft_req);
  // One block at a time, and only one ended while none drains
  a_end_idle :
  assert property (@(posedge i_clk) disable iff (rst) i_end_valid |-> (state_r == DRAIN_IDLE));
  a_end_soft :
  assert property (@(posedge i_clk) disable iff (rst) i_end_valid |-> i_blk_ctx[i_end_tag].soft_en);
  // No block starts from the end of a soft_en block until its drain is done
  a_no_start :
  assert property (@(posedge i_clk) disable iff (rst) i_blk_start |-> (state_r == DRAIN_IDLE) && !i_end_valid);
  // Columns leave in ascending order, one a cycle, from column 2 to the last
  a_cols_ascending :
  assert property (@(posedge i_clk) disable iff (rst)
    o_col_valid && !o_col_last |=> o_col_valid && (o_col_index > $past(
      o_col_index
  )));
  a_first_col :
  assert property (@(posedge i_clk) disable iff (rst) o_col_valid && !$past(
      o_col_valid
  ) |-> (o_col_index == COL_W'(2)));
  a_col_range :
  assert property (@(posedge i_clk) disable iff (rst)
    o_col_valid |-> (o_col_index < NUM_KERNEL_COLS[ctx.bg2] + COL_W'(NUM_ROWS[ctx.bg2]) - COL_W'(CORE_ROWS)));
  // Extension columns are read only from a complete side
  a_side_complete :
  assert property (@(posedge i_clk) disable iff (rst) o_ch_rd1_en |-> i_side_complete[side]);
`endif

endmodule
