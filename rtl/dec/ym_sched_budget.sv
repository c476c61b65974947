// Iteration bound and deadline comparison of the scheduler

module ym_sched_budget
  import ym_pkg::*;
  import ym_bg_pkg::*;
#(
  parameter bit DUAL_ISSUE = 1'b0
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Block being generated
  input  logic i_start,
  input  logic i_active,
  input  logic i_tag,
  input  logic i_bg2,
  input  logic [MAX_ROWS-1:0] i_act,
  input  logic [TIME_W-1:0] i_deadline,
  input  logic i_soft_en,
  input  logic i_early_term,

  // Time and the reserve of the blocks still waiting
  input  logic [TIME_W-1:0] i_time,
  input  logic [RESV_W-1:0] i_reserve,
  output logic o_fits,

  // First circulant of each iteration at issue
  input  logic i_iter_mark,
  input  logic i_mark_pre,
  input  logic i_mark_tag,
  input  logic [ITER_CNT_W-1:0] i_mark_iter,
  output logic [15:0] o_iter_cycles
);

  localparam int unsigned POS_SPAN = 1 << ROW_W;
  localparam int unsigned SUM_GROUPS = 6;
  localparam int unsigned SUM_SPAN = (MAX_ROWS + SUM_GROUPS - 1) / SUM_GROUPS;
  localparam int unsigned SPAN_W = 16;

  logic rst;

  assign rst = !i_rst_n || i_srst_clear;

  // Cost of each layer position in T_iter, after an active and after an inactive position,
  // from the stall tables of the build's schedule. Position 0 is charged the wrap count of
  // the row at the last active position instead.
  localparam int unsigned SCHEDULE = DUAL_ISSUE ? 1 : 0;

  logic [T_ITER_W-1:0] pos_cost_near [NUM_GRAPHS][POS_SPAN];
  logic [T_ITER_W-1:0] pos_cost_far [NUM_GRAPHS][POS_SPAN];
  logic [STALL_W-1:0] pos_wrap [NUM_GRAPHS][POS_SPAN];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_pos_graph
    for (genvar p = 0; p < int'(POS_SPAN); p++) begin : g_pos
      if (p < int'(NUM_ROWS[g])) begin : g_used
        assign pos_wrap[g][p] = ITER_STALL_WRAP[SCHEDULE][g][LAYER_ROW[g][p]];
        if (p == 0) begin : g_first
          assign pos_cost_near[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]);
          assign pos_cost_far[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]);
        end else begin : g_later
          assign pos_cost_near[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]) +
                                       T_ITER_W'(ITER_STALL_NEAR[SCHEDULE][g][LAYER_ROW[g][p]]);
          assign pos_cost_far[g][p] = T_ITER_W'(ROW_DEG[g][LAYER_ROW[g][p]]) +
                                      T_ITER_W'(ITER_STALL_FAR[SCHEDULE][g][LAYER_ROW[g][p]]);
        end
      end else begin : g_unused
        assign pos_wrap[g][p] = '0;
        assign pos_cost_near[g][p] = '0;
        assign pos_cost_far[g][p] = '0;
      end
    end
  end

  // Iteration bound of the block being generated. The active positions are latched at the
  // block start, so the bound is ready three cycles later, long before the first decision.
  logic [T_ITER_W-1:0] cost_part_r [SUM_GROUPS];
  logic [T_ITER_W-1:0] cost_sum_r;
  logic [MAX_ROWS-1:0] last_hot_r;
  logic [STALL_W-1:0] wrap_r;
  logic [2:0] cost_step_r;
  logic [T_ITER_W-1:0] t_iter_r [2];
  logic [SUM_GROUPS*SUM_SPAN-1:0] cost_act;
  logic [SUM_GROUPS*SUM_SPAN-1:0] cost_prev;

  assign cost_act = (SUM_GROUPS * SUM_SPAN)'(i_act);
  assign cost_prev = (SUM_GROUPS * SUM_SPAN)'({i_act[MAX_ROWS-2:0], 1'b0});

  // Add the costs of the active positions in groups
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < int'(SUM_GROUPS); j++) begin
      logic [T_ITER_W-1:0] part;
      part = '0;
      for (int i = 0; i < int'(SUM_SPAN); i++) begin
        if (cost_act[j*SUM_SPAN+i]) begin
          part = part + (cost_prev[j*SUM_SPAN+i] ? pos_cost_near[i_bg2][j*SUM_SPAN+i] :
                                                   pos_cost_far[i_bg2][j*SUM_SPAN+i]);
        end
      end
      cost_part_r[j] <= part;
    end
  end

  // Mark the last active position
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      last_hot_r[p] <= (i_act >> p) == MAX_ROWS'(1);
    end
  end

  // Add the group sums and select the wrap count
  always_ff @(posedge i_clk) begin
    logic [T_ITER_W-1:0] sum;
    logic [STALL_W-1:0] wrap;
    sum = '0;
    for (int j = 0; j < int'(SUM_GROUPS); j++) sum = sum + cost_part_r[j];
    cost_sum_r <= sum;
    wrap = '0;
    for (int p = 0; p < int'(MAX_ROWS); p++) begin
      if (last_hot_r[p]) wrap = wrap | pos_wrap[i_bg2][p];
    end
    wrap_r <= wrap;
  end

  // Store the bound under the block's tag. A soft_en block with early termination also waits
  // for each verdict before its next iteration.
  always_ff @(posedge i_clk) begin
    if (rst) begin
      cost_step_r <= '0;
    end else begin
      cost_step_r <= {cost_step_r[1:0], i_start};
    end
    if (cost_step_r[2]) begin
      t_iter_r[i_tag] <= cost_sum_r + T_ITER_W'(wrap_r) +
                         ((i_soft_en && i_early_term) ? T_ITER_W'(T_SOFT_WAIT) : '0);
    end
  end

  // Deadline comparison, evaluated every cycle for the block being generated, with registered
  // operands, a carry-save tree and one carry-propagate add. TIME, T_iter and the reserve enter
  // inverted, so their three carry-ins of one are folded into the tail constant.
  localparam logic [TIME_W-1:0] TAIL_TERM = TIME_W'(3) - TIME_W'(T_TAIL);
  localparam logic [TIME_W-1:0] TAIL_TERM_SOFT = TIME_W'(3) - TIME_W'(T_TAIL_SOFT);

  logic [TIME_W-1:0] cmp_deadline_r;
  logic [TIME_W-1:0] cmp_time_r;
  logic [T_ITER_W-1:0] cmp_iter_r;
  logic [RESV_W-1:0] cmp_reserve_r;
  logic [TIME_W-1:0] cmp_tail_r;
  logic [TIME_W-1:0] slack;
  logic fits_r;

  always_ff @(posedge i_clk) begin
    cmp_deadline_r <= i_deadline;
    cmp_time_r <= i_time;
    cmp_iter_r <= t_iter_r[i_tag];
    cmp_reserve_r <= i_reserve;
    cmp_tail_r <= i_soft_en ? TAIL_TERM_SOFT : TAIL_TERM;
  end

  // Compress five terms to two
  always_comb begin
    logic [TIME_W-1:0] term [5];
    logic [TIME_W-1:0] sum_a;
    logic [TIME_W-1:0] carry_a;
    logic [TIME_W-1:0] sum_b;
    logic [TIME_W-1:0] carry_b;
    logic [TIME_W-1:0] sum_c;
    logic [TIME_W-1:0] carry_c;
    term[0] = cmp_deadline_r;
    term[1] = ~cmp_time_r;
    term[2] = ~TIME_W'(cmp_iter_r);
    term[3] = ~TIME_W'(cmp_reserve_r);
    term[4] = cmp_tail_r;
    sum_a = term[0] ^ term[1] ^ term[2];
    carry_a = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
    sum_b = term[3] ^ term[4] ^ sum_a;
    carry_b = ((term[3] & term[4]) | (term[3] & sum_a) | (term[4] & sum_a)) << 1;
    sum_c = carry_a ^ carry_b ^ sum_b;
    carry_c = ((carry_a & carry_b) | (carry_a & sum_b) | (carry_b & sum_b)) << 1;
    slack = sum_c + carry_c;
  end

  always_ff @(posedge i_clk) begin
    if (rst) begin
      fits_r <= 1'b1;
    end else begin
      fits_r <= !slack[TIME_W-1];
    end
  end

  assign o_fits = fits_r;

  // Length of the last full iteration followed by another iteration of its block
  logic mark_valid_r;
  logic mark_full_r;
  logic mark_tag_r;
  logic [ITER_CNT_W-1:0] mark_iter_r;
  logic [SPAN_W-1:0] span_r;
  logic [SPAN_W-1:0] iter_cycles_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      mark_valid_r <= 1'b0;
      span_r <= '0;
    end else if (i_iter_mark) begin
      mark_valid_r <= 1'b1;
      span_r <= SPAN_W'(1);
    end else if (span_r != '1) begin
      span_r <= span_r + 1'b1;
    end
    if (i_iter_mark) begin
      mark_full_r <= !i_mark_pre;
      mark_tag_r <= i_mark_tag;
      mark_iter_r <= i_mark_iter;
    end
  end

  // Keep the status across a soft reset, which drops only the blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_cycles_r <= '0;
    end else if (i_iter_mark && mark_valid_r && mark_full_r && !i_srst_clear &&
                 (mark_tag_r == i_mark_tag) && (i_mark_iter == mark_iter_r + 1'b1)) begin
      iter_cycles_r <= span_r;
    end
  end

  assign o_iter_cycles = iter_cycles_r;

`ifndef SYNTHESIS
  // Exactly one position supplies the wrap count of the bound
  logic [2:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (rst || i_start) settle_r <= '0;
    else if (settle_r != '1) settle_r <= settle_r + 1'b1;
  end

  a_wrap_one_position :
  assert property (@(posedge i_clk) disable iff (rst) i_active && |settle_r |-> $onehot(last_hot_r));
`endif

endmodule
