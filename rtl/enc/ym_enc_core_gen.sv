// Encoder core circulant generator

module ym_enc_core_gen
  import ym_pkg::*;
  import ym_bg_pkg::*;
  import ym_enc_core_pkg::*;
(
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_clr,

  // Blocks waiting for their circulants, by side, taken in side order
  input  logic [1:0] i_pending,
  output logic o_take,
  output logic o_take_tag,
  input  ym_enc_cb_t i_block [2],
  input  logic [2:0] i_exponent [2],
  input  logic [3:0] i_base [2],
  input  ym_enc_setup_t i_setup [2],
  input  logic [1:0] i_setup_valid,

  // Circulant stream; every stage moves on i_advance
  input  logic i_advance,
  output logic o_valid,
  output ym_enc_circulant_t o_circulant
);

  localparam logic [ROW_W-1:0] LAST_CORE_ROW = ROW_W'(CORE_ROWS - 1);

  logic rst;

  assign rst = !i_rst_n || i_clr;

  // Information circulants of the core rows
  logic [DEG_W-1:0] core_degree[NUM_GRAPHS][CORE_ROWS];

  for (genvar g = 0; g < int'(NUM_GRAPHS); g++) begin : g_graph
    for (genvar r = 0; r < int'(CORE_ROWS); r++) begin : g_row
      localparam logic [DEG_W-1:0] DEGREE = info_degree(1'(g), r);
      assign core_degree[g][r] = DEGREE;
    end
  end

  // Position in the block
  logic active_r;
  logic tag_r;
  logic next_tag_r;
  logic core_r;
  logic [ROW_W-1:0] row_r;
  logic [DEG_W-1:0] k_r;
  logic [POS_W-1:0] next_start_r;

  logic bg2;
  logic [ZC_W-1:0] zc;

  assign bg2 = i_block[tag_r].bg2;
  assign zc = i_block[tag_r].zc;

  // Read the circulant in slot order
  logic [COL_W-1:0] table_column;
  logic [ZC_W-1:0] table_value;
  logic [DEG_W-1:0] table_kernel_degree;

  /* verilator lint_off PINCONNECTEMPTY */  // Slot and sign address serve the decoder only
  ym_sched_rom #(
    .READ_ORDER(1'b0)
  ) u_rom (
    .i_bg2(bg2),
    .i_ils(i_block[tag_r].ils),
    .i_row(row_r),
    .i_k(k_r),
    .o_slot(),
    .o_col(table_column),
    .o_shift(table_value),
    .o_kdeg(table_kernel_degree),
    .o_sign_addr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Row and block ends
  logic [DEG_W-1:0] last_k;
  logic row_end;
  logic core_end;
  logic more_rows;
  logic block_end;
  logic emit;
  logic take;

  assign last_k = core_r ? core_degree[bg2][row_r[1:0]] - 1'b1 : table_kernel_degree - 1'b1;
  assign row_end = (k_r == last_k);
  assign core_end = core_r && (row_r == LAST_CORE_ROW) && row_end;
  assign more_rows = core_r ? !i_setup[tag_r].no_ext :
                     (next_start_r <= i_setup[tag_r].last_position) && (row_r + 1'b1 < NUM_ROWS[bg2]);
  assign block_end = row_end && (!core_r || core_end) && !more_rows;

  assign emit = active_r && i_advance;
  assign take = i_pending[next_tag_r] && (!active_r || (emit && block_end));

  always_ff @(posedge i_clk) begin
    if (rst) begin
      active_r <= 1'b0;
      tag_r <= 1'b0;
      next_tag_r <= 1'b0;
      core_r <= 1'b0;
      row_r <= '0;
      k_r <= '0;
      next_start_r <= '0;
    end else if (take) begin
      active_r <= 1'b1;
      tag_r <= next_tag_r;
      next_tag_r <= !next_tag_r;
      core_r <= 1'b1;
      row_r <= '0;
      k_r <= '0;
    end else if (emit) begin
      if (block_end) begin
        active_r <= 1'b0;
      end else if (row_end) begin
        row_r <= row_r + 1'b1;
        k_r <= '0;
        core_r <= (row_r < LAST_CORE_ROW);
        if (core_end) next_start_r <= i_setup[tag_r].ext_start + POS_W'(zc);
        else if (!core_r) next_start_r <= next_start_r + POS_W'(zc);
      end else begin
        k_r <= k_r + 1'b1;
      end
    end
  end

  assign o_take = take;
  assign o_take_tag = next_tag_r;

  // Stage 1: table values
  logic table_valid_r;
  ym_enc_circulant_t table_r;
  logic [ZC_W-1:0] table_value_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      table_valid_r <= 1'b0;
    end else if (i_advance) begin
      table_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      table_r.tag <= tag_r;
      table_r.column <= table_column;
      table_r.parity <= 1'b0;
      table_r.parity_idx <= '0;
      table_r.shift <= '0;
      table_r.core <= core_r;
      table_r.row <= row_r[1:0];
      table_r.first <= (k_r == '0);
      table_r.last <= row_end;
      table_r.core_last <= core_end;
      table_r.block_last <= block_end;
      table_value_r <= table_value;
    end
  end

  // Stage 2: parity column index and upper half of the shift reduction
  logic reduce_valid_r;
  ym_enc_circulant_t reduce_r;
  logic [ZC_W-1:0] reduce_value_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      reduce_valid_r <= 1'b0;
    end else if (i_advance) begin
      reduce_valid_r <= table_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      logic [COL_W-1:0] info;
      info = COL_W'(info_columns(i_block[table_r.tag].bg2));
      reduce_r <= table_r;
      reduce_r.parity <= (table_r.column >= info);
      reduce_r.parity_idx <= PARITY_IDX_W'(table_r.column - info);
      reduce_r.shift <= reduce_high(table_value_r, i_exponent[table_r.tag], i_base[table_r.tag]);
      reduce_value_r <= table_value_r;
    end
  end

  // Stage 3: lower half into the issue register
  logic issue_valid_r;
  ym_enc_circulant_t issue_r;

  always_ff @(posedge i_clk) begin
    if (rst) begin
      issue_valid_r <= 1'b0;
    end else if (i_advance) begin
      issue_valid_r <= reduce_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      issue_r <= reduce_r;
      issue_r.shift <= reduce_low(reduce_r.shift, reduce_value_r, i_exponent[reduce_r.tag], i_base[reduce_r.tag]);
    end
  end

  assign o_valid = issue_valid_r;
  assign o_circulant = issue_r;

`ifndef SYNTHESIS
  a_take_pending :
  assert property (@(posedge i_clk) disable iff (rst) take |-> i_pending[next_tag_r]);

  // The setup decides the extension rows within its eight stages, before the shortest core
  // phase (27 circulants) ends
  a_setup_known :
  assert property (@(posedge i_clk) disable iff (rst) emit && (core_end || !core_r) |-> i_setup_valid[tag_r]);

  // Columns past the last extension column would be read beyond the graph
  a_row_range :
  assert property (@(posedge i_clk) disable iff (rst) active_r |-> (row_r < NUM_ROWS[bg2]));

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (rst)
    o_valid |-> (o_circulant.shift < i_block[o_circulant.tag].zc));
`endif

endmodule
