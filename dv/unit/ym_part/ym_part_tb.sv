// ym_part unit testbench

module ym_part_tb;
  import ym_pkg::*;

  parameter int unsigned HARQ_CELLS = 8;
  parameter int RANDOM_CHECKS = 3000;
  parameter int RANDOM_WRITES = 1500;

  localparam longint MAX_CYCLES = 2_000_000;
  localparam logic [HARQ_PAGE_W-1:0] PAGE_MAX = '1;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic srst_clear = 1'b0;
  longint cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == MAX_CYCLES);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  // DUT ports
  logic in_valid;
  logic in_ready;
  logic checked;
  logic pass;
  logic harq_acc_err;
  logic [AXI_ADDR_W-1:0] harq_addr;
  ym_tb_ctx_t in_tb;
  logic out_valid;
  logic out_ready;
  ym_tb_ctx_t out_tb;
  logic win_valid = 1'b0;
  logic [HARQ_CELL_W-1:0] win_cell;
  ym_win_reg_t win_reg;
  logic [31:0] win_data;
  logic [3:0] win_strb;
  logic win_done;
  logic win_refused;
  logic release_pulse = 1'b0;
  logic [HARQ_CELL_W-1:0] release_cell = '0;
  logic [HARQ_PAGE_W-1:0] dut_base[HARQ_CELLS];
  logic [HARQ_PAGE_W-1:0] dut_limit[HARQ_CELLS];
  logic [HARQ_CELLS-1:0] dut_enable;
  logic [HARQ_COUNT_W-1:0] dut_count[HARQ_CELLS];

  ym_part #(
    .HARQ_CELLS(HARQ_CELLS)
  ) u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_srst_clear(srst_clear),
    .i_tb_valid(in_valid),
    .i_tb(in_tb),
    .o_checked(checked),
    .o_pass(pass),
    .o_harq_acc_err(harq_acc_err),
    .o_harq_addr(harq_addr),
    .i_take(in_ready),
    .i_win_valid(win_valid),
    .i_win_cell(win_cell),
    .i_win_reg(win_reg),
    .i_win_data(win_data),
    .i_win_strb(win_strb),
    .o_win_done(win_done),
    .o_win_refused(win_refused),
    .i_release(release_pulse),
    .i_release_cell(release_cell),
    .o_base(dut_base),
    .o_limit(dut_limit),
    .o_enable(dut_enable),
    .o_count(dut_count)
  );

  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Reference windows, written from the specification
  logic [HARQ_PAGE_W-1:0] ref_base[HARQ_CELLS];
  logic [HARQ_PAGE_W-1:0] ref_limit[HARQ_CELLS];
  bit ref_enable[HARQ_CELLS];
  int ref_count[HARQ_CELLS];
  int releasable[HARQ_CELLS];

  // Reference of the cell of the write under way, before the write
  logic [HARQ_PAGE_W-1:0] prior_base;
  logic [HARQ_PAGE_W-1:0] prior_limit;
  bit prior_enable;
  int prior_cell = -1;

  task automatic ref_reset();
    for (int c = 0; c < HARQ_CELLS; c++) begin
      ref_base[c] = '0;
      ref_limit[c] = (c == 0) ? PAGE_MAX : '0;
      ref_enable[c] = (c == 0);
      ref_count[c] = 0;
      releasable[c] = 0;
    end
  endtask

  task automatic ref_soft_reset();
    for (int c = 0; c < HARQ_CELLS; c++) begin
      ref_count[c] = 0;
      releasable[c] = 0;
    end
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  function automatic bit overlap(input logic [HARQ_PAGE_W-1:0] base_a, input logic [HARQ_PAGE_W-1:0] limit_a,
                                 input logic [HARQ_PAGE_W-1:0] base_b, input logic [HARQ_PAGE_W-1:0] limit_b);
    return base_a <= limit_b && base_b <= limit_a;
  endfunction

  // Apply a write to the reference and return whether it is taken
  function automatic bit ref_write(input int cell_index, input ym_win_reg_t kind, input logic [31:0] data,
                                   input logic [3:0] strb);
    logic [HARQ_PAGE_W-1:0] page;
    if (kind != WIN_CTRL) begin
      if (ref_enable[cell_index] || ref_count[cell_index] != 0) return 1'b0;
      page = (kind == WIN_BASE_LO || kind == WIN_BASE_HI) ? ref_base[cell_index] : ref_limit[cell_index];
      if (kind == WIN_BASE_LO || kind == WIN_LIMIT_LO) page[31:0] = merge(page[31:0], data, strb);
      else page[51:32] = 20'(merge(32'(page[51:32]), data, strb));
      if (kind == WIN_BASE_LO || kind == WIN_BASE_HI) ref_base[cell_index] = page;
      else ref_limit[cell_index] = page;
      return 1'b1;
    end
    if (!strb[0]) return 1'b1;
    if (!data[0]) begin
      ref_enable[cell_index] = 1'b0;
      return 1'b1;
    end
    if (ref_enable[cell_index]) return 1'b1;
    if (ref_limit[cell_index] < ref_base[cell_index]) return 1'b0;
    for (int m = 0; m < HARQ_CELLS; m++) begin
      if (m != cell_index && (ref_enable[m] || ref_count[m] != 0) && overlap(
              ref_base[cell_index], ref_limit[cell_index], ref_base[m], ref_limit[m]
          )) begin
        return 1'b0;
      end
    end
    ref_enable[cell_index] = 1'b1;
    return 1'b1;
  endfunction

  // Footprint of a HARQ buffer in bytes
  function automatic longint unsigned footprint(input ym_tb_ctx_t tb);
    longint unsigned words;
    words = tb.job.compand ? (5 * longint'(tb.zc) + 511) / 512 : (longint'(tb.zc) + 63) / 64;
    return 2560 + longint'(tb.num_cb) * (tb.job.bg2 ? 50 : 66) * words * 64;
  endfunction

  // Outcome of a check against the reference windows: 0 not checked, 1 pass, 2 fail
  function automatic int ref_check(input ym_tb_ctx_t tb, output logic [63:0] addr);
    logic [66:0] reach;
    logic [66:0] size;
    int cell_index;
    addr = tb.job.harq_addr;
    if (!tb.job.harq_en || tb.desc_err) return 0;
    cell_index = int'(tb.job.harq_cell);
    if (cell_index >= HARQ_CELLS) return 2;
    if (!ref_enable[cell_index]) return 2;
    reach = 67'(tb.job.harq_addr) + 67'(footprint(tb));
    size = (67'(ref_limit[cell_index]) - 67'(ref_base[cell_index]) + 67'd1) << 12;
    if (reach > size) return 2;
    addr = 64'({ref_base[cell_index], 12'd0}) + tb.job.harq_addr;
    return 1;
  endfunction

  function automatic ym_tb_ctx_t expected_record(input ym_tb_ctx_t tb, input int outcome,
                                                 input logic [63:0] addr);
    ym_tb_ctx_t e;
    e = tb;
    if (outcome == 1) e.job.harq_addr = addr;
    if (outcome == 2) begin
      e.harq_acc_err = 1'b1;
      e.num_cb = '0;
      e.kprime = '0;
      e.zc = '0;
      e.ils = '0;
      e.ncb = '0;
      e.k0 = '0;
      e.e_lo = '0;
      e.e_hi = '0;
      e.num_lo = '0;
      e.tb_crc24 = 1'b0;
    end
    return e;
  endfunction

  // Compare the window state with the reference
  task automatic compare_windows(input string what);
    for (int c = 0; c < HARQ_CELLS; c++) begin
      if (dut_base[c] !== ref_base[c] || dut_limit[c] !== ref_limit[c] || dut_enable[c] !== ref_enable[c])
        fail($sformatf(
             "%s: window %0d is %h..%h enable %b, expected %h..%h enable %b",
             what,
             c,
             dut_base[c],
             dut_limit[c],
             dut_enable[c],
             ref_base[c],
             ref_limit[c],
             ref_enable[c]
             ));
      if (int'(dut_count[c]) != ref_count[c])
        fail($sformatf("%s: count %0d is %0d, expected %0d", what, c, dut_count[c], ref_count[c]));
    end
  endtask

  // Register writes as the register slave makes them
  bit write_busy = 1'b0;
  int write_cell_now = -1;
  int writes_taken = 0;
  int writes_refused = 0;

  // Apply the write to the reference two cycles after write_busy is raised, once every
  // release started before it has reached the unit, and drive it in the same cycle
  task automatic do_write(input int cell_index, input ym_win_reg_t kind, input logic [31:0] data,
                          input logic [3:0] strb, output bit taken, output bit expect_taken);
    write_busy = 1'b1;
    write_cell_now = cell_index;
    @(negedge clk);
    @(negedge clk);
    prior_base = ref_base[cell_index];
    prior_limit = ref_limit[cell_index];
    prior_enable = ref_enable[cell_index];
    prior_cell = cell_index;
    expect_taken = ref_write(cell_index, kind, data, strb);
    win_valid = 1'b1;
    win_cell = HARQ_CELL_W'(cell_index);
    win_reg = kind;
    win_data = data;
    win_strb = strb;
    do @(posedge clk); while (!win_done);
    taken = !win_refused;
    @(negedge clk);
    win_valid = 1'b0;
    win_data = 'x;
    write_busy = 1'b0;
    write_cell_now = -1;
    prior_cell = -1;
    if (taken) writes_taken++;
    else writes_refused++;
  endtask

  task automatic write_expect(input int cell_index, input ym_win_reg_t kind, input logic [31:0] data,
                              input logic [3:0] strb, input string what);
    bit taken;
    bit expect_taken;
    do_write(cell_index, kind, data, strb, taken, expect_taken);
    if (taken != expect_taken)
      fail($sformatf(
           "%s: write of cell %0d reg %s %s, expected %s",
           what,
           cell_index,
           kind.name(),
           taken ? "taken" : "refused",
           expect_taken ? "taken" : "refused"
           ));
  endtask

  task automatic set_window(input int cell_index, input logic [HARQ_PAGE_W-1:0] base,
                            input logic [HARQ_PAGE_W-1:0] limit, input bit enable, input string what);
    write_expect(cell_index, WIN_BASE_LO, base[31:0], 4'hF, what);
    write_expect(cell_index, WIN_BASE_HI, 32'(base[51:32]), 4'hF, what);
    write_expect(cell_index, WIN_LIMIT_LO, limit[31:0], 4'hF, what);
    write_expect(cell_index, WIN_LIMIT_HI, 32'(limit[51:32]), 4'hF, what);
    if (enable) write_expect(cell_index, WIN_CTRL, 32'd1, 4'h1, what);
  endtask

  // Record source, as the derivation presents a record and holds it until taken
  typedef struct {
    ym_tb_ctx_t tb;
    ym_tb_ctx_t expect_a;
    int outcome_a;
    ym_tb_ctx_t expect_b;
    int outcome_b;
  } sent_t;

  mailbox #(ym_tb_ctx_t) record_box = new();
  sent_t sent_queue[$];
  int passes = 0;
  int fails = 0;
  int unchecked = 0;
  int ambiguous = 0;
  int in_flight = 0;
  int out_bp = 20;

  initial begin
    in_valid = 1'b0;
    in_tb = '0;
    forever begin
      ym_tb_ctx_t tb;
      record_box.get(tb);
      @(negedge clk);
      in_valid = 1'b1;
      in_tb = tb;
      sent_queue.push_back(presented(tb));
      do @(posedge clk); while (!(in_ready || srst_clear));
      @(negedge clk);
      in_valid = 1'b0;
    end
  end

  // Take a checked record as the fork does, and form the record it hands on
  always @(negedge clk) out_ready = ($urandom_range(99) >= out_bp);

  assign out_valid = checked;
  assign in_ready = checked && out_ready;

  always_comb begin
    out_tb = in_tb;
    if (pass) out_tb.job.harq_addr = harq_addr;
    if (harq_acc_err) out_tb = expected_record(in_tb, 2, '0);
  end

  // Expected outcomes of a record as it is presented. A record presented while a write is
  // under way may be decided on either side of it, and a pass counts from its presentation.

  function automatic sent_t presented(input ym_tb_ctx_t tb);
    sent_t entry;
    logic [63:0] addr;
    logic [HARQ_PAGE_W-1:0] keep_base;
    logic [HARQ_PAGE_W-1:0] keep_limit;
    bit keep_enable;
    entry.tb = tb;
    entry.outcome_a = ref_check(tb, addr);
    entry.expect_a = expected_record(tb, entry.outcome_a, addr);
    entry.outcome_b = entry.outcome_a;
    entry.expect_b = entry.expect_a;
    if (prior_cell >= 0 && int'(tb.job.harq_cell) == prior_cell) begin
      keep_base = ref_base[prior_cell];
      keep_limit = ref_limit[prior_cell];
      keep_enable = ref_enable[prior_cell];
      ref_base[prior_cell] = prior_base;
      ref_limit[prior_cell] = prior_limit;
      ref_enable[prior_cell] = prior_enable;
      entry.outcome_b = ref_check(tb, addr);
      entry.expect_b = expected_record(tb, entry.outcome_b, addr);
      ref_base[prior_cell] = keep_base;
      ref_limit[prior_cell] = keep_limit;
      ref_enable[prior_cell] = keep_enable;
    end
    if (entry.outcome_a == 1) ref_count[tb.job.harq_cell]++;
    return entry;
  endfunction

  // Check each record that leaves
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && !srst_clear) begin
      sent_t entry;
      int outcome;
      entry = sent_queue.pop_front();
      in_flight--;
      outcome = entry.outcome_a;
      if (out_tb !== entry.expect_a) begin
        if (out_tb === entry.expect_b) begin
          ambiguous++;
          outcome = entry.outcome_b;
          if (entry.outcome_a == 1) ref_count[entry.tb.job.harq_cell]--;
          if (outcome == 1) ref_count[entry.tb.job.harq_cell]++;
        end else begin
          fail($sformatf(
               "record of tag %h cell %0d offset %h: got harq_addr %h acc_err %b, expected %h %b",
               entry.tb.job.tag,
               entry.tb.job.harq_cell,
               entry.tb.job.harq_addr,
               out_tb.job.harq_addr,
               out_tb.harq_acc_err,
               entry.expect_a.job.harq_addr,
               entry.expect_a.harq_acc_err
               ));
        end
      end
      if (outcome == 1) begin
        passes++;
        releasable[entry.tb.job.harq_cell]++;
      end else if (outcome == 2) begin
        fails++;
      end else begin
        unchecked++;
      end
    end
  end

  // Record generator
  function automatic logic [8:0] random_zc();
    int index;
    index = $urandom_range(50);
    if (index < 15) return 9'(2 + index);
    if (index < 23) return 9'(18 + 2 * (index - 15));
    if (index < 31) return 9'(36 + 4 * (index - 23));
    if (index < 39) return 9'(72 + 8 * (index - 31));
    if (index < 47) return 9'(144 + 16 * (index - 39));
    return 9'(288 + 32 * (index - 47));
  endfunction

  function automatic ym_tb_ctx_t random_record(input int cell_index, input logic [63:0] offset);
    ym_tb_ctx_t tb;
    tb = '0;
    tb.job.tag = 16'($urandom);
    tb.job.cookie = {$urandom, $urandom};
    tb.job.out_addr = {$urandom, $urandom} & ~64'h3F;
    tb.job.harq_en = 1'b1;
    tb.job.harq_cell = HARQ_CELL_W'(cell_index);
    tb.job.harq_addr = offset & ~64'h3F;
    tb.job.bg2 = 1'($urandom);
    tb.job.compand = 1'($urandom);
    tb.job.ndi = 1'($urandom);
    tb.job.tbs = 24'($urandom);
    tb.num_cb = CB_IDX_W'($urandom_range(152, 1));
    tb.zc = random_zc();
    tb.kprime = KP_W'($urandom);
    tb.ils = ILS_W'($urandom);
    tb.ncb = NCB_W'($urandom);
    tb.k0 = NCB_W'($urandom);
    tb.e_lo = E_W'($urandom);
    tb.e_hi = E_W'($urandom);
    tb.num_lo = CB_IDX_W'($urandom);
    tb.tb_crc24 = 1'($urandom);
    return tb;
  endfunction

  // A record of one block at Zc 2, 6,784 bytes in 8-bit storage of BG1
  function automatic ym_tb_ctx_t small_record(input int cell_index, input logic [63:0] offset);
    ym_tb_ctx_t tb;
    tb = random_record(cell_index, offset);
    tb.num_cb = CB_IDX_W'(1);
    tb.zc = 9'd2;
    tb.job.bg2 = 1'b0;
    tb.job.compand = 1'b0;
    return tb;
  endfunction

  // An illegal descriptor carries zero derived values
  function automatic ym_tb_ctx_t illegal(input ym_tb_ctx_t tb);
    ym_tb_ctx_t e;
    e = '0;
    e.job = tb.job;
    e.desc_err = 1'b1;
    return e;
  endfunction

  task automatic send(input ym_tb_ctx_t tb);
    in_flight++;
    record_box.put(tb);
  endtask

  task automatic drain();
    while (in_flight != 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // Directed check against a window: the buffer ends at the window end plus a number of bytes
  task automatic send_at_end(input int cell_index, input longint delta);
    ym_tb_ctx_t tb;
    logic [66:0] size;
    tb = random_record(cell_index, 0);
    size = (67'(ref_limit[cell_index]) - 67'(ref_base[cell_index]) + 1) << 12;
    tb.job.harq_addr = 64'(size - 67'(footprint(tb)) + 67'(delta));
    send(tb);
  endtask

  // Release a cell_index's count as the HARQ unit does
  task automatic release_one(input int cell_index);
    @(negedge clk);
    release_pulse = 1'b1;
    release_cell = HARQ_CELL_W'(cell_index);
    ref_count[cell_index]--;
    releasable[cell_index]--;
    @(negedge clk);
    release_pulse = 1'b0;
  endtask

  task automatic hard_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ref_reset();
  endtask

  // Directed tests
  task automatic test_reset_values();
    $display("ym_part_tb: reset values");
    compare_windows("reset");
  endtask

  task automatic test_write_rules();
    bit taken;
    $display("ym_part_tb: write rules");
    write_expect(0, WIN_BASE_LO, 32'h1234, 4'hF, "base of enabled cell 0");
    write_expect(1, WIN_BASE_LO, 32'h0000_1000, 4'hF, "base of disabled cell 1");
    write_expect(1, WIN_BASE_LO, 32'hAB00_0000, 4'h8, "strobed base byte 3");
    write_expect(1, WIN_BASE_HI, 32'hFFFF_FFFF, 4'hF, "base high bits 31:20 dropped");
    write_expect(1, WIN_BASE_HI, 32'h0, 4'h7, "base high three bytes");
    write_expect(1, WIN_LIMIT_LO, 32'h0000_0FFF, 4'hF, "limit below base");
    write_expect(1, WIN_LIMIT_HI, 32'h0, 4'hF, "limit high");
    compare_windows("after the base and limit writes");
    write_expect(1, WIN_CTRL, 32'h1, 4'h1, "enable with limit below base");
    write_expect(1, WIN_LIMIT_LO, 32'hAB00_1FFF, 4'hF, "limit above base");
    write_expect(1, WIN_CTRL, 32'h1, 4'h1, "enable overlapping window 0");
    write_expect(0, WIN_CTRL, 32'h0, 4'h1, "disable window 0");
    write_expect(1, WIN_CTRL, 32'h1, 4'h1, "enable over disabled window 0");
    write_expect(1, WIN_CTRL, 32'h1, 4'h1, "enable of an enabled window");
    write_expect(1, WIN_CTRL, 32'h0, 4'h2, "control write without byte 0");
    write_expect(1, WIN_CTRL, 32'hFFFF_FF00, 4'hF, "control write of 0 with other bits set");
    write_expect(1, WIN_CTRL, 32'h1, 4'h1, "enable again");
    write_expect(0, WIN_CTRL, 32'h1, 4'h1, "enable of window 0 over window 1");
    write_expect(1, WIN_LIMIT_LO, 32'h0, 4'hF, "limit of enabled window 1");
    compare_windows("after the enable rules");

    // Windows that touch at one page, and a window of one page
    set_window(2, 52'h10, 52'h1F, 1'b1, "window 2");
    set_window(3, 52'h20, 52'h20, 1'b1, "one page after window 2");
    set_window(4, 52'h1F, 52'h1F, 1'b1, "one page on window 2's last");
    write_expect(4, WIN_BASE_LO, 32'h21, 4'h1, "move window 4 past window 3");
    write_expect(4, WIN_LIMIT_LO, 32'h21, 4'h1, "limit of window 4");
    write_expect(4, WIN_CTRL, 32'h1, 4'h1, "enable window 4 after window 3");
    compare_windows("after the adjacent windows");

    // A write of a cell_index with a nonzero count is refused even while disabled
    send(small_record(2, 64'h0));
    drain();
    write_expect(2, WIN_CTRL, 32'h0, 4'h1, "disable window 2 with a count");
    write_expect(2, WIN_BASE_LO, 32'h0, 4'hF, "base of disabled window 2 with a count");
    write_expect(2, WIN_LIMIT_HI, 32'h0, 4'hF, "limit of disabled window 2 with a count");
    set_window(5, 52'h18, 52'h18, 1'b0, "window 5 inside window 2");
    write_expect(5, WIN_CTRL, 32'h1, 4'h1, "enable over a disabled window with a count");
    send(small_record(2, 64'h0));
    drain();
    compare_windows("after the disable with a count");
    release_one(2);
    compare_windows("after the release");
    write_expect(5, WIN_CTRL, 32'h1, 4'h1, "enable after the count reached 0");
    write_expect(2, WIN_BASE_LO, 32'h40, 4'h1, "base of window 2 after the count reached 0");
    compare_windows("after the window moved");
  endtask

  task automatic test_check_edges();
    $display("ym_part_tb: check edges");
    hard_reset();
    compare_windows("reset before the edges");

    // Window 0 ends at 2^64
    send_at_end(0, 0);
    send_at_end(0, 64);
    send_at_end(0, -64);
    send(random_record(0, 64'hFFFF_FFFF_FFFF_FFC0));
    send(random_record(0, 64'h0000_1000_0000_0000));
    send(random_record(0, 64'h0000_2000_0000_0040));
    drain();

    // A window that ends at 2^64 from a nonzero base, and offsets near 2^64
    write_expect(0, WIN_CTRL, 32'h0, 4'h1, "disable window 0");
    set_window(1, 52'hF_FFFF_0000_0000, PAGE_MAX, 1'b1, "window 1 to 2^64");
    set_window(2, 52'h0_0000_0000_0100, 52'h0_0000_0000_01FF, 1'b1, "window 2 of 256 pages");
    send_at_end(1, 0);
    send_at_end(1, 64);
    send_at_end(2, 0);
    send_at_end(2, 64);
    send_at_end(2, -4096);
    send(random_record(2, 64'hFFFF_FFFF_FFFF_FFC0));
    send(random_record(1, 64'hFFFF_FFFF_FFFF_FFC0));
    send(random_record(2, 64'h8000_0000_0000_0000));
    send(random_record(1, 64'h0000_0FFF_FFFF_FFC0));
    drain();

    // Every cause of a fail, a disabled cell_index and cells past HARQ_CELLS
    send(random_record(0, 0));
    send(random_record(3, 0));
    for (int c = HARQ_CELLS; c < HARQ_CELLS_MAX; c++) send(random_record(c, 0));
    send(illegal(random_record(5, 0)));
    begin
      ym_tb_ctx_t tb;
      tb = random_record(7, 64'hFFFF_FFFF_FFFF_FFC0);
      tb.job.harq_en = 1'b0;
      send(tb);
    end
    drain();

    // A window of one page is smaller than every footprint
    set_window(3, 52'h300, 52'h300, 1'b1, "window 3 of one page");
    send(random_record(3, 0));
    drain();
    compare_windows("after the edges");
  endtask

  // Random windows, checks, releases and backpressure
  task automatic test_random();
    int checks_sent = 0;
    bit checks_done = 1'b0;
    bit writes_done = 1'b0;
    $display("ym_part_tb: %0d random checks and %0d random writes", RANDOM_CHECKS, RANDOM_WRITES);
    hard_reset();
    fork
      begin
        for (int n = 0; n < RANDOM_CHECKS; n++) begin
          int cell_index;
          logic [63:0] offset;
          ym_tb_ctx_t tb;
          cell_index = $urandom_range(HARQ_CELLS + 1);
          tb = random_record(cell_index % HARQ_CELLS_MAX, 0);
          case ($urandom_range(
              5
          ))
            0: offset = {$urandom, $urandom};
            1: offset = 64'hFFFF_FFFF_FFFF_FFC0 - 64'($urandom_range(4096) * 64);
            2: offset = 64'($urandom_range(1 << 20) * 64);
            default: begin
              if (cell_index < HARQ_CELLS) begin
                logic [66:0] size;
                size = (67'(ref_limit[cell_index]) - 67'(ref_base[cell_index]) + 1) << 12;
                offset = 64'(size - 67'(footprint(tb)) + 67'(64 * (int'($urandom_range(4)) - 2)));
              end else begin
                offset = 0;
              end
            end
          endcase
          tb.job.harq_addr = offset & ~64'h3F;
          if ($urandom_range(9) == 0) tb.job.harq_en = 1'b0;
          if ($urandom_range(12) == 0) tb = illegal(tb);
          while (record_box.num() > 1) @(posedge clk);
          send(tb);
          checks_sent++;
          repeat ($urandom_range(6)) @(posedge clk);
          if (n % 1000 == 999) $display("ym_part_tb: %0d random checks sent", n + 1);
        end
        checks_done = 1'b1;
        wait (writes_done);
      end
      begin
        for (int n = 0; n < RANDOM_WRITES || !checks_done; n++) begin
          int cell_index;
          ym_win_reg_t kind;
          logic [31:0] data;
          logic [3:0] strb;
          bit expect_taken;
          bit taken;
          cell_index = $urandom_range(HARQ_CELLS - 1);
          kind = ym_win_reg_t'($urandom_range(4));
          case ($urandom_range(
              3
          ))
            0: data = $urandom;
            1: data = $urandom_range(64);
            2: data = 32'(ref_base[cell_index][31:0] + $urandom_range(64));
            default: data = 32'hFFFF_FFFF;
          endcase
          strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
          if (kind == WIN_CTRL) begin
            data = 32'($urandom_range(2) != 0);
            if ($urandom_range(7) == 0) strb = 4'($urandom);
          end
          if (kind == WIN_BASE_HI || kind == WIN_LIMIT_HI) begin
            if ($urandom_range(3) != 0)
              data = (kind == WIN_LIMIT_HI && $urandom_range(1)) ? 32'hF_FFFF : 32'd0;
          end
          do_write(cell_index, kind, data, strb, taken, expect_taken);
          if (taken != expect_taken)
            fail($sformatf(
                 "random write %0d of cell %0d reg %s: %s, expected %s",
                 n,
                 cell_index,
                 kind.name(),
                 taken ? "taken" : "refused",
                 expect_taken ? "taken" : "refused"
                 ));
          repeat ($urandom_range(8)) @(posedge clk);
        end
        writes_done = 1'b1;
      end
      begin
        // Give back passed counts a quarter cycle after the edge, so that a write raised at
        // the next falling edge is decided after the release
        forever begin
          int cell_index;
          repeat ($urandom_range(12)) @(posedge clk);
          #0.5;
          cell_index = $urandom_range(HARQ_CELLS - 1);
          if (!write_busy && releasable[cell_index] > 0) begin
            release_pulse = 1'b1;
            release_cell = HARQ_CELL_W'(cell_index);
            ref_count[cell_index]--;
            releasable[cell_index]--;
            @(posedge clk);
            #0.5;
            release_pulse = 1'b0;
          end
        end
      end
    join_any
    disable fork;
    @(negedge clk);
    release_pulse = 1'b0;
    drain();
    compare_windows("after the random test");
  endtask

  // Passes and releases of one cell_index in the same cycle
  task automatic test_pass_and_release();
    int both = 0;
    $display("ym_part_tb: passes and releases in one cycle");
    hard_reset();
    for (int n = 0; n < 8; n++) send(random_record(0, 64'(n) << 24));
    drain();
    compare_windows("after eight passes");
    for (int round = 0; round < 200; round++) begin
      fork
        send(random_record(0, 64'(round) << 24));
        begin
          repeat (1 + (round % 7)) @(posedge clk);
          release_one(0);
        end
      join
      drain();
    end
    compare_windows("after the passes and releases");
  endtask

  // Count the cycles of a pass and a release of one cell, as coverage only
  int pass_release_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && u_dut.pass_now && release_pulse && u_dut.chk_cell_r == release_cell) pass_release_cycles++;
  end

  // Soft reset clears the counts and keeps the windows, also with a record in flight
  task automatic test_soft_reset();
    $display("ym_part_tb: decode soft reset");
    hard_reset();
    set_window(1, 52'h100, 52'h1FF, 1'b0, "window 1 before the soft reset");
    for (int n = 0; n < 5; n++) send(random_record(0, 64'(n) << 30));
    drain();
    send(random_record(0, 64'h1000_0000));
    repeat (2) @(posedge clk);
    @(negedge clk);
    srst_clear = 1'b1;
    @(negedge clk);
    srst_clear = 1'b0;
    repeat (3) @(posedge clk);
    if (in_flight != 0) begin
      void'(sent_queue.pop_back());
      in_flight = 0;
    end
    ref_soft_reset();
    compare_windows("after the soft reset");

    // A check in the first cycle after the clear
    send(random_record(0, 64'h2000_0000));
    drain();
    write_expect(0, WIN_CTRL, 32'h0, 4'h1, "disable after the soft reset");
    write_expect(0, WIN_BASE_LO, 32'h0, 4'hF, "base of window 0 with a count after the soft reset");
    compare_windows("after the check that followed the soft reset");

    // Windows survive a soft reset and only the reset restores them
    @(negedge clk);
    srst_clear = 1'b1;
    @(negedge clk);
    srst_clear = 1'b0;
    ref_soft_reset();
    compare_windows("after the second soft reset");
    hard_reset();
    compare_windows("after the reset");
  endtask

  initial begin
    win_cell = '0;
    win_reg = WIN_CTRL;
    win_data = '0;
    win_strb = '0;
    ref_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    test_reset_values();
    test_write_rules();
    test_check_edges();
    test_pass_and_release();
    test_soft_reset();
    test_random();
    $display("ym_part_tb: %0d passes, %0d fails, %0d unchecked, %0d decided on the other side of a write",
             passes, fails, unchecked, ambiguous);
    $display("ym_part_tb: %0d writes taken, %0d refused, %0d cycles with a pass and a release of one cell",
             writes_taken, writes_refused, pass_release_cycles);
    if (passes < 100 || fails < 100) fail("too few passes or fails");
    if (pass_release_cycles == 0) fail("no pass met a release of its cell");
    if (errors == 0) $display("PASS ym_part");
    else $error("ym_part_tb: %0d errors", errors);
    $finish;
  end

endmodule
