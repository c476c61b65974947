// HARQ read and combine sequencing

module ym_harq_seq (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Slot table
  input  logic [1:0] i_valid,
  input  logic [1:0] i_release,
  input  logic [1:0] i_harq_en,
  input  logic [1:0] i_desc_err,
  input  logic [1:0] i_hdr_done,

  // Stored-column reader
  output logic o_rd_start,
  output logic o_rd_slot,
  input  logic i_rd_done,
  input  logic i_rd_err,
  input  logic i_rd_err_slot,

  // Combine
  output logic o_cmb_start,
  output logic o_cmb_slot,
  input  logic i_cmb_done,

  // End marker of a slot behind its last written beat
  input  logic i_tb_end,
  input  logic i_tb_end_slot,

  // Stage state of each slot
  output logic [1:0] o_rd_passed,
  output logic [1:0] o_cmb_passed,
  output logic [1:0] o_cmb_written,
  output logic [1:0] o_rd_err
);

  logic clr;
  assign clr = i_clr;

  logic rd_ptr_r;
  logic cmb_ptr_r;
  logic rd_busy_r;
  logic cmb_busy_r;
  logic [1:0] rd_err_r;
  logic [1:0] cmb_done_r;
  logic [1:0] rd_passed_r;
  logic [1:0] cmb_passed_r;

  // Read engine for stored columns; a slot without HARQ traffic is skipped
  logic rd_eligible;
  logic rd_start;
  logic rd_skip;

  assign rd_eligible = i_valid[rd_ptr_r] && i_hdr_done[rd_ptr_r] && !rd_passed_r[rd_ptr_r]
                       && !rd_busy_r;
  assign rd_start = rd_eligible && i_harq_en[rd_ptr_r] && !i_desc_err[rd_ptr_r];
  assign rd_skip = rd_eligible && !(i_harq_en[rd_ptr_r] && !i_desc_err[rd_ptr_r]);

  // Combine; only a descriptor error skips it
  logic cmb_eligible;
  logic cmb_start;
  logic cmb_skip;

  assign cmb_eligible = i_valid[cmb_ptr_r] && i_hdr_done[cmb_ptr_r] && !cmb_passed_r[cmb_ptr_r]
                        && !cmb_busy_r;
  assign cmb_skip = cmb_eligible && i_desc_err[cmb_ptr_r];
  assign cmb_start = cmb_eligible && !i_desc_err[cmb_ptr_r];

  // Stage pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      rd_ptr_r <= 1'b0;
      cmb_ptr_r <= 1'b0;
      rd_busy_r <= 1'b0;
      cmb_busy_r <= 1'b0;
    end else begin
      if (rd_start) rd_busy_r <= 1'b1;
      if (i_rd_done) begin
        rd_busy_r <= 1'b0;
        rd_ptr_r <= !rd_ptr_r;
      end else if (rd_skip) begin
        rd_ptr_r <= !rd_ptr_r;
      end
      if (cmb_start) cmb_busy_r <= 1'b1;
      if (i_cmb_done) begin
        cmb_busy_r <= 1'b0;
        cmb_ptr_r <= !cmb_ptr_r;
      end else if (cmb_skip) begin
        cmb_ptr_r <= !cmb_ptr_r;
      end
    end
  end

  // Per-slot stage state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      rd_err_r <= '0;
      cmb_done_r <= '0;
      rd_passed_r <= '0;
      cmb_passed_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        // Release
        if (i_release[s]) begin
          rd_err_r[s] <= 1'b0;
          cmb_done_r[s] <= 1'b0;
          rd_passed_r[s] <= 1'b0;
          cmb_passed_r[s] <= 1'b0;
        end

        // Errors of stored-data reads
        if (i_rd_err && (i_rd_err_slot == 1'(s))) rd_err_r[s] <= 1'b1;

        // Stages passed
        if ((i_rd_done || rd_skip) && (rd_ptr_r == 1'(s))) rd_passed_r[s] <= 1'b1;
        if ((i_cmb_done || cmb_skip) && (cmb_ptr_r == 1'(s))) cmb_passed_r[s] <= 1'b1;

        // Combine finished, written beats included
        if (i_cmb_done && (cmb_ptr_r == 1'(s)) && !i_harq_en[s]) cmb_done_r[s] <= 1'b1;
        if (cmb_skip && (cmb_ptr_r == 1'(s))) cmb_done_r[s] <= 1'b1;
        if (i_tb_end && (i_tb_end_slot == 1'(s))) cmb_done_r[s] <= 1'b1;
      end
    end
  end

  assign o_rd_start = rd_start;
  assign o_rd_slot = rd_ptr_r;
  assign o_cmb_start = cmb_start;
  assign o_cmb_slot = cmb_ptr_r;
  assign o_rd_passed = rd_passed_r;
  assign o_cmb_passed = cmb_passed_r;
  assign o_cmb_written = cmb_done_r;
  assign o_rd_err = rd_err_r;

`ifndef SYNTHESIS
  // An engine ends only what it was started on
  a_rd_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) i_rd_done && !clr |-> rd_busy_r);
  a_cmb_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr) i_cmb_done && !clr |-> cmb_busy_r);
`endif

endmodule
