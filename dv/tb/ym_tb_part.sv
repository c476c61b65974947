// HARQ window checks and register operations

module ym_tb_part
  import ym_pkg::*;
  import ym_tb_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  input logic o_s_axil_bvalid,
  input logic i_s_axil_bready,
  input logic [1:0] o_s_axil_bresp,
  input logic i_s_axil_arvalid,
  input logic o_s_axil_arready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  input logic o_s_axil_rvalid,
  input logic i_s_axil_rready,
  input logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  input logic o_m_axi_harq_awvalid,
  input logic i_m_axi_harq_awready,
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_awaddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_awlen,
  input logic o_m_axi_harq_arvalid,
  input logic i_m_axi_harq_arready,
  input logic [AXI_ADDR_W-1:0] o_m_axi_harq_araddr,
  input logic [AXI_LEN_W-1:0] o_m_axi_harq_arlen
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned CELLS = 8;
  localparam int unsigned PAGE_W = 52;
  localparam logic [AXIL_ADDR_W-1:0] WIN_FIRST = 12'h200;
  localparam logic [AXIL_ADDR_W-1:0] CTRL_FIRST = 12'h300;
  localparam logic [AXIL_ADDR_W-1:0] ENC_CONTROL = 12'h100;
  localparam logic [AXIL_ADDR_W-1:0] IRQ_STATUS = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] IRQ_ENABLE = 12'h064;
  localparam int unsigned IRQ_HARQ_ACC = 8;
  localparam int unsigned POLL_GAP = 16;
  localparam int unsigned SRST_POLL_LIMIT = 10_000;

  // One line of part.txt
  typedef struct {
    string phase;
    string kind;
    longint unsigned arg[5];
  } ym_tb_part_op_t;

  ym_tb_part_op_t ops[$];
  int unsigned buffer_cell[$];
  logic [64:0] buffer_first[$];
  logic [64:0] buffer_end[$];
  int check_cell[$];
  int check_cause[$];
  bit loaded = 0;
  bit ops_mode = 0;
  bit srst_counts = 0;
  int unsigned accesses = 0;
  int unsigned outside = 0;
  bit harq_acc_irq_seen = 0;
  int unsigned last_count[CELLS];

  // Read part.txt; a case generated without it checks no windows
  function automatic void load(string dir);
    int fd;
    string line;
    string words[$];
    ym_tb_part_op_t op;
    fd = $fopen({dir, "/part.txt"}, "r");
    if (fd == 0) begin
      $display("[tb] part.txt: none, HARQ windows not checked");
      return;
    end
    loaded = 1;
    while ($fgets(
        line, fd
    )) begin
      split_words(line, words);
      if (words.size() < 1 || words[0].substr(0, 0) == "#") continue;
      if (words[0] == "buffer" && words.size() == 4) begin
        buffer_cell.push_back(int'(parse_number(words[1])));
        buffer_first.push_back(65'(parse_number(words[2])));
        buffer_end.push_back(65'(parse_number(words[2])) + 65'(parse_number(words[3])));
      end else if (words[0] == "check" && words.size() == 4) begin
        check_cell.push_back(int'(parse_number(words[2])));
        check_cause.push_back(int'(parse_number(words[3])));
      end else if (words[0] == "srst_counts" && words.size() == 2) begin
        srst_counts = parse_number(words[1]) != 0;
      end else if (words.size() >= 2) begin
        op.phase = words[0];
        op.kind = words[1];
        foreach (op.arg[i]) op.arg[i] = (i + 2 < words.size()) ? parse_number(words[i+2]) : 0;
        ops.push_back(op);
        if (op.phase == "run") ops_mode = 1;
      end else begin
        note_error($sformatf("part.txt: cannot read '%s'", line));
      end
    end
    $fclose(fd);
    $display("[tb] part.txt: %0d checked buffers, %0d register operations%s", buffer_cell.size(), ops.size(),
             ops_mode ? ", run by the case" : "");
  endfunction

  // Windows as the register slave answered the writes, with the value of a write still open
  logic [PAGE_W-1:0] win_base[CELLS];
  logic [PAGE_W-1:0] win_limit[CELLS];
  logic [PAGE_W-1:0] open_base[CELLS];
  logic [PAGE_W-1:0] open_limit[CELLS];
  bit open_valid[CELLS];
  logic [AXIL_ADDR_W-1:0] write_addr[$];
  logic [AXIL_DATA_W-1:0] write_data[$];
  logic [AXIL_DATA_W/8-1:0] write_strb[$];
  logic [AXIL_ADDR_W-1:0] pair_addr[$];
  logic [AXIL_DATA_W-1:0] pair_data[$];
  logic [AXIL_DATA_W/8-1:0] pair_strb[$];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // Apply a window write to a base and a limit
  function automatic void apply(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb,
                                inout logic [PAGE_W-1:0] base, inout logic [PAGE_W-1:0] limit);
    logic [PAGE_W-1:0] page;
    logic [31:0] word;
    bit is_limit;
    bit high;
    is_limit = addr[3];
    high = addr[2];
    page = is_limit ? limit : base;
    word = high ? {12'b0, page[PAGE_W-1:32]} : page[31:0];
    word = merge(word, data, strb);
    if (high) page[PAGE_W-1:32] = word[PAGE_W-33:0];
    else page[31:0] = word;
    if (is_limit) limit = page;
    else base = page;
  endfunction

  function automatic int window_cell(logic [AXIL_ADDR_W-1:0] addr);
    if (addr < WIN_FIRST || addr >= WIN_FIRST + AXIL_ADDR_W'(16 * CELLS) || addr[1:0] != 2'b00) return -1;
    return int'((addr - WIN_FIRST) >> 4);
  endfunction

  always @(posedge i_clk) begin
    int cell_id;
    logic [PAGE_W-1:0] base;
    logic [PAGE_W-1:0] limit;
    if (!i_rst_n) begin
      foreach (win_base[n]) begin
        win_base[n] = '0;
        win_limit[n] = n == 0 ? '1 : '0;
        open_valid[n] = 0;
      end
      write_addr.delete();
      write_data.delete();
      write_strb.delete();
      pair_addr.delete();
      pair_data.delete();
      pair_strb.delete();
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) write_addr.push_back(i_s_axil_awaddr);
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        write_data.push_back(i_s_axil_wdata);
        write_strb.push_back(i_s_axil_wstrb);
      end

      // A paired write may act from now until its response
      while (write_addr.size() != 0 && write_data.size() != 0) begin
        pair_addr.push_back({write_addr[0][AXIL_ADDR_W-1:2], 2'b00});
        pair_data.push_back(write_data.pop_front());
        pair_strb.push_back(write_strb.pop_front());
        void'(write_addr.pop_front());
        cell_id = window_cell(pair_addr[$]);
        if (cell_id >= 0) begin
          base = open_valid[cell_id] ? open_base[cell_id] : win_base[cell_id];
          limit = open_valid[cell_id] ? open_limit[cell_id] : win_limit[cell_id];
          apply(pair_addr[$], pair_data[$], pair_strb[$], base, limit);
          open_base[cell_id] = base;
          open_limit[cell_id] = limit;
          open_valid[cell_id] = 1;
        end
      end
      if (o_s_axil_bvalid && i_s_axil_bready && pair_addr.size() != 0) begin
        cell_id = window_cell(pair_addr[0]);
        if (cell_id >= 0) begin
          if (o_s_axil_bresp == AXI_RESP_OKAY)
            apply(pair_addr[0], pair_data[0], pair_strb[0], win_base[cell_id], win_limit[cell_id]);
          open_valid[cell_id] = 0;
        end
        void'(pair_addr.pop_front());
        void'(pair_data.pop_front());
        void'(pair_strb.pop_front());
      end
    end
  end

  // A burst lies in a window when it starts at or above the base page and ends by the limit page
  function automatic bit in_window(logic [64:0] first, logic [64:0] last_end, logic [PAGE_W-1:0] base,
                                   logic [PAGE_W-1:0] limit);
    return first >= {1'b0, base, 12'h000} && last_end <= {1'b0, limit, 12'h000} + 65'h1000;
  endfunction

  // Every HARQ burst lies in a checked buffer and in the window of that buffer's cell
  function automatic void check_access(string kind, logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len);
    logic [64:0] first;
    logic [64:0] last_end;
    bit in_buffer;
    int cell_id;
    first = {1'b0, addr};
    last_end = first + 65'((int'(len) + 1) * BEAT_BYTES);
    in_buffer = 0;
    accesses++;
    foreach (buffer_cell[i]) begin
      if (first < buffer_first[i] || last_end > buffer_end[i]) continue;
      in_buffer = 1;
      cell_id = int'(buffer_cell[i]);
      if (cell_id < int'(CELLS) && (in_window(
              first, last_end, win_base[cell_id], win_limit[cell_id]
          ) || (open_valid[cell_id] && in_window(
              first, last_end, open_base[cell_id], open_limit[cell_id]
          ))))
        return;
    end
    outside++;
    if (!in_buffer)
      note_error($sformatf(
                 "HARQ %s at %h of %0d beats lies in no buffer that passed its check", kind, addr, len + 1));
    else
      note_error($sformatf(
                 "HARQ %s at %h of %0d beats lies outside the window of its cell %0d (pages %h to %h)",
                 kind,
                 addr,
                 len + 1,
                 cell_id,
                 win_base[cell_id],
                 win_limit[cell_id]
                 ));
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && loaded) begin
      if (o_m_axi_harq_arvalid && i_m_axi_harq_arready)
        check_access("read", o_m_axi_harq_araddr, o_m_axi_harq_arlen);
      if (o_m_axi_harq_awvalid && i_m_axi_harq_awready)
        check_access("write", o_m_axi_harq_awaddr, o_m_axi_harq_awlen);
    end
  end

  // Note IRQ_STATUS reads that show the HARQ access cause
  logic [AXIL_ADDR_W-1:0] read_addr[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_addr.delete();
    end else begin
      if (i_s_axil_arvalid && o_s_axil_arready) read_addr.push_back(i_s_axil_araddr);
      if (o_s_axil_rvalid && i_s_axil_rready && read_addr.size() != 0) begin
        if (read_addr[0] == IRQ_STATUS && o_s_axil_rdata[IRQ_HARQ_ACC]) harq_acc_irq_seen = 1;
        void'(read_addr.pop_front());
      end
    end
  end

  // Register operations of one phase
  task automatic write_op(ym_tb_part_op_t op);
    logic [1:0] resp;
    ym_tb.u_regs.write32(AXIL_ADDR_W'(op.arg[0]), 32'(op.arg[1]), resp, 1'b0, 4'(op.arg[2]));
    if (resp !== 2'(op.arg[3]))
      note_error($sformatf(
                 "%s: write of %h = %h, strobes %h: response %0d, expected %0d",
                 op.phase,
                 op.arg[0],
                 op.arg[1],
                 op.arg[2],
                 resp,
                 op.arg[3]
                 ));
    else if (resp != AXI_RESP_OKAY) ym_tb.u_cover_part.sample_refused(int'(op.arg[4]));
  endtask

  task automatic read_op(ym_tb_part_op_t op);
    logic [31:0] data;
    int cell_id;
    ym_tb.u_regs.read_ok(AXIL_ADDR_W'(op.arg[0]), data);
    if (((data ^ 32'(op.arg[1])) & 32'(op.arg[2])) != 0)
      note_error(
          $sformatf(
          "%s: register %h reads %h, expected %h (mask %h)", op.phase, op.arg[0], data, op.arg[1], op.arg[2]
          ));
    cell_id = int'((op.arg[0] - 64'(CTRL_FIRST)) >> 2);
    if (op.arg[0] >= 64'(CTRL_FIRST) && cell_id < int'(CELLS)) last_count[cell_id] = data[15:8];
  endtask

  // Poll a cell's COUNT until it holds the value
  task automatic wait_count(int cell_id, int unsigned value);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (POLL_GAP + ym_tb.u_regs.next_rand() % POLL_GAP) @(posedge i_clk);
      ym_tb.u_regs.read_ok(CTRL_FIRST + AXIL_ADDR_W'(4 * cell_id), data);
      polls++;
    end while (data[15:8] != 8'(value));
    last_count[cell_id] = data[15:8];
    $display("[tb] cycle %0d: cell %0d COUNT %0d after %0d reads", ym_tb.cycle, cell_id, value, polls);
  endtask

  // Encode soft reset, then wait for its end
  task automatic encode_soft_reset();
    logic [31:0] data;
    int unsigned polls;
    bit counts;
    counts = 0;
    foreach (last_count[n]) counts |= last_count[n] != 0;
    ym_tb.u_regs.read_ok(ENC_CONTROL, data);
    ym_tb.u_regs.write_ok(ENC_CONTROL, data | 32'h2);
    polls = 0;
    do begin
      ym_tb.u_regs.read_ok(ENC_CONTROL, data);
      polls++;
    end while (data[1] && polls < SRST_POLL_LIMIT);
    if (data[1]) note_error("encode soft reset does not end");
    if (counts) ym_tb.u_cover_part.sample_soft_reset(2);
    $display("[tb] cycle %0d: encode soft reset done after %0d reads", ym_tb.cycle, polls);
  endtask

  task automatic run_phase(string phase);
    int unsigned done;
    done = 0;
    foreach (ops[i]) begin
      if (ops[i].phase != phase) continue;
      done++;
      case (ops[i].kind)
        "write": write_op(ops[i]);
        "read": read_op(ops[i]);
        "post": begin
          ym_tb.u_regs.write_ok(REG_DESC_PROD, 32'(int'(ops[i].arg[0]) % ym_tb.desc_size));
          ym_tb.submitted = int'(ops[i].arg[0]);
          $display("[tb] cycle %0d: %0d jobs posted", ym_tb.cycle, ops[i].arg[0]);
        end
        "send": begin
          ym_tb.u_llr_src.pause_at = longint'(ops[i].arg[0]);
          $display("[tb] cycle %0d: LLR beats up to %0d let through", ym_tb.cycle, ops[i].arg[0]);
        end
        "send_all": begin
          ym_tb.u_llr_src.pause_at = -1;
          $display("[tb] cycle %0d: every LLR beat let through", ym_tb.cycle);
        end
        "wait_count": wait_count(int'(ops[i].arg[0]), int'(ops[i].arg[1]));
        "wait_cmpl": ym_tb.wait_completions(int'(ops[i].arg[0]), ym_tb.expect_completions);
        "enc_srst": encode_soft_reset();
        "cycles": repeat (int'(ops[i].arg[0])) @(posedge i_clk);
        default: note_error($sformatf("part.txt: unknown operation %s", ops[i].kind));
      endcase
      if (error_count > 20) ym_tb.finish_case();
    end
    if (done != 0)
      $display("[tb] cycle %0d: %0d %s operations on the HARQ windows done", ym_tb.cycle, done, phase);
  endtask

  // Window setup before the first doorbell
  task automatic setup();
    foreach (last_count[n]) last_count[n] = 0;
    ym_tb.expect_reg(REG_BUILD, 32'(CELLS) << 24, 32'hFF00_0000, "BUILD HARQ_CELLS");
    run_phase("setup");
  endtask

  // Jobs, packets and window writes in the order of the case, then every completion
  task automatic run_ops();
    ym_tb.write_time_base();
    run_phase("run");
    ym_tb.u_llr_src.pause_at = -1;
    ym_tb.wait_completions(ym_tb.expect_completions, ym_tb.expect_completions);
  endtask

  // Windows kept and counts cleared by a decode soft reset
  task automatic after_soft_reset();
    ym_tb.u_cover_part.sample_soft_reset(srst_counts ? 0 : 1);
    run_phase("srst");
  endtask

  // Check outcomes of the completions, and the HARQ access cause in interrupt mode
  task automatic final_checks();
    logic [31:0] enable;
    bit expected;
    expected = 0;
    foreach (check_cause[k]) begin
      if (k >= ym_tb.cmpl_entry.size()) break;
      if (check_cause[k] <= 5) ym_tb.u_cover_part.sample_check(check_cause[k]);
      expected |= check_cause[k] inside {[1 : 4]};
    end
    ym_tb.u_regs.read_ok(IRQ_ENABLE, enable);
    if (ym_tb.irq_mode && enable[IRQ_HARQ_ACC] && expected && !harq_acc_irq_seen)
      note_error("no IRQ_STATUS read showed HARQ_ACC, although a completion has harq_acc_err");
    if (loaded)
      $display(
          "[tb] HARQ windows: %0d bursts checked, %0d outside, %0d checked buffers",
          accesses,
          outside,
          buffer_cell.size()
      );
  endtask

endmodule
