// Scheduler block end and side release

module ym_sched_end
  import ym_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Generator events
  input  logic i_start,
  input  logic [SLOT_IDX_W-1:0] i_start_slot,
  input  logic [BLK_AFTER_W-1:0] i_start_after,
  input  logic i_tag,
  input  logic i_layer_end,
  input  logic i_last,
  input  logic i_blk_end,
  input  logic i_drop,
  input  logic i_soft,
  input  logic [ITER_CNT_W-1:0] i_iter,
  input  logic i_budget_stop,

  // Block parameter bank
  input  ym_cb_ctx_t i_blk_ctx [2],
  input  logic i_blk_side [2],

  // Table stages and issue
  input  logic i_rom_valid,
  input  logic i_rom_tag,
  input  logic i_mod_valid,
  input  logic i_mod_tag,
  input  logic i_iss_valid,
  input  logic i_iss_tag,
  input  logic i_fire,
  input  logic i_iss_blk_last,

  // Termination and drain
  input  logic i_flush_valid,
  input  logic i_flush_tag,
  input  logic i_verdict_valid,
  input  logic i_verdict_tag,
  input  logic i_drain_done,
  output logic [1:0] o_flush,
  output logic [1:0] o_verdict,
  output logic o_soft_hold,
  output logic o_drop_wait,

  // Budget reports
  output logic [1:0] o_stop,
  output logic [ITER_CNT_W-1:0] o_stop_iter [2],
  output logic [SLOT_IDX_W-1:0] o_budget_slot,
  output logic o_budget_start,
  output logic [BLK_AFTER_W-1:0] o_budget_after,

  // Side release and soft-output drain
  output logic o_dec_release,
  output logic o_dec_release_side,
  output logic o_soft_end,
  output logic o_soft_end_tag
);

  logic rst;

  logic [1:0] flush_r;
  logic [1:0] verdict_r;
  logic soft_hold_r;
  logic [1:0] stop_r;
  logic [ITER_CNT_W-1:0] stop_iter_r [2];
  logic [SLOT_IDX_W-1:0] budget_slot_r;
  logic budget_start_r;
  logic [BLK_AFTER_W-1:0] budget_after_r;

  logic [1:0] release_pipe_r;
  logic [1:0] release_side_r;
  logic [1:0] release_soft_r;
  logic [1:0] release_tag_r;
  logic drop_wait_r;
  logic drop_tag_r;
  logic drop_side_r;
  logic drop_done;

  assign rst = !i_rst_n || i_srst_clear;

  // Report the stopped iteration to the termination unit, which may already hold the
  // queue entry of the last layer
  always_ff @(posedge i_clk) begin
    if (rst) begin
      stop_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (i_start && (1'(t) == !i_tag)) stop_r[t] <= 1'b0;
        else if (i_budget_stop && (1'(t) == i_tag)) stop_r[t] <= 1'b1;
      end
    end
    if (i_budget_stop) stop_iter_r[i_tag] <= i_iter;
  end

  // Report each block start to the waiting counts. A block in the holding register has not
  // started, so it still counts as waiting for the block being decoded.
  always_ff @(posedge i_clk) begin
    if (rst) begin
      budget_start_r <= 1'b0;
      budget_slot_r <= '0;
      budget_after_r <= '0;
    end else begin
      budget_start_r <= i_start;
      if (i_start) begin
        budget_slot_r <= i_start_slot;
        budget_after_r <= i_start_after;
      end
    end
  end

  assign o_stop = stop_r;
  assign o_stop_iter = stop_iter_r;
  assign o_budget_slot = budget_slot_r;
  assign o_budget_start = budget_start_r;
  assign o_budget_after = budget_after_r;

  // Hold early-termination requests until the layer boundary
  always_ff @(posedge i_clk) begin
    if (rst) begin
      flush_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (i_start && (1'(t) == !i_tag)) flush_r[t] <= 1'b0;
        else if (i_flush_valid && (i_flush_tag == 1'(t))) flush_r[t] <= 1'b1;
      end
    end
  end

  // Track the verdict of each iteration of a block until the next iteration is generated
  always_ff @(posedge i_clk) begin
    if (rst) begin
      verdict_r <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (i_start && (1'(t) == !i_tag)) verdict_r[t] <= 1'b0;
        else if (i_layer_end && i_last && (1'(t) == i_tag)) verdict_r[t] <= 1'b0;
        else if (i_verdict_valid && (i_verdict_tag == 1'(t))) verdict_r[t] <= 1'b1;
      end
    end
  end

  // Keep the next block out from the end of a soft_en block to the end of its drain
  always_ff @(posedge i_clk) begin
    if (rst) begin
      soft_hold_r <= 1'b0;
    end else if ((i_blk_end || i_drop) && i_soft) begin
      soft_hold_r <= 1'b1;
    end else if (i_drain_done) begin
      soft_hold_r <= 1'b0;
    end
  end

  assign o_flush = flush_r;
  assign o_verdict = verdict_r;
  assign o_soft_hold = soft_hold_r;

  // Wait for the circulants of a block that ended in a hold to leave the table stages
  always_ff @(posedge i_clk) begin
    if (rst) begin
      drop_wait_r <= 1'b0;
    end else if (i_drop) begin
      drop_wait_r <= 1'b1;
    end else if (drop_done) begin
      drop_wait_r <= 1'b0;
    end
    if (i_drop) begin
      drop_tag_r <= i_tag;
      drop_side_r <= i_blk_side[i_tag];
    end
  end

  assign drop_done = drop_wait_r && !(i_rom_valid && (i_rom_tag == drop_tag_r)) &&
                     !(i_mod_valid && (i_mod_tag == drop_tag_r)) &&
                     !(i_iss_valid && (i_iss_tag == drop_tag_r));
  assign o_drop_wait = drop_wait_r;

  // Release the side two cycles after the block's last read. A soft_en block instead hands
  // itself to the drain, which releases the side after its last read.
  always_ff @(posedge i_clk) begin
    if (rst) begin
      release_pipe_r <= '0;
    end else begin
      release_pipe_r <= {release_pipe_r[0], (i_fire && i_iss_blk_last) || drop_done};
    end
    release_side_r <= {release_side_r[0], drop_done ? drop_side_r : i_blk_side[i_iss_tag]};
    release_tag_r <= {release_tag_r[0], drop_done ? drop_tag_r : i_iss_tag};
    release_soft_r <= {release_soft_r[0], i_blk_ctx[drop_done ? drop_tag_r : i_iss_tag].soft_en};
  end

  assign o_dec_release = release_pipe_r[1] && !release_soft_r[1] && !rst;
  assign o_dec_release_side = release_side_r[1];
  assign o_soft_end = release_pipe_r[1] && release_soft_r[1] && !rst;
  assign o_soft_end_tag = release_tag_r[1];

`ifndef SYNTHESIS
  // No block starts while an ended soft_en block waits for its drain
  a_soft_no_start :
  assert property (@(posedge i_clk) disable iff (rst) i_start |-> !soft_hold_r);
  a_soft_end_once :
  assert property (@(posedge i_clk) disable iff (rst) o_soft_end |-> soft_hold_r);
  // A side is released once per block
  a_release_once :
  assert property (@(posedge i_clk) disable iff (rst) !(drop_done && i_fire && i_iss_blk_last));
`endif

endmodule
