// Rate-matcher position selection

module ym_rm_select
  import ym_pkg::*;
  import ym_rm_pkg::*;
#(
  parameter int unsigned LANES = WORD_POS,
  localparam int unsigned COUNT_W = $clog2(LANES + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Block parameters, held from i_start to o_load
  input  logic i_start,
  input  logic i_bg2,
  input  logic [ZC_W-1:0] i_zc,
  input  logic [KP_W-1:0] i_kprime,
  input  logic [NCB_W-1:0] i_ncb,
  input  logic [NCB_W-1:0] i_k0,
  input  logic [E_W-1:0] i_e,
  input  logic [3:0] i_qm,
  output logic o_idle,

  // Walk of the prepared block, once i_go is high
  input  logic i_go,
  output logic o_load,
  output logic o_walking,
  output logic [3:0] o_qm,

  // Runs in de-interleaver row order, one while i_issue_en is high
  input  logic i_issue_en,
  output logic o_issue,
  output logic [NCB_W-1:0] o_run_p,
  output logic [COUNT_W-1:0] o_run_len,
  output logic [COUNT_W-1:0] o_run_lane,
  output logic [2:0] o_run_row,
  output logic o_seg_end,
  output logic o_round_end,
  output logic o_blk_end
);

  localparam int unsigned MAX_ROWS = 8;
  localparam int unsigned POS_W = NCB_W + 1;
  localparam int unsigned GEOM_CYCLES = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEOM,
    ST_STEP,
    ST_DIVIDE,
    ST_ROWS,
    ST_READY
  } state_e;

  state_e state_r;
  logic [2:0] geom_count_r;
  logic [3:0] row_count_r;

  logic [NCB_W-1:0] geom_fs;
  logic [NCB_W-1:0] geom_nf;
  logic [NCB_W-1:0] geom_len;
  logic [NCB_W-1:0] geom_v0;
  logic geom_fs_is_len;
  logic [E_W-1:0] row_len_r;
  logic [NCB_W-1:0] step_r;
  logic [NCB_W-1:0] acc_r;
  ym_rm_pos_t [MAX_ROWS-1:0] row_start_r;

  logic div_start;
  logic div_done;
  logic [NCB_W-1:0] div_remainder;

  // Bits of one row. E / 6 is (E / 2) / 3, an exact division, so it is taken as a
  // product with the inverse of 3 modulo 2^23.
  function automatic logic [E_W-1:0] per_row(input logic [E_W-1:0] e, input logic [3:0] qm);
    logic [E_W-2:0] third;
    third = e[E_W-1:1] * 23'h2A_AAAB;
    case (qm)
      4'd2: return e >> 1;
      4'd4: return e >> 2;
      4'd6: return {1'b0, third};
      4'd8: return e >> 3;
      default: return e;
    endcase
  endfunction

  // Step through geometry, row step and row starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      state_r <= ST_IDLE;
      geom_count_r <= '0;
      row_count_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          geom_count_r <= '0;
          if (i_start) state_r <= ST_GEOM;
        end
        ST_GEOM: begin
          geom_count_r <= geom_count_r + 1'b1;
          if (geom_count_r == 3'(GEOM_CYCLES - 1)) state_r <= ST_STEP;
        end
        ST_STEP: begin
          row_count_r <= '0;
          state_r <= (row_len_r >= E_W'(geom_len)) ? ST_DIVIDE : ST_ROWS;
        end
        ST_DIVIDE: if (div_done) state_r <= ST_ROWS;
        ST_ROWS: begin
          row_count_r <= row_count_r + 1'b1;
          if (row_count_r == i_qm - 1'b1) state_r <= ST_READY;
        end
        ST_READY: if (o_load) state_r <= ST_IDLE;
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Derive filler range, non-filler length and start index
  ym_rm_geom u_geom (
    .i_clk(i_clk),
    .i_bg2(i_bg2),
    .i_zc(i_zc),
    .i_kprime(i_kprime),
    .i_ncb(i_ncb),
    .i_k0(i_k0),
    .o_fs(geom_fs),
    .o_nf(geom_nf),
    .o_len(geom_len),
    .o_v0(geom_v0),
    .o_fs_is_len(geom_fs_is_len)
  );

  always_ff @(posedge i_clk) begin
    row_len_r <= per_row(i_e, i_qm);
  end

  // Reduce the row step modulo the non-filler length, only under heavy repetition
  assign div_start = (state_r == ST_STEP) && (row_len_r >= E_W'(geom_len));

  ym_divider #(
    .DIVIDEND_W(E_W),
    .DIVISOR_W(NCB_W)
  ) u_step_div (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_start(div_start),
    .i_dividend(row_len_r),
    .i_bits(5'(E_W)),
    .i_divisor(geom_len),
    /* verilator lint_off PINCONNECTEMPTY */
    // Only the remainder is used
    .o_busy(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_done(div_done),
    /* verilator lint_off PINCONNECTEMPTY */
    .o_quotient(),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_remainder(div_remainder)
  );

  // Accumulate the row starts, one row per cycle
  always_ff @(posedge i_clk) begin
    logic [POS_W-1:0] sum;
    if (state_r == ST_STEP) begin
      step_r <= NCB_W'(row_len_r);
      acc_r <= geom_v0;
    end else if (state_r == ST_DIVIDE && div_done) begin
      step_r <= div_remainder;
    end else if (state_r == ST_ROWS) begin
      sum = POS_W'(acc_r) + POS_W'(step_r);
      acc_r <= (sum >= POS_W'(geom_len)) ? NCB_W'(sum - POS_W'(geom_len)) : NCB_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_ROWS) row_start_r[row_count_r[2:0]] <= rm_pos_of(acc_r, geom_fs, geom_len);
  end

  assign o_idle = (state_r == ST_IDLE);

  // Walker state and the geometry of the block it walks
  logic walk_active_r;
  logic [NCB_W-1:0] fs_r;
  logic [NCB_W-1:0] nf_r;
  logic [NCB_W-1:0] len_r;
  logic fs_is_len_r;
  logic [3:0] qm_r;
  logic [E_W-1:0] round_left_r;

  logic load;
  logic issue;
  logic last_run;
  logic [2:0] row;
  logic row_end;
  logic blk_end;
  logic [E_W-1:0] next_left;
  logic [COUNT_W-1:0] first_count;
  logic [COUNT_W-1:0] next_count;
  logic seg_load;
  logic [2:0] seg_row;
  logic [COUNT_W-1:0] seg_count;

  // Positions of a row in one round, a whole segment except in the last round
  function automatic logic [COUNT_W-1:0] round_count(input logic [E_W-1:0] left);
    return (left >= E_W'(LANES)) ? COUNT_W'(LANES) : COUNT_W'(left);
  endfunction

  assign load = (state_r == ST_READY) && !walk_active_r && i_go && !i_clr;
  assign first_count = round_count(row_len_r);

  // Load the geometry of the next block
  always_ff @(posedge i_clk) begin
    if (load) begin
      fs_r <= geom_fs;
      nf_r <= geom_nf;
      len_r <= geom_len;
      fs_is_len_r <= geom_fs_is_len;
      qm_r <= i_qm;
    end
  end

  // Move to the next row of the round, or to row 0 of the next round
  assign row_end = (4'(row) == qm_r - 1'b1);
  assign next_left = round_left_r - E_W'(LANES);
  assign blk_end = last_run && row_end && (round_left_r <= E_W'(LANES));
  assign next_count = row_end ? round_count(next_left) : round_count(round_left_r);

  assign issue = walk_active_r && i_issue_en;
  assign seg_load = load || (issue && last_run);
  assign seg_row = (load || row_end) ? '0 : row + 1'b1;
  assign seg_count = load ? first_count : next_count;

  ym_rm_walk #(
    .LANES(LANES)
  ) u_walk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_fs(fs_r),
    .i_nf(nf_r),
    .i_len(len_r),
    .i_fs_is_len(fs_is_len_r),
    .i_rows_load(load),
    .i_rows_start(row_start_r),
    .i_load(seg_load),
    .i_load_row(seg_row),
    .i_load_count(seg_count),
    .i_load_direct(load),
    .i_load_pos(row_start_r[0]),
    .i_step(issue),
    .o_run_last(last_run),
    .o_run_p(o_run_p),
    .o_run_len(o_run_len),
    .o_run_lane(o_run_lane),
    .o_run_row(row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clr) begin
      walk_active_r <= 1'b0;
    end else if (load) begin
      walk_active_r <= 1'b1;
    end else if (issue && blk_end) begin
      walk_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      round_left_r <= row_len_r;
    end else if (issue && last_run && row_end) begin
      round_left_r <= next_left;
    end
  end

  assign o_load = load;
  assign o_walking = walk_active_r;
  assign o_qm = qm_r;
  assign o_issue = issue;
  assign o_run_row = row;
  assign o_seg_end = last_run;
  assign o_round_end = last_run && row_end;
  assign o_blk_end = blk_end;

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NCB_W-1:0] ncb_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (load) ncb_r <= i_ncb;
  end

  a_qm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_GEOM |-> i_qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8});
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) i_start |-> state_r == ST_IDLE);
  a_len_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_STEP |-> geom_len != '0 && row_len_r != '0);
  a_row_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    state_r == ST_STEP |-> 32'(row_len_r) * 32'(i_qm) == 32'(i_e));
  a_start_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr) state_r == ST_ROWS |-> acc_r < geom_len);
  a_run_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clr)
    issue |-> 32'(o_run_p) + 32'(o_run_len) <= 32'(ncb_r));
`endif

endmodule
