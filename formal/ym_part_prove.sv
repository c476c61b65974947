// Window invariants of ym_part

module ym_part_prove
  import ym_pkg::*;
#(
  parameter int unsigned HARQ_CELLS = 3
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,
  input  logic i_tb_valid,
  input  ym_tb_ctx_t i_tb,
  input  logic i_take,
  input  logic i_win_valid,
  input  logic [HARQ_CELL_W-1:0] i_win_cell,
  input  ym_win_reg_t i_win_reg,
  input  logic [AXIL_DATA_W-1:0] i_win_data,
  input  logic [AXIL_DATA_W/8-1:0] i_win_strb,
  input  logic i_release,
  input  logic [HARQ_CELL_W-1:0] i_release_cell
);

  // Reset in the first cycle
  logic init_r = 1'b1;
  logic armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    armed_r <= armed_r || !i_rst_n;
  end

  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Design under proof
  logic checked;
  logic pass;
  logic harq_acc_err;
  logic [AXI_ADDR_W-1:0] harq_addr;
  logic win_done;
  logic win_refused;
  logic [HARQ_PAGE_W-1:0] base[HARQ_CELLS];
  logic [HARQ_PAGE_W-1:0] limit[HARQ_CELLS];
  logic [HARQ_CELLS-1:0] enable;
  logic [HARQ_COUNT_W-1:0] count[HARQ_CELLS];

  ym_part #(
    .HARQ_CELLS(HARQ_CELLS)
  ) u_dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_srst_clear(i_srst_clear),
    .i_tb_valid(i_tb_valid),
    .i_tb(i_tb),
    .o_checked(checked),
    .o_pass(pass),
    .o_harq_acc_err(harq_acc_err),
    .o_harq_addr(harq_addr),
    .i_take(i_take),
    .i_win_valid(i_win_valid),
    .i_win_cell(i_win_cell),
    .i_win_reg(i_win_reg),
    .i_win_data(i_win_data),
    .i_win_strb(i_win_strb),
    .o_win_done(win_done),
    .o_win_refused(win_refused),
    .i_release(i_release),
    .i_release_cell(i_release_cell),
    .o_base(base),
    .o_limit(limit),
    .o_enable(enable),
    .o_count(count)
  );

  // The HARQ unit gives back only a count that a pass took
  logic [HARQ_COUNT_W-1:0] release_count;

  always_comb begin
    release_count = '0;
    for (int c = 0; c < HARQ_CELLS; c++) begin
      if (i_release_cell == HARQ_CELL_W'(c)) release_count = count[c];
    end
  end

  assume property (@(posedge i_clk) !i_release || (32'(i_release_cell) < HARQ_CELLS && release_count != '0));

  logic up_r;

  always_ff @(posedge i_clk) up_r <= i_rst_n;

  for (genvar c = 0; c < HARQ_CELLS; c++) begin : g_cell
    logic active_c;
    logic [HARQ_PAGE_W-1:0] base_c;
    logic [HARQ_PAGE_W-1:0] limit_c;
    logic [HARQ_PAGE_W-1:0] base_r;
    logic [HARQ_PAGE_W-1:0] limit_r;
    logic counted_r;

    assign active_c = enable[c] || count[c] != '0;
    assign base_c = base[c];
    assign limit_c = limit[c];

    // Keep the window of the previous cycle
    always_ff @(posedge i_clk) begin
      base_r <= base_c;
      limit_r <= limit_c;
      counted_r <= count[c] != '0;
    end

    // A window never changes while its count is nonzero
    a_window_kept :
    assert property (@(posedge i_clk) !armed_r || !i_rst_n || !up_r || !counted_r
      || (base_c == base_r && limit_c == limit_r));

    // An enabled window is never empty
    a_enabled_ordered :
    assert property (@(posedge i_clk) !armed_r || !enable[c] || limit[c] >= base[c]);

    for (genvar m = c + 1; m < HARQ_CELLS; m++) begin : g_pair
      // No two windows that are enabled or have a nonzero count overlap
      a_no_overlap :
      assert property (@(posedge i_clk) !armed_r || !active_c || !(enable[m] || count[m] != '0)
        || base[c] > limit[m] || base[m] > limit[c]);
    end
  end

  // Invariants that make the proof inductive
  a_one_step :
  assert property (@(posedge i_clk) !armed_r
    || 32'(u_dut.step1_r) + 32'(u_dut.step2_r) + 32'(u_dut.done_r) <= 1);
  a_check_or_scan :
  assert property (@(posedge i_clk) !armed_r
    || !((u_dut.step1_r || u_dut.step2_r) && u_dut.wr_state_r == 2'd1));
  a_scan_index :
  assert property (@(posedge i_clk) !armed_r || 32'(u_dut.scan_index_r) <= HARQ_CELLS);
  a_state_legal :
  assert property (@(posedge i_clk) !armed_r || u_dut.wr_state_r != 2'd3);

endmodule
