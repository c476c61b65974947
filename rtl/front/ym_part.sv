// Per-cell HARQ windows and access check

module ym_part
  import ym_pkg::*;
#(
  parameter int unsigned HARQ_CELLS = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_clear,

  // Record held by the derivation, and its result until the fork takes it
  input  logic i_tb_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields of the check are read
  input  ym_tb_ctx_t i_tb,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic o_checked,
  output logic o_pass,
  output logic o_harq_acc_err,
  output logic [AXI_ADDR_W-1:0] o_harq_addr,
  input  logic i_take,

  // Window register writes from the register slave
  input  logic i_win_valid,
  input  logic [HARQ_CELL_W-1:0] i_win_cell,
  input  ym_win_reg_t i_win_reg,
  input  logic [AXIL_DATA_W-1:0] i_win_data,
  input  logic [AXIL_DATA_W/8-1:0] i_win_strb,
  output logic o_win_done,
  output logic o_win_refused,

  // Count given back by the HARQ unit
  input  logic i_release,
  input  logic [HARQ_CELL_W-1:0] i_release_cell,

  // Window state for register reads
  output logic [HARQ_PAGE_W-1:0] o_base[HARQ_CELLS],
  output logic [HARQ_PAGE_W-1:0] o_limit[HARQ_CELLS],
  output logic [HARQ_CELLS-1:0] o_enable,
  output logic [HARQ_COUNT_W-1:0] o_count[HARQ_CELLS]
);

  localparam int unsigned PAGE_W = HARQ_PAGE_W;
  localparam int unsigned HI_W = PAGE_W - 32;
  localparam int unsigned BLOCK_WORDS_W = CB_IDX_W + WSEL_W;
  localparam int unsigned PRODUCT_W = BLOCK_WORDS_W + 7;
  localparam int unsigned PAGES_W = PRODUCT_W - 6;
  localparam int unsigned SLACK_W = PAGE_W + 3;
  localparam int unsigned SLACK_LO_W = 28;
  localparam int unsigned SLACK_HI_W = SLACK_W - SLACK_LO_W;
  localparam int unsigned ADDR_LO_W = 26;
  localparam int unsigned ADDR_HI_W = PAGE_W - ADDR_LO_W;
  localparam int unsigned INDEX_W = HARQ_CELL_W + 1;
  // The header's 2560 bytes are 40 units of 64 bytes, and one unit less rounds up to pages
  localparam int unsigned HEADER_UNITS_LESS_ONE = HARQ_HDR_BYTES / 64 - 1;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_SCAN,
    WR_ANSWER
  } wr_state_t;

  // Windows
  logic [PAGE_W-1:0] base_r[HARQ_CELLS];
  logic [PAGE_W-1:0] limit_r[HARQ_CELLS];
  logic [HARQ_CELLS-1:0] enable_r;
  logic [HARQ_COUNT_W-1:0] count_r[HARQ_CELLS];
  logic [HARQ_CELLS-1:0] active;

  // Check state
  logic step1_r;
  logic step2_r;
  logic done_r;
  logic check_busy;
  logic accept;
  logic needed;
  logic [HARQ_CELL_W-1:0] job_cell;
  logic cell_ok;
  logic [WSEL_W:0] col_words;
  logic [BLOCK_WORDS_W-1:0] block_words;
  logic [PRODUCT_W-1:0] buffer_units;
  logic [PAGE_W-1:0] offset_page;
  logic chk_enable_r;
  logic [HARQ_CELL_W-1:0] chk_cell_r;
  logic [PAGE_W-1:0] chk_base_r;
  logic [PAGE_W-1:0] chk_limit_r;
  logic [PAGES_W-1:0] chk_pages_r;
  logic [SLACK_W-1:0] slack_limit;
  logic [SLACK_W-1:0] slack_base;
  logic [SLACK_W-1:0] slack_offset;
  logic [SLACK_W-1:0] slack_pages;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the carry of the low half goes on to the high half
  logic [SLACK_LO_W+1:0] slack_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] slack_carry_r;
  logic [SLACK_HI_W-1:0] slack_hi;
  logic [ADDR_LO_W:0] addr_lo;
  logic [ADDR_LO_W:0] addr_lo_r;
  logic [ADDR_HI_W-1:0] addr_hi;
  logic pass_now;
  logic fail_now;
  logic pass_r;
  logic fail_r;
  logic [AXI_ADDR_W-1:0] addr_r;

  // Write state
  wr_state_t wr_state_r;
  logic write_go;
  logic [HARQ_CELL_W-1:0] wr_cell_r;
  logic wr_refused_r;
  logic [PAGE_W-1:0] merged_page;
  logic win_enable;
  logic win_taken;
  logic [INDEX_W-1:0] scan_index_r;
  logic scan_issue;
  logic scan_valid_r;
  logic scan_last_r;
  logic scan_self_r;
  logic scan_active_r;
  logic [PAGE_W-1:0] scan_base_r;
  logic [PAGE_W-1:0] scan_limit_r;
  logic [PAGE_W-1:0] target_base_r;
  logic [PAGE_W-1:0] target_limit_r;
  logic scan_hit;
  logic scan_refuse_r;

  // Merge the strobed bytes of a write into an old value
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) value[8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  always_comb begin
    for (int c = 0; c < HARQ_CELLS; c++) active[c] = enable_r[c] || (count_r[c] != '0);
  end

  // Check pipeline

  // Take a record only while no window write is decided, so that a check reads and counts
  // against one state of the windows
  assign check_busy = step1_r || step2_r;
  assign accept = i_tb_valid && !check_busy && !done_r && (wr_state_r != WR_SCAN);
  assign needed = i_tb.job.harq_en && !i_tb.desc_err;

  // Size the buffer in 64-byte units, C S / 64 being C W times 66 or 50
  assign job_cell = i_tb.job.harq_cell;
  assign cell_ok = 32'(job_cell) < HARQ_CELLS;
  assign col_words = i_tb.job.compand ? (WSEL_W + 1)'(((12'(i_tb.zc) << 2) + 12'(i_tb.zc) + 12'd511) >> 9)
                                      : words_per_col(i_tb.zc);
  assign block_words = BLOCK_WORDS_W'(i_tb.num_cb) * BLOCK_WORDS_W'(col_words);
  assign buffer_units = i_tb.job.bg2 ? (PRODUCT_W'(block_words) << 5) + (PRODUCT_W'(block_words) << 4)
                                         + (PRODUCT_W'(block_words) << 1)
                                     : (PRODUCT_W'(block_words) << 6) + (PRODUCT_W'(block_words) << 1);
  assign offset_page = i_tb.job.harq_addr[AXI_ADDR_W-1:HARQ_PAGE_LSB];

  // Latch the window and the pages past the offset's page that the buffer reaches
  always_ff @(posedge i_clk) begin
    if (accept) begin
      chk_cell_r <= job_cell;
      chk_enable_r <= 1'b0;
      chk_base_r <= '0;
      chk_limit_r <= '0;
      for (int c = 0; c < HARQ_CELLS; c++) begin
        if (job_cell == HARQ_CELL_W'(c)) begin
          chk_enable_r <= enable_r[c];
          chk_base_r <= base_r[c];
          chk_limit_r <= limit_r[c];
        end
      end
      if (!cell_ok) chk_enable_r <= 1'b0;
      chk_pages_r <= PAGES_W'((buffer_units + PRODUCT_W'(i_tb.job.harq_addr[HARQ_PAGE_LSB-1:6])
                               + PRODUCT_W'(HEADER_UNITS_LESS_ONE)) >> 6);
    end
  end

  // The buffer fits when limit - base - offset page - pages is not negative. Sum the four
  // operands in two halves over two cycles, because one 55-bit sum does not fit the period.
  assign slack_limit = SLACK_W'(chk_limit_r);
  assign slack_base = ~SLACK_W'(chk_base_r);
  assign slack_offset = ~SLACK_W'(offset_page);
  assign slack_pages = ~SLACK_W'(chk_pages_r);
  assign slack_lo = (SLACK_LO_W + 2)'(slack_limit[SLACK_LO_W-1:0])
                  + (SLACK_LO_W + 2)'(slack_base[SLACK_LO_W-1:0])
                  + (SLACK_LO_W + 2)'(slack_offset[SLACK_LO_W-1:0])
                  + (SLACK_LO_W + 2)'(slack_pages[SLACK_LO_W-1:0]) + (SLACK_LO_W + 2)'(3);
  assign slack_hi = slack_limit[SLACK_W-1:SLACK_LO_W] + slack_base[SLACK_W-1:SLACK_LO_W]
                  + slack_offset[SLACK_W-1:SLACK_LO_W] + slack_pages[SLACK_W-1:SLACK_LO_W]
                  + SLACK_HI_W'(slack_carry_r);

  // Form the page of the HARQ address in two halves
  assign addr_lo = (ADDR_LO_W + 1)'(chk_base_r[ADDR_LO_W-1:0]) + (ADDR_LO_W + 1)'(offset_page[ADDR_LO_W-1:0]);
  assign addr_hi = chk_base_r[PAGE_W-1:ADDR_LO_W] + offset_page[PAGE_W-1:ADDR_LO_W]
                 + ADDR_HI_W'(addr_lo_r[ADDR_LO_W]);

  always_ff @(posedge i_clk) begin
    if (step1_r) begin
      slack_carry_r <= slack_lo[SLACK_LO_W+1:SLACK_LO_W];
      addr_lo_r <= addr_lo;
    end
  end

  // Decide in the second step and count the pass in the same cycle. A record that needs no
  // check is handed on in the cycle after it is taken.
  assign pass_now = step2_r && chk_enable_r && !slack_hi[SLACK_HI_W-1];
  assign fail_now = step2_r && !pass_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      step1_r <= 1'b0;
      step2_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      step1_r <= accept && needed;
      step2_r <= step1_r;
      if (step2_r || (accept && !needed)) done_r <= 1'b1;
      else if (i_take) done_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      pass_r <= 1'b0;
      fail_r <= 1'b0;
    end else if (step2_r) begin
      pass_r <= pass_now;
      fail_r <= fail_now;
      addr_r <= {addr_hi, addr_lo_r[ADDR_LO_W-1:0], i_tb.job.harq_addr[HARQ_PAGE_LSB-1:0]};
    end
  end

  // Hold the result until the fork takes the record
  assign o_checked = done_r;
  assign o_pass = pass_r;
  assign o_harq_acc_err = fail_r;
  assign o_harq_addr = addr_r;

  // Window writes

  // Decide a write only between checks. A base, limit or disable write is decided in its
  // first cycle, and an enable after a scan of every window.
  assign write_go = i_win_valid && (wr_state_r == WR_IDLE) && !check_busy && !accept;
  assign win_enable = i_win_strb[0] && i_win_data[HARQ_CTRL_ENABLE];

  always_comb begin
    merged_page = '0;
    win_taken = 1'b1;
    for (int c = 0; c < HARQ_CELLS; c++) begin
      if (i_win_cell == HARQ_CELL_W'(c)) begin
        case (i_win_reg)
          WIN_BASE_LO: merged_page = {base_r[c][PAGE_W-1:32], merge(base_r[c][31:0], i_win_data, i_win_strb)};
          WIN_BASE_HI: merged_page = {HI_W'(merge(32'(base_r[c][PAGE_W-1:32]), i_win_data, i_win_strb)), base_r[c][31:0]};
          WIN_LIMIT_LO: merged_page = {limit_r[c][PAGE_W-1:32], merge(limit_r[c][31:0], i_win_data, i_win_strb)};
          default: merged_page = {HI_W'(merge(32'(limit_r[c][PAGE_W-1:32]), i_win_data, i_win_strb)), limit_r[c][31:0]};
        endcase
        if (i_win_reg != WIN_CTRL) win_taken = !enable_r[c] && (count_r[c] == '0);
      end
    end
  end

  // Load one window per cycle into the scan and compare it in the next
  assign scan_issue = (wr_state_r == WR_SCAN) && (32'(scan_index_r) < HARQ_CELLS);
  assign scan_hit = scan_valid_r
                 && (scan_self_r ? (target_base_r > target_limit_r)
                                 : (scan_active_r && target_base_r <= scan_limit_r
                                    && scan_base_r <= target_limit_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      wr_refused_r <= 1'b0;
      scan_valid_r <= 1'b0;
      scan_index_r <= '0;
      scan_refuse_r <= 1'b0;
      enable_r <= '0;
      enable_r[0] <= 1'b1;
      for (int c = 0; c < HARQ_CELLS; c++) begin
        base_r[c] <= '0;
        limit_r[c] <= '0;
      end
      limit_r[0] <= '1;
    end else begin
      scan_valid_r <= scan_issue;
      case (wr_state_r)
        WR_IDLE: begin
          if (write_go) begin
            wr_cell_r <= i_win_cell;
            wr_refused_r <= !win_taken;
            wr_state_r <= WR_ANSWER;
            for (int c = 0; c < HARQ_CELLS; c++) begin
              if (i_win_cell == HARQ_CELL_W'(c)) begin
                case (i_win_reg)
                  WIN_BASE_LO, WIN_BASE_HI: if (win_taken) base_r[c] <= merged_page;
                  WIN_LIMIT_LO, WIN_LIMIT_HI: if (win_taken) limit_r[c] <= merged_page;
                  default: begin
                    if (i_win_strb[0] && !win_enable) enable_r[c] <= 1'b0;
                    if (win_enable && !enable_r[c]) wr_state_r <= WR_SCAN;
                  end
                endcase
              end
            end
            scan_index_r <= '0;
            scan_refuse_r <= 1'b0;
          end
        end

        WR_SCAN: begin
          if (scan_issue) scan_index_r <= scan_index_r + 1'b1;
          if (scan_hit) scan_refuse_r <= 1'b1;
          if (scan_valid_r && scan_last_r) begin
            wr_refused_r <= scan_refuse_r || scan_hit;
            wr_state_r <= WR_ANSWER;
            for (int c = 0; c < HARQ_CELLS; c++) begin
              if (wr_cell_r == HARQ_CELL_W'(c) && !scan_refuse_r && !scan_hit) enable_r[c] <= 1'b1;
            end
          end
        end

        default: wr_state_r <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_go) begin
      target_base_r <= '0;
      target_limit_r <= '0;
      for (int c = 0; c < HARQ_CELLS; c++) begin
        if (i_win_cell == HARQ_CELL_W'(c)) begin
          target_base_r <= base_r[c];
          target_limit_r <= limit_r[c];
        end
      end
    end
    if (scan_issue) begin
      scan_last_r <= (32'(scan_index_r) == HARQ_CELLS - 1);
      scan_self_r <= (scan_index_r == INDEX_W'(wr_cell_r));
      scan_base_r <= '0;
      scan_limit_r <= '0;
      scan_active_r <= 1'b0;
      for (int c = 0; c < HARQ_CELLS; c++) begin
        if (scan_index_r == INDEX_W'(c)) begin
          scan_base_r <= base_r[c];
          scan_limit_r <= limit_r[c];
          scan_active_r <= active[c];
        end
      end
    end
  end

  assign o_win_done = (wr_state_r == WR_ANSWER);
  assign o_win_refused = wr_refused_r;

  // Counts

  // Take a pass and give back a release of the same cell in one cycle. A decode soft reset
  // clears every count, because it waits for every HARQ burst.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      for (int c = 0; c < HARQ_CELLS; c++) count_r[c] <= '0;
    end else begin
      for (int c = 0; c < HARQ_CELLS; c++) begin
        count_r[c] <= count_r[c] + HARQ_COUNT_W'(pass_now && chk_cell_r == HARQ_CELL_W'(c))
                    - HARQ_COUNT_W'(i_release && i_release_cell == HARQ_CELL_W'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < HARQ_CELLS; c++) begin
      o_base[c] = base_r[c];
      o_limit[c] = limit_r[c];
      o_count[c] = count_r[c];
    end
  end

  assign o_enable = enable_r;

`ifndef SYNTHESIS
  a_cells_legal :
  assert property (@(posedge i_clk) HARQ_CELLS inside {[1 : 1 << HARQ_CELL_W]});
  a_check_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(check_busy && (write_go || wr_state_r == WR_SCAN)) && !(accept && write_go));
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_checked && !i_take |=> $past(
      i_srst_clear
  ) || (o_checked && $stable(
      o_pass
  ) && $stable(
      o_harq_acc_err
  ) && $stable(
      o_harq_addr
  )));
  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tb_valid && !(o_checked && i_take) |=> $past(
      i_srst_clear
  ) || (i_tb_valid && $stable(
      i_tb
  )));
  a_result_held_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_checked |-> i_tb_valid);
  a_take_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_checked);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_checked |-> !(o_pass && o_harq_acc_err));
  a_win_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid && !o_win_done |=> i_win_valid
    && $stable(
      i_win_cell
  ) && $stable(
      i_win_reg
  ) && $stable(
      i_win_data
  ) && $stable(
      i_win_strb
  ));
  a_win_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_done |-> i_win_valid ##1 !o_win_done);
  a_release_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> 32'(i_release_cell) < HARQ_CELLS);

  for (genvar c = 0; c < HARQ_CELLS; c++) begin : g_cell_checks
    logic pass_here;
    logic release_here;
    logic [HARQ_PAGE_W-1:0] base_before;
    logic [HARQ_PAGE_W-1:0] limit_before;
    logic counted_before;

    // Keep the window of the previous cycle in flops of its own, which every simulator samples
    // alike
    always_ff @(posedge i_clk) begin
      base_before <= base_r[c];
      limit_before <= limit_r[c];
      counted_before <= i_rst_n && count_r[c] != '0;
    end

    assign pass_here = pass_now && chk_cell_r == HARQ_CELL_W'(c);
    assign release_here = i_release && i_release_cell == HARQ_CELL_W'(c);

    a_window_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      counted_before |-> base_r[c] == base_before && limit_r[c] == limit_before);
    a_enabled_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r[c] |-> limit_r[c] >= base_r[c]);
    a_count_above_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_here |-> count_r[c] != '0);
    a_count_below_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_here && !release_here |-> count_r[c] != '1);
    a_pass_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_here |-> enable_r[c]);

    for (genvar m = c + 1; m < HARQ_CELLS; m++) begin : g_pair
      a_no_overlap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active[c] && active[m] |-> base_r[c] > limit_r[m] || base_r[m] > limit_r[c]);
    end
  end
`endif

endmodule
