// HARQ header writes and transport-block outcome

module ym_harq_commit
  import ym_pkg::*;
  import ym_harq_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Slot table
  input  logic [1:0] i_valid,
  input  logic i_alloc,
  input  logic i_alloc_slot,
  input  logic [1:0] i_harq_en,
  input  logic [1:0] i_desc_err,
  input  logic [TAG_W-1:0] i_tag [2],
  input  logic [BADDR_W-1:0] i_base [2],
  input  logic [BADDR_W-17:0] i_base_inc [2],
  input  logic [5:0] i_map_beats [2],

  // Stage state of each slot
  input  logic [1:0] i_hdr_done,
  input  logic [1:0] i_hdr_err,
  input  logic [1:0] i_rd_passed,
  input  logic [1:0] i_rd_err,
  input  logic [1:0] i_cmb_passed,
  input  logic [1:0] i_cmb_written,

  // Data bursts closed by the write buffer
  input  logic i_burst_closed,
  input  logic i_burst_slot,

  // Header write request toward the AW arbiter
  output logic o_hw_req,
  output logic o_hw_slot,
  output logic o_hw_map,
  output logic o_hw_commit,
  output logic [5:0] o_hw_first,
  output logic [BADDR_W-1:0] o_hw_beat,
  output logic [4:0] o_hw_len,
  output logic [1:0] o_upd [2],

  // Write address grants and write responses
  input  logic i_aw_hdr_grant,
  input  logic i_aw_data_grant,
  input  logic i_aw_drop,
  input  logic i_awd_slot,
  input  logic i_b_take,
  input  logic [1:0] i_b_kind,
  input  logic i_b_slot,
  input  logic i_b_err,

  // Transport-block outcome and slot release
  output logic o_done_valid,
  input  logic i_done_ready,
  output ym_tb_done_t o_done,
  output logic o_done_ptr,
  output logic [1:0] o_release
);

  logic clr;
  assign clr = i_clr;

  // Write progress of each slot
  logic [1:0] upd_r [2];
  logic [5:0] fin_issued_r [2];
  logic [OUT_W-1:0] fin_out_r [2];
  logic [1:0] fin_err_r;
  logic [1:0] commit_r [2];
  logic [1:0] wr_err_r;
  logic [PEND_W-1:0] pend_r [2];
  logic [OUT_W-1:0] slot_wr_out_r [2];
  logic done_ptr_r;

  logic done_take;
  logic [1:0] slot_free;

  assign done_take = o_done_valid && i_done_ready;
  assign slot_free = done_take ? (2'b01 << done_ptr_r) : 2'b00;

  // Header writes: maps and VALID of the oldest slot first, then UPDATING in
  // age order. The maps go out once every data write of the slot had an OKAY
  // response, and beat 0 as VALID once every map burst had one, so a failed
  // map burst never leaves a VALID beat 0 over old maps.
  logic d;
  logic wb_ok;
  logic map_req;
  logic commit_req;
  logic upd_req_d;
  logic upd_req_o;
  logic hw_req_nxt;
  logic hw_slot_nxt;
  logic [5:0] hw_first_nxt;
  logic [BADDR_W-1:0] hw_beat_nxt;
  logic hw_req_r;
  logic hw_slot_r;
  logic hw_map_r;
  logic hw_commit_r;
  logic [5:0] hw_first_r;
  logic [BADDR_W-1:0] hw_beat_r;
  logic [4:0] hw_len_r;

  assign d = done_ptr_r;
  assign wb_ok = i_valid[d] && i_harq_en[d] && !i_desc_err[d] && i_cmb_written[d]
                 && (pend_r[d] == '0) && (upd_r[d] == STEP_OK) && !wr_err_r[d];
  assign map_req = wb_ok && (fin_issued_r[d] != i_map_beats[d]);
  assign commit_req = wb_ok && (fin_issued_r[d] == i_map_beats[d]) && (fin_out_r[d] == '0)
                      && !fin_err_r[d] && (commit_r[d] == STEP_NONE);
  assign upd_req_d = i_valid[d] && i_harq_en[d] && !i_desc_err[d] && i_hdr_done[d]
                     && (upd_r[d] == STEP_NONE);
  assign upd_req_o = i_valid[!d] && i_harq_en[!d] && !i_desc_err[!d] && i_hdr_done[!d]
                     && (upd_r[!d] == STEP_NONE);
  assign hw_req_nxt = map_req || commit_req || upd_req_d || upd_req_o;
  assign hw_slot_nxt = (map_req || commit_req || upd_req_d) ? d : !d;
  assign hw_first_nxt = map_req ? fin_issued_r[d] + 1'b1 : 6'd0;
  assign hw_beat_nxt = beat_at(i_base[hw_slot_nxt], i_base_inc[hw_slot_nxt], 16'(hw_first_nxt));

  // Register the header write request; a grant drops it for one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hw_req_r <= 1'b0;
    end else begin
      hw_req_r <= hw_req_nxt && !i_aw_hdr_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    hw_slot_r <= hw_slot_nxt;
    hw_map_r <= map_req;
    hw_commit_r <= commit_req;
    hw_first_r <= hw_first_nxt;
    hw_beat_r <= hw_beat_nxt;
    hw_len_r <= map_req ? burst_len(i_map_beats[d] - fin_issued_r[d], hw_beat_nxt[3:0]) : 5'd1;
  end

  assign o_hw_req = hw_req_r;
  assign o_hw_slot = hw_slot_r;
  assign o_hw_map = hw_map_r;
  assign o_hw_commit = hw_commit_r;
  assign o_hw_first = hw_first_r;
  assign o_hw_beat = hw_beat_r;
  assign o_hw_len = hw_len_r;
  assign o_upd = upd_r;

  // Transport-block outcome, in order
  logic done_valid_r;
  ym_tb_done_t done_r;
  logic stages_passed;
  logic done_ready;
  logic done_err;

  // Report a slot only after the read and combine stages have moved past it,
  // a skipped slot included. A stage that marks a slot in the cycle the slot is
  // released would otherwise leave the mark to the next transport block.
  assign stages_passed = i_hdr_done[d] && i_rd_passed[d] && i_cmb_passed[d] && i_cmb_written[d];
  assign done_ready = i_valid[d] && !done_valid_r && stages_passed && (
      i_desc_err[d]
      || !i_harq_en[d]
      || ((pend_r[d] == '0)
          && ((upd_r[d] == STEP_ERR)
              || ((upd_r[d] == STEP_OK) && wr_err_r[d])
              || ((upd_r[d] == STEP_OK) && (fin_issued_r[d] == i_map_beats[d])
                  && (fin_out_r[d] == '0) && (fin_err_r[d] || (commit_r[d] == STEP_OK))))));
  assign done_err = i_harq_en[d] && !i_desc_err[d]
                    && (i_hdr_err[d] || i_rd_err[d] || (upd_r[d] == STEP_ERR) || wr_err_r[d]
                        || fin_err_r[d]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      done_valid_r <= 1'b0;
    end else if (done_ready) begin
      done_valid_r <= 1'b1;
    end else if (i_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_ready) begin
      done_r.tag <= i_tag[d];
      done_r.err <= done_err;
      done_r.tb_crc_ok <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      done_ptr_r <= 1'b0;
    end else if (done_take) begin
      done_ptr_r <= !done_ptr_r;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_done_ptr = done_ptr_r;
  assign o_release = slot_free;

  // Per-slot write progress
  logic aw_slot;
  assign aw_slot = i_aw_hdr_grant ? hw_slot_r : i_awd_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      fin_err_r <= '0;
      wr_err_r <= '0;
      for (int s = 0; s < 2; s++) begin
        upd_r[s] <= STEP_NONE;
        commit_r[s] <= STEP_NONE;
        fin_issued_r[s] <= '0;
        fin_out_r[s] <= '0;
        pend_r[s] <= '0;
        slot_wr_out_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        // Release
        if (slot_free[s]) begin
          fin_err_r[s] <= 1'b0;
          wr_err_r[s] <= 1'b0;
          upd_r[s] <= STEP_NONE;
          commit_r[s] <= STEP_NONE;
          fin_issued_r[s] <= '0;
        end

        // Header writes; a final response with the VALID write out is its own,
        // because that write waits for every map response
        if (i_aw_hdr_grant && (hw_slot_r == 1'(s))) begin
          if (hw_map_r) fin_issued_r[s] <= fin_issued_r[s] + 6'(hw_len_r);
          else if (hw_commit_r) commit_r[s] <= STEP_OUT;
          else upd_r[s] <= STEP_OUT;
        end
        if (i_b_take && (i_b_slot == 1'(s))) begin
          if (i_b_kind == KIND_UPD) upd_r[s] <= i_b_err ? STEP_ERR : STEP_OK;
          if (i_b_kind == KIND_FINAL && i_b_err) fin_err_r[s] <= 1'b1;
          if (i_b_kind == KIND_FINAL && (commit_r[s] == STEP_OUT)) begin
            commit_r[s] <= i_b_err ? STEP_ERR : STEP_OK;
          end
          if (i_b_kind == KIND_DATA && i_b_err) wr_err_r[s] <= 1'b1;
        end
        fin_out_r[s] <= fin_out_r[s]
                        + OUT_W'(i_aw_hdr_grant && (hw_map_r || hw_commit_r) && (hw_slot_r == 1'(s)))
                        - OUT_W'(i_b_take && (i_b_kind == KIND_FINAL) && (i_b_slot == 1'(s)));

        // Data bursts closed and not yet answered or dropped
        pend_r[s] <= pend_r[s]
                     + PEND_W'(i_burst_closed && (i_burst_slot == 1'(s)))
                     - PEND_W'(i_b_take && (i_b_kind == KIND_DATA) && (i_b_slot == 1'(s)))
                     - PEND_W'(i_aw_drop && (i_awd_slot == 1'(s)));
        slot_wr_out_r[s] <= slot_wr_out_r[s]
                            + OUT_W'((i_aw_hdr_grant || i_aw_data_grant) && (aw_slot == 1'(s)))
                            - OUT_W'(i_b_take && (i_b_slot == 1'(s)));
      end
    end
  end

`ifndef SYNTHESIS
  // No outcome before the transport block's write responses
  a_done_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    done_ready && !clr |-> (slot_wr_out_r[d] == '0) && (pend_r[d] == '0));

  // Error responses seen by each slot since it was allocated
  logic [1:0] sva_data_err_r;
  logic [1:0] sva_any_err_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      sva_data_err_r <= '0;
      sva_any_err_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (slot_free[s]) begin
          sva_data_err_r[s] <= 1'b0;
          sva_any_err_r[s] <= 1'b0;
        end
        if (i_b_take && i_b_err && (i_b_slot == 1'(s))) begin
          sva_any_err_r[s] <= 1'b1;
          if (i_b_kind == KIND_DATA) sva_data_err_r[s] <= 1'b1;
        end
      end
    end
  end

  // Maps only behind OKAY data writes, VALID only behind OKAY data and map writes
  a_map_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_aw_hdr_grant && hw_map_r && !clr
      |-> i_cmb_written[hw_slot_r] && (pend_r[hw_slot_r] == '0) && !sva_data_err_r[hw_slot_r]
          && (upd_r[hw_slot_r] == STEP_OK) && (hw_first_r != '0));
  a_valid_after_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_aw_hdr_grant && hw_commit_r && !clr
      |-> i_cmb_written[hw_slot_r] && (pend_r[hw_slot_r] == '0) && (slot_wr_out_r[hw_slot_r] == '0)
          && (fin_issued_r[hw_slot_r] == i_map_beats[hw_slot_r]) && !sva_any_err_r[hw_slot_r]
          && (upd_r[hw_slot_r] == STEP_OK) && (hw_first_r == '0) && (hw_len_r == 5'd1));

  // A slot is released only behind every stage and allocated clean
  a_release_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    done_take && !clr |-> i_hdr_done[d] && i_rd_passed[d] && i_cmb_passed[d] && i_cmb_written[d]);
  a_alloc_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_alloc && !clr |-> (upd_r[i_alloc_slot] == STEP_NONE) && (commit_r[i_alloc_slot] == STEP_NONE)
                        && (fin_issued_r[i_alloc_slot] == '0));

  // Outcome held until taken
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    o_done_valid && !i_done_ready && !clr |=> o_done_valid && $stable(
      o_done
  ));
`endif

endmodule
