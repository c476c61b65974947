// HARQ header read and flush decision

module ym_harq_hdr_rd
  import ym_pkg::*;
  import ym_harq_pkg::*;
#(
  parameter int unsigned MAP_RAM_DEPTH = 128
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Slot table
  input  logic [1:0] i_valid,
  input  logic [1:0] i_settled,
  input  logic [1:0] i_release,
  input  logic i_done_ptr,
  input  logic [1:0] i_harq_en,
  input  logic [1:0] i_desc_err,
  input  logic [1:0] i_flush_req,
  input  logic [1:0] i_ndi,
  input  logic [1:0] i_bg2,
  input  logic [1:0] i_compand,
  input  logic [CB_IDX_W-1:0] i_num_cb [2],
  input  logic [ZC_W-1:0] i_zc [2],
  input  logic [TBS_W-1:0] i_tbs [2],
  input  logic [BADDR_W-1:0] i_base [2],
  input  logic [BADDR_W-17:0] i_base_inc [2],
  input  logic [5:0] i_hdr_beats [2],

  // Header read request toward the AR arbiter
  output logic o_req,
  output logic o_slot,
  output logic [BADDR_W-1:0] o_beat,
  output logic [4:0] o_len,
  input  logic i_grant,

  // Header beats as they return
  input  logic i_r_valid,
  input  logic i_r_slot,
  input  logic [AXI_DATA_W-1:0] i_r_data,
  input  logic [1:0] i_r_resp,

  // Header outcome of each slot
  output logic o_ptr,
  output logic [1:0] o_done,
  output logic [1:0] o_err,
  output logic [1:0] o_flush,

  // Stored-map RAM write port
  output logic o_map_we,
  output logic [$clog2(MAP_RAM_DEPTH)-1:0] o_map_waddr,
  output logic [4*CB_COLS-1:0] o_map_wdata
);

  localparam int unsigned MAP_AW = $clog2(MAP_RAM_DEPTH);

  logic clr;
  assign clr = i_clr;

  // Progress of each slot
  logic [5:0] hdr_issued_r [2];
  logic [5:0] hdr_rcv_r [2];
  logic [1:0] hdr_done_r;
  logic [1:0] hdr_err_r;
  logic [1:0] flush_r;
  logic [1:0] hdr_state_r [2];
  logic [7:0] hdr_flags_r [2];
  logic [CB_IDX_W-1:0] hdr_c_r [2];
  logic [15:0] hdr_zc_r [2];
  logic [TBS_W-1:0] hdr_a_r [2];
  logic hdr_ptr_r;

  // Header read stage, held by the busy rule
  logic h;
  logic other;
  logic busy;
  logic hdr_skip;
  logic hdr_req_nxt;
  logic [BADDR_W-1:0] hdr_rd_beat_nxt;
  logic hdr_req_r;
  logic hdr_slot_r;
  logic [BADDR_W-1:0] hdr_rd_beat_r;
  logic [4:0] hdr_rd_len_r;

  assign h = hdr_ptr_r;
  assign other = !hdr_ptr_r;
  assign busy = i_valid[other] && (i_done_ptr == other) && i_harq_en[other]
                && !i_desc_err[other] && (i_base[other] == i_base[h]);
  assign hdr_skip = i_valid[h] && !hdr_done_r[h] && (i_desc_err[h] || !i_harq_en[h]);
  assign hdr_req_nxt = i_valid[h] && i_settled[h] && !hdr_done_r[h] && i_harq_en[h]
                       && !i_desc_err[h] && !busy && (hdr_issued_r[h] != i_hdr_beats[h]);
  assign hdr_rd_beat_nxt = beat_at(i_base[h], i_base_inc[h], 16'(hdr_issued_r[h]));

  // Register the header read request; a grant drops it for one cycle so that
  // the next one sees the updated count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hdr_req_r <= 1'b0;
    end else begin
      hdr_req_r <= hdr_req_nxt && !i_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    hdr_slot_r <= h;
    hdr_rd_beat_r <= hdr_rd_beat_nxt;
    hdr_rd_len_r <= burst_len(i_hdr_beats[h] - hdr_issued_r[h], hdr_rd_beat_nxt[3:0]);
  end

  assign o_req = hdr_req_r;
  assign o_slot = hdr_slot_r;
  assign o_beat = hdr_rd_beat_r;
  assign o_len = hdr_rd_len_r;

  // Header beats: beat 0 holds the fields, the others four stored maps each
  logic hdr_beat;
  logic hdr_beat_err;
  logic [5:0] hdr_index;
  logic hdr_last_beat;

  assign hdr_beat = i_r_valid;
  assign hdr_beat_err = (i_r_resp != AXI_RESP_OKAY);
  assign hdr_index = hdr_rcv_r[i_r_slot];
  assign hdr_last_beat = (hdr_index == i_hdr_beats[i_r_slot] - 1'b1);
  assign o_map_we = hdr_beat && (hdr_index != '0);
  assign o_map_waddr = MAP_AW'({i_r_slot, hdr_index - 1'b1});

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      o_map_wdata[j*CB_COLS+:CB_COLS] = i_r_data[j*128+:CB_COLS];
    end
  end

  // Flush unless a valid header matches the job on every stored parameter
  logic hdr_flush;
  assign hdr_flush = hdr_err_r[i_r_slot] || hdr_beat_err
                     || (hdr_state_r[i_r_slot] != HARQ_VALID)
                     || (hdr_flags_r[i_r_slot][2] != i_ndi[i_r_slot])
                     || (hdr_flags_r[i_r_slot][3] != i_bg2[i_r_slot])
                     || (hdr_flags_r[i_r_slot][4] != i_compand[i_r_slot])
                     || (hdr_flags_r[i_r_slot][7:5] != 3'b000)
                     || (hdr_c_r[i_r_slot] != i_num_cb[i_r_slot])
                     || (hdr_zc_r[i_r_slot] != 16'(i_zc[i_r_slot]))
                     || (hdr_a_r[i_r_slot] != i_tbs[i_r_slot])
                     || i_flush_req[i_r_slot];

  // Advance to the next slot once its header is in or skipped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hdr_ptr_r <= 1'b0;
    end else if (hdr_skip || (hdr_beat && hdr_last_beat && (i_r_slot == h))) begin
      hdr_ptr_r <= !hdr_ptr_r;
    end
  end

  // Per-slot progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clr) begin
      hdr_done_r <= '0;
      hdr_err_r <= '0;
      flush_r <= '0;
      for (int s = 0; s < 2; s++) begin
        hdr_issued_r[s] <= '0;
        hdr_rcv_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        // Release
        if (i_release[s]) begin
          hdr_done_r[s] <= 1'b0;
          hdr_err_r[s] <= 1'b0;
          flush_r[s] <= 1'b0;
          hdr_issued_r[s] <= '0;
          hdr_rcv_r[s] <= '0;
        end

        // Skip, issue and receive
        if (i_valid[s] && !hdr_done_r[s] && (h == 1'(s)) && hdr_skip) hdr_done_r[s] <= 1'b1;
        if (i_grant && (hdr_slot_r == 1'(s))) begin
          hdr_issued_r[s] <= hdr_issued_r[s] + 6'(hdr_rd_len_r);
        end
        if (hdr_beat && (i_r_slot == 1'(s))) begin
          hdr_rcv_r[s] <= hdr_rcv_r[s] + 1'b1;
          if (hdr_beat_err) hdr_err_r[s] <= 1'b1;
          if (hdr_last_beat) begin
            hdr_done_r[s] <= 1'b1;
            flush_r[s] <= hdr_flush;
          end
        end
      end
    end
  end

  // Header fields of beat 0
  always_ff @(posedge i_clk) begin
    if (hdr_beat && (hdr_index == '0)) begin
      hdr_state_r[i_r_slot] <= i_r_data[1:0];
      hdr_flags_r[i_r_slot] <= i_r_data[7:0];
      hdr_c_r[i_r_slot] <= i_r_data[15:8];
      hdr_zc_r[i_r_slot] <= i_r_data[31:16];
      hdr_a_r[i_r_slot] <= i_r_data[55:32];
    end
  end

  assign o_ptr = hdr_ptr_r;
  assign o_done = hdr_done_r;
  assign o_err = hdr_err_r;
  assign o_flush = flush_r;

`ifndef SYNTHESIS
  // Busy rule: no header read of a buffer that the older slot still updates
  a_busy_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clr)
    i_grant && !clr |-> !busy || (hdr_slot_r != h));
`endif

endmodule
