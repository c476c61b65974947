// Encoder core circulant datapath

module ym_enc_core_dp
  import ym_pkg::*;
  import ym_enc_core_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned EXT_DEPTH = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Circulant stream from the generator
  input  logic i_valid,
  input  ym_enc_circulant_t i_circulant,
  output logic o_advance,

  // Figures of the block on each side
  input  logic [ZC_W-1:0] i_zc [2],
  input  ym_enc_setup_t i_setup [2],
  input  logic [1:0] i_info_side,

  // Information buffer, circulant port
  output logic o_info_rd_en,
  output logic o_info_rd_side,
  output logic [4:0] o_info_rd_col,
  input  logic [Z_MAX-1:0] i_info_rd_data,
  output logic o_info_done,
  output logic o_info_done_tag,

  // Core parity columns
  output logic [PARITY_COLS-1:0][Z_MAX-1:0] o_parity,
  output logic o_parity_valid,
  output logic o_parity_tag,
  input  logic i_parity_free,

  // Extension parity columns in row order
  output logic o_ext_valid,
  output logic o_ext_last,
  output logic [Z_MAX-1:0] o_ext_data,
  input  logic i_ext_pop
);

  localparam int unsigned PENDING_W = $clog2(EXT_DEPTH + 1);

  typedef enum logic [1:0] {
    SRC_INFO,
    SRC_PARITY,
    SRC_SUM
  } source_e;

  typedef enum logic [1:0] {
    KIND_CORE,
    KIND_EXT,
    KIND_P0,
    KIND_PAIR
  } kind_e;

  // Fields that travel beside the data
  typedef struct packed {
    kind_e kind;
    logic [1:0] row;
    logic first;
    logic last;
    logic core_last;
    logic block_last;
    logic tag;
  } stage_t;

  logic rst;

  assign rst = !i_rst_n || i_clr;

  // Solve and hazard state
  logic sums_held_r;
  logic sums_ready_r;
  logic solve_second_r;
  logic solve_tag_r;
  logic parity_valid_r;
  logic parity_tag_r;
  logic parity_free_r;
  logic [PENDING_W-1:0] ext_pending_r;

  // Arrival stage
  logic arrive_valid_r;
  stage_t arrive_r;
  logic [Z_MAX-1:0] product;
  logic arrive_core_last;
  logic arrive_pair;

  assign arrive_core_last = arrive_valid_r && (arrive_r.kind == KIND_CORE) && arrive_r.core_last;
  assign arrive_pair = arrive_valid_r && (arrive_r.kind == KIND_PAIR);

  // Choose the issue of this cycle. The two solve passes go first once the row sums are
  // complete. A core circulant waits while another block's sums wait for their solve, a
  // parity circulant for its block's parity columns, and an extension row's last circulant
  // for room for its result.
  ym_enc_circulant_t circulant;
  logic parity_ready;
  logic solve_go;
  logic circulant_go;

  assign circulant = i_circulant;
  assign parity_ready = (parity_valid_r && (parity_tag_r == circulant.tag)) ||
                        (arrive_pair && (arrive_r.tag == circulant.tag));
  assign solve_go = sums_held_r && (sums_ready_r || arrive_core_last) && (solve_second_r || parity_free_r);
  assign circulant_go = i_valid && !solve_go &&
                        (!circulant.core || !sums_held_r) &&
                        (!circulant.parity || parity_ready) &&
                        (circulant.core || !circulant.last || (ext_pending_r < PENDING_W'(EXT_DEPTH)));
  assign o_advance = !i_valid || circulant_go;

  // Read the information column of the circulant
  assign o_info_rd_en = circulant_go && !circulant.parity;
  assign o_info_rd_side = i_info_side[circulant.tag];
  assign o_info_rd_col = circulant.column[4:0];

  // Issue register
  logic issue_valid_r;
  source_e issue_source_r;
  logic [PARITY_IDX_W-1:0] issue_parity_idx_r;
  logic [ZC_W-1:0] issue_zc_r;
  logic [ZC_W-1:0] issue_shift_r;
  logic [ZC_W-1:0] issue_up_r;
  stage_t issue_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      issue_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= solve_go || circulant_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (solve_go) begin
      issue_source_r <= SRC_SUM;
      issue_zc_r <= i_zc[solve_tag_r];
      issue_shift_r <= solve_second_r ? i_setup[solve_tag_r].pair_shift : i_setup[solve_tag_r].p0_shift;
      issue_up_r <= solve_second_r ? i_setup[solve_tag_r].pair_up : i_setup[solve_tag_r].p0_up;
      issue_r.kind <= solve_second_r ? KIND_PAIR : KIND_P0;
      issue_r.tag <= solve_tag_r;
    end else begin
      issue_source_r <= circulant.parity ? SRC_PARITY : SRC_INFO;
      issue_zc_r <= i_zc[circulant.tag];
      issue_shift_r <= circulant.shift;
      issue_up_r <= i_zc[circulant.tag] - circulant.shift;
      issue_r.kind <= circulant.core ? KIND_CORE : KIND_EXT;
      issue_r.tag <= circulant.tag;
    end
    issue_parity_idx_r <= circulant.parity_idx;
    issue_r.row <= circulant.row;
    issue_r.first <= circulant.first;
    issue_r.last <= circulant.last;
    issue_r.core_last <= circulant.core_last;
    issue_r.block_last <= circulant.block_last;
  end

  // Update the solve and hazard state
  always_ff @(posedge i_clk) begin
    if (rst) begin
      sums_held_r <= 1'b0;
      sums_ready_r <= 1'b0;
      solve_second_r <= 1'b0;
      solve_tag_r <= 1'b0;
      parity_valid_r <= 1'b0;
      parity_tag_r <= 1'b0;
      parity_free_r <= 1'b1;
      ext_pending_r <= '0;
    end else begin
      if (circulant_go && circulant.core_last) begin
        sums_held_r <= 1'b1;
        solve_tag_r <= circulant.tag;
      end
      if (arrive_core_last) sums_ready_r <= 1'b1;
      if (solve_go) begin
        solve_second_r <= !solve_second_r;
        if (solve_second_r) begin
          sums_held_r <= 1'b0;
          sums_ready_r <= 1'b0;
        end else begin
          parity_valid_r <= 1'b0;
        end
      end
      if (arrive_pair) begin
        parity_valid_r <= 1'b1;
        parity_tag_r <= arrive_r.tag;
        parity_free_r <= 1'b0;
      end
      if (i_parity_free) parity_free_r <= 1'b1;
      ext_pending_r <= ext_pending_r + PENDING_W'(circulant_go && !circulant.core && circulant.last) -
          PENDING_W'(i_ext_pop);
    end
  end

  // Report the last information read of a block
  always_ff @(posedge i_clk) begin
    if (rst) begin
      o_info_done <= 1'b0;
    end else begin
      o_info_done <= circulant_go && circulant.block_last;
    end
    o_info_done_tag <= circulant.tag;
  end

  // Row sums and parity columns
  logic [Z_MAX-1:0] sum_r [CORE_ROWS];
  logic [Z_MAX-1:0] ext_sum_r;
  logic [Z_MAX-1:0] parity_r [PARITY_COLS];
  logic [Z_MAX-1:0] sum_all;

  assign sum_all = sum_r[0] ^ sum_r[1] ^ sum_r[2] ^ sum_r[3];

  // Select the column to rotate
  logic [Z_MAX-1:0] rotate_in;

  always_comb begin
    case (issue_source_r)
      SRC_PARITY: rotate_in = parity_r[issue_parity_idx_r];
      SRC_SUM: rotate_in = sum_all;
      default: rotate_in = i_info_rd_data;
    endcase
  end

  // Rotate by the circulant's shift
  /* verilator lint_off PINCONNECTEMPTY */  // The stages below carry their own valid bits
  ym_shift #(
    .Z_MAX(Z_MAX),
    .WIDTH(1)
  ) u_shift (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(issue_valid_r),
    .i_data(rotate_in),
    .i_zc(issue_zc_r),
    .i_shift(issue_shift_r),
    .i_up_shift(issue_up_r),
    .o_valid(),
    .o_data(product)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Follow the rotation with the stage fields
  logic shift_valid_r;
  stage_t shift_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      shift_valid_r <= 1'b0;
      arrive_valid_r <= 1'b0;
    end else begin
      shift_valid_r <= issue_valid_r;
      arrive_valid_r <= shift_valid_r;
    end
    shift_r <= issue_r;
    arrive_r <= shift_r;
  end

  // Accumulate the row sums
  logic [Z_MAX-1:0] ext_value;
  logic ext_push;

  assign ext_value = arrive_r.first ? product : (ext_sum_r ^ product);
  assign ext_push = arrive_valid_r && (arrive_r.kind == KIND_EXT) && arrive_r.last;

  always_ff @(posedge i_clk) begin
    if (arrive_valid_r && (arrive_r.kind == KIND_CORE)) begin
      sum_r[arrive_r.row] <= arrive_r.first ? product : (sum_r[arrive_r.row] ^ product);
    end
    if (arrive_valid_r && (arrive_r.kind == KIND_EXT)) ext_sum_r <= ext_value;
  end

  // Solve the core parity columns. The first pass rotated the sum of the four rows back by
  // the odd row's shift into p0, and the second brings it to the shift of the pair rows.
  // Row i then leaves t_i = sum_i + (p0 term of row i), and the chain gives p1 = t0,
  // p2 = t0 + t1 and p3 = t0 + t1 + t2.
  always_ff @(posedge i_clk) begin
    if (arrive_valid_r && (arrive_r.kind == KIND_P0)) parity_r[0] <= product;
    if (arrive_pair) begin
      logic [Z_MAX-1:0] term[CORE_ROWS];
      for (int row = 0; row < int'(CORE_ROWS); row++) begin
        term[row] = sum_r[row];
        if (i_setup[arrive_r.tag].pair_rows[row]) term[row] = term[row] ^ product;
        if (i_setup[arrive_r.tag].odd_row == 2'(row)) term[row] = term[row] ^ sum_all;
      end
      parity_r[1] <= term[0];
      parity_r[2] <= term[0] ^ term[1];
      parity_r[3] <= term[0] ^ term[1] ^ term[2];
    end
  end

  always_comb begin
    for (int col = 0; col < int'(PARITY_COLS); col++) o_parity[col] = parity_r[col];
  end

  assign o_parity_valid = parity_valid_r;
  assign o_parity_tag = parity_tag_r;

  // Hold extension results for the writer
  logic ext_ready;

  /* verilator lint_off PINCONNECTEMPTY */  // The pending count bounds the occupancy
  ym_fifo #(
    .WIDTH(Z_MAX + 1),
    .DEPTH(EXT_DEPTH)
  ) u_ext_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_clr),
    .i_valid(ext_push),
    .o_ready(ext_ready),
    .i_data({arrive_r.block_last, ext_value}),
    .o_valid(o_ext_valid),
    .i_ready(i_ext_pop),
    .o_data({o_ext_last, o_ext_data}),
    .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_ext_room :
  assert property (@(posedge i_clk) disable iff (rst) ext_push |-> ext_ready);

  a_ext_pop :
  assert property (@(posedge i_clk) disable iff (rst) i_ext_pop |-> o_ext_valid && (ext_pending_r != '0));

  // Row sums are never overwritten before their solve reads them
  a_sums_kept :
  assert property (@(posedge i_clk) disable iff (rst) arrive_valid_r && (arrive_r.kind == KIND_CORE) |-> !sums_ready_r);

  a_parity_kept :
  assert property (@(posedge i_clk) disable iff (rst) arrive_valid_r && (arrive_r.kind == KIND_P0) |-> !parity_valid_r);

  a_parity_read :
  assert property (@(posedge i_clk) disable iff (rst)
    issue_valid_r && (issue_source_r == SRC_PARITY) |-> parity_valid_r && (parity_tag_r == issue_r.tag));

  a_free_once :
  assert property (@(posedge i_clk) disable iff (rst) i_parity_free |-> !parity_free_r && parity_valid_r);
`endif

endmodule
