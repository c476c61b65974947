// Register slave, counters and interrupt

module ym_regs
  import ym_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter bit DUAL_ISSUE = 1'b1,
  parameter bit HARQ_COMPAND = 1'b1,
  parameter int unsigned DEC_CORES = 2,
  parameter int unsigned HARQ_CELLS = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,

  input  logic i_s_axil_awvalid,
  output logic o_s_axil_awready,
  /* verilator lint_off UNUSEDSIGNAL */
  // Registers are word-wide, so the byte offset of an address is ignored
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic i_s_axil_wvalid,
  output logic o_s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  output logic o_s_axil_bvalid,
  input  logic i_s_axil_bready,
  output logic [1:0] o_s_axil_bresp,
  input  logic i_s_axil_arvalid,
  output logic o_s_axil_arready,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic o_s_axil_rvalid,
  input  logic i_s_axil_rready,
  output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
  output logic [1:0] o_s_axil_rresp,

  output logic o_enable,
  output logic [AXI_ADDR_W-1:0] o_desc_base,
  output logic [16:0] o_desc_size,
  output logic [15:0] o_desc_prod,
  output logic [AXI_ADDR_W-1:0] o_cmpl_base,
  output logic [16:0] o_cmpl_size,
  output logic [15:0] o_cmpl_cons,
  output logic o_srst_request,
  output logic o_time_load,
  output logic [TIME_W-1:0] o_time_value,
  output logic [RESV_UNIT_W-1:0] o_reserve_unit,

  // Window writes, decided by the partition unit, and window state
  output logic o_win_valid,
  output logic [HARQ_CELL_W-1:0] o_win_cell,
  output ym_win_reg_t o_win_reg,
  output logic [AXIL_DATA_W-1:0] o_win_data,
  output logic [AXIL_DATA_W/8-1:0] o_win_strb,
  input  logic i_win_done,
  input  logic i_win_refused,
  input  logic [HARQ_PAGE_W-1:0] i_harq_base[HARQ_CELLS],
  input  logic [HARQ_PAGE_W-1:0] i_harq_limit[HARQ_CELLS],
  input  logic [HARQ_CELLS-1:0] i_harq_enable,
  input  logic [HARQ_COUNT_W-1:0] i_harq_count[HARQ_CELLS],

  // Encode ring configuration
  output logic o_enc_enable,
  output logic [AXI_ADDR_W-1:0] o_enc_desc_base,
  output logic [16:0] o_enc_desc_size,
  output logic [15:0] o_enc_desc_prod,
  output logic [AXI_ADDR_W-1:0] o_enc_cmpl_base,
  output logic [16:0] o_enc_cmpl_size,
  output logic [15:0] o_enc_cmpl_cons,
  output logic o_enc_srst_request,

  input  logic i_srst_active,
  input  logic i_srst_clear,
  input  logic i_busy,
  input  logic i_halted,
  input  logic [15:0] i_desc_cons,
  input  logic [15:0] i_cmpl_prod,
  input  logic [TIME_W-1:0] i_time,
  input  logic [15:0] i_iter_cycles[DEC_CORES],

  input  logic i_cmpl_event,
  input  logic i_cmpl_write_err,
  input  logic i_halt_event,
  input  logic i_tag_drop,
  input  logic i_desc_err_event,
  input  logic i_len_err_event,
  input  logic i_harq_err_event,
  input  logic i_out_err_event,
  input  logic i_harq_acc_err_event,
  input  logic i_perf_block,
  input  logic [DEC_CORES-1:0] i_perf_core_block,
  input  logic [DEC_CORES-1:0] i_perf_iter,
  input  logic i_perf_soft_block,
  input  logic i_budget_stop_event,
  input  logic i_deadline_event,

  // Encode direction state and events
  input  logic i_enc_srst_active,
  input  logic i_enc_srst_clear,
  input  logic i_enc_busy,
  input  logic i_enc_halted,
  input  logic [15:0] i_enc_desc_cons,
  input  logic [15:0] i_enc_cmpl_prod,
  input  logic i_enc_cmpl_event,
  input  logic i_enc_cmpl_write_err,
  input  logic i_enc_halt_event,
  input  logic i_enc_desc_err_event,
  input  logic i_enc_read_err_event,
  input  logic i_enc_out_err_event,
  input  logic i_enc_perf_block,

  output logic o_irq
);

  localparam int unsigned NUM_COUNTERS = 18;
  localparam int unsigned CNT_ERR_TAG = 0;
  localparam int unsigned CNT_ERR_DESC = 1;
  localparam int unsigned CNT_ERR_LENGTH = 2;
  localparam int unsigned CNT_ERR_HARQ = 3;
  localparam int unsigned CNT_ERR_WRITE = 4;
  localparam int unsigned CNT_PERF_BLOCKS = 5;
  localparam int unsigned CNT_PERF_ITERS = 6;
  localparam int unsigned CNT_PERF_BUSY = 7;
  localparam int unsigned CNT_PERF_CORE0 = 8;
  localparam int unsigned CNT_PERF_CORE1 = 9;
  localparam int unsigned CNT_PERF_BUDGET_STOPS = 10;
  localparam int unsigned CNT_ERR_DEADLINE = 11;
  localparam int unsigned CNT_PERF_SOFT_BLOCKS = 12;
  localparam int unsigned CNT_ENC_ERR_DESC = 13;
  localparam int unsigned CNT_ENC_ERR_READ = 14;
  localparam int unsigned CNT_ENC_ERR_WRITE = 15;
  localparam int unsigned CNT_ENC_PERF_BLOCKS = 16;
  localparam int unsigned CNT_ERR_HARQ_ACC = 17;
  localparam int unsigned MAX_CORES = 2;
  localparam logic [16:0] RING_MAX = 17'd65536;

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

  // Address of a counter register
  function automatic logic [AXIL_ADDR_W-1:0] counter_addr(input int index);
    case (index)
      CNT_ERR_TAG: return REG_ERR_TAG;
      CNT_ERR_DESC: return REG_ERR_DESC;
      CNT_ERR_LENGTH: return REG_ERR_LENGTH;
      CNT_ERR_HARQ: return REG_ERR_HARQ;
      CNT_ERR_WRITE: return REG_ERR_WRITE;
      CNT_PERF_BLOCKS: return REG_PERF_BLOCKS;
      CNT_PERF_ITERS: return REG_PERF_ITERS;
      CNT_PERF_CORE0: return REG_PERF_CORE_BLOCKS;
      CNT_PERF_CORE1: return REG_PERF_CORE_BLOCKS + AXIL_ADDR_W'(4);
      CNT_PERF_BUDGET_STOPS: return REG_PERF_BUDGET_STOPS;
      CNT_ERR_DEADLINE: return REG_ERR_DEADLINE;
      CNT_PERF_SOFT_BLOCKS: return REG_PERF_SOFT_BLOCKS;
      CNT_ENC_ERR_DESC: return REG_ENC_ERR_DESC;
      CNT_ENC_ERR_READ: return REG_ENC_ERR_READ;
      CNT_ENC_ERR_WRITE: return REG_ENC_ERR_WRITE;
      CNT_ENC_PERF_BLOCKS: return REG_ENC_PERF_BLOCKS;
      CNT_ERR_HARQ_ACC: return REG_ERR_HARQ_ACC;
      default: return REG_PERF_BUSY;
    endcase
  endfunction

  // Decode the window register of an address, none for cells from HARQ_CELLS up
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic win_addr(input logic [AXIL_ADDR_W-1:0] addr);
    if (addr[AXIL_ADDR_W-1:8] == REG_HARQ_WIN[AXIL_ADDR_W-1:8]) return 32'(addr[7:4]) < HARQ_CELLS;
    if (addr[AXIL_ADDR_W-1:6] == REG_HARQ_CTRL[AXIL_ADDR_W-1:6]) return 32'(addr[5:2]) < HARQ_CELLS;
    return 1'b0;
  endfunction

  function automatic logic [HARQ_CELL_W-1:0] win_cell(input logic [AXIL_ADDR_W-1:0] addr);
    return (addr[AXIL_ADDR_W-1:8] == REG_HARQ_WIN[AXIL_ADDR_W-1:8]) ? addr[7:4] : addr[5:2];
  endfunction

  function automatic ym_win_reg_t win_reg(input logic [AXIL_ADDR_W-1:0] addr);
    if (addr[AXIL_ADDR_W-1:8] != REG_HARQ_WIN[AXIL_ADDR_W-1:8]) return WIN_CTRL;
    case (addr[3:2])
      2'd0: return WIN_BASE_LO;
      2'd1: return WIN_BASE_HI;
      2'd2: return WIN_LIMIT_LO;
      default: return WIN_LIMIT_HI;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic ring_size_ok(input logic [31:0] value);
    return value != '0 && value <= 32'(RING_MAX);
  endfunction

  // Add up to two events, wrapping at 32 bits
  function automatic logic [31:0] count_add(input logic [31:0] value, input logic [1:0] step);
    return value + 32'(step);
  endfunction

  logic up_r;
  logic aw_full_r;
  logic [AXIL_ADDR_W-1:2] aw_addr_r;
  logic w_full_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W/8-1:0] w_strb_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic ar_pending_r;
  logic [AXIL_ADDR_W-1:2] ar_addr_r;
  logic rvalid_r;
  logic [AXIL_DATA_W-1:0] rdata_r;

  logic enable_r;
  logic [AXI_ADDR_W-1:0] desc_base_r;
  logic [16:0] desc_size_r;
  logic [15:0] desc_prod_r;
  logic [AXI_ADDR_W-1:0] cmpl_base_r;
  logic [16:0] cmpl_size_r;
  logic [15:0] cmpl_cons_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic write_err_r;
  logic [RESV_UNIT_W-1:0] reserve_r;
  logic enc_enable_r;
  logic [AXI_ADDR_W-1:0] enc_desc_base_r;
  logic [16:0] enc_desc_size_r;
  logic [15:0] enc_desc_prod_r;
  logic [AXI_ADDR_W-1:0] enc_cmpl_base_r;
  logic [16:0] enc_cmpl_size_r;
  logic [15:0] enc_cmpl_cons_r;
  logic enc_write_err_r;
  logic [31:0] counter_r [NUM_COUNTERS];

  logic write_ready;
  logic win_write;
  logic do_write;
  logic [AXIL_ADDR_W-1:0] waddr;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [1:0] count_step [NUM_COUNTERS];
  logic [MAX_CORES-1:0] core_block;
  logic [15:0] iter_cycles[MAX_CORES];
  logic [31:0] read_value;
  logic [31:0] win_read_value;
  logic [AXIL_ADDR_W-1:0] raddr;
  ym_win_reg_t read_reg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Hold address and data until both halves of a write are in
  assign o_s_axil_awready = up_r && !aw_full_r;
  assign o_s_axil_wready = up_r && !w_full_r;
  assign write_ready = aw_full_r && w_full_r && !bvalid_r;
  assign do_write = write_ready && !win_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r <= 1'b0;
      bvalid_r <= 1'b0;
      bresp_r <= AXI_RESP_OKAY;
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) aw_full_r <= 1'b1;
      else if (do_write || i_win_done) aw_full_r <= 1'b0;
      if (i_s_axil_wvalid && o_s_axil_wready) w_full_r <= 1'b1;
      else if (do_write || i_win_done) w_full_r <= 1'b0;
      if (do_write || i_win_done) begin
        bvalid_r <= 1'b1;
        bresp_r <= (i_win_done && i_win_refused) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_axil_awvalid && o_s_axil_awready) aw_addr_r <= i_s_axil_awaddr[AXIL_ADDR_W-1:2];
    if (i_s_axil_wvalid && o_s_axil_wready) begin
      w_data_r <= i_s_axil_wdata;
      w_strb_r <= i_s_axil_wstrb;
    end
  end

  assign waddr = {aw_addr_r, 2'b00};
  assign wdata = w_data_r;
  assign wstrb = w_strb_r;

  // Hand a window write to the partition unit and answer it only with its decision
  assign win_write = win_addr(waddr);
  assign o_win_valid = write_ready && win_write;
  assign o_win_cell = win_cell(waddr);
  assign o_win_reg = win_reg(waddr);
  assign o_win_data = wdata;
  assign o_win_strb = wstrb;

  // Collect interrupt causes
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CMPL] = i_cmpl_event;
    irq_set[IRQ_TAG_DROP] = i_tag_drop;
    irq_set[IRQ_RING_HALT] = i_halt_event;
    irq_set[IRQ_CMPL_WRITE_ERR] = i_cmpl_write_err;
    irq_set[IRQ_DEADLINE] = i_deadline_event;
    irq_set[IRQ_ENC_CMPL] = i_enc_cmpl_event;
    irq_set[IRQ_ENC_RING_HALT] = i_enc_halt_event;
    irq_set[IRQ_ENC_CMPL_WRITE_ERR] = i_enc_cmpl_write_err;
    irq_set[IRQ_HARQ_ACC] = i_harq_acc_err_event;
    irq_clear = '0;
    if (do_write && waddr == REG_IRQ_STATUS) irq_clear = IRQ_W'(merge(32'd0, wdata, wstrb));
  end

  // Widen the per-core inputs to the two registers of the register map
  assign core_block = MAX_CORES'(i_perf_core_block);

  always_comb begin
    for (int c = 0; c < MAX_CORES; c++) iter_cycles[c] = '0;
    for (int c = 0; c < DEC_CORES; c++) iter_cycles[c] = i_iter_cycles[c];
  end

  // Collect counter events
  always_comb begin
    count_step[CNT_ERR_TAG] = {1'b0, i_tag_drop};
    count_step[CNT_ERR_DESC] = {1'b0, i_desc_err_event};
    count_step[CNT_ERR_LENGTH] = {1'b0, i_len_err_event};
    count_step[CNT_ERR_HARQ] = {1'b0, i_harq_err_event};
    count_step[CNT_ERR_WRITE] = 2'(i_out_err_event) + 2'(i_cmpl_write_err);
    count_step[CNT_PERF_BLOCKS] = {1'b0, i_perf_block};
    count_step[CNT_PERF_ITERS] = 2'($countones(i_perf_iter));
    count_step[CNT_PERF_BUSY] = {1'b0, i_busy};
    count_step[CNT_PERF_CORE0] = {1'b0, core_block[0]};
    count_step[CNT_PERF_CORE1] = {1'b0, core_block[1]};
    count_step[CNT_PERF_BUDGET_STOPS] = {1'b0, i_budget_stop_event};
    count_step[CNT_ERR_DEADLINE] = {1'b0, i_deadline_event};
    count_step[CNT_PERF_SOFT_BLOCKS] = {1'b0, i_perf_soft_block};
    count_step[CNT_ENC_ERR_DESC] = {1'b0, i_enc_desc_err_event};
    count_step[CNT_ENC_ERR_READ] = {1'b0, i_enc_read_err_event};
    count_step[CNT_ENC_ERR_WRITE] = 2'(i_enc_out_err_event) + 2'(i_enc_cmpl_write_err);
    count_step[CNT_ENC_PERF_BLOCKS] = {1'b0, i_enc_perf_block};
    count_step[CNT_ERR_HARQ_ACC] = {1'b0, i_harq_acc_err_event};
  end

  // Update the register file
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      desc_base_r <= '0;
      desc_size_r <= 17'd1;
      desc_prod_r <= '0;
      cmpl_base_r <= '0;
      cmpl_size_r <= 17'd1;
      cmpl_cons_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      write_err_r <= 1'b0;
      reserve_r <= '0;
      enc_enable_r <= 1'b0;
      enc_desc_base_r <= '0;
      enc_desc_size_r <= 17'd1;
      enc_desc_prod_r <= '0;
      enc_cmpl_base_r <= '0;
      enc_cmpl_size_r <= 17'd1;
      enc_cmpl_cons_r <= '0;
      enc_write_err_r <= 1'b0;
      for (int c = 0; c < NUM_COUNTERS; c++) counter_r[c] <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (i_cmpl_write_err) write_err_r <= 1'b1;
      else if (i_srst_clear) write_err_r <= 1'b0;
      if (i_enc_cmpl_write_err) enc_write_err_r <= 1'b1;
      else if (i_enc_srst_clear) enc_write_err_r <= 1'b0;

      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (do_write && waddr == counter_addr(c)) begin
          counter_r[c] <= 32'(count_step[c]);
        end else begin
          counter_r[c] <= count_add(counter_r[c], count_step[c]);
        end
      end

      // Take ring sizes of 1 to 65536 and indices below the size, and ignore other values.
      // Drop the index writes of a direction in soft reset, so that its indices read 0 after
      // the clear whatever the cycle of the write.
      if (do_write) begin
        case (waddr)
          REG_CONTROL: if (wstrb[0]) enable_r <= wdata[0];
          REG_DESC_BASE_LO: desc_base_r[31:0] <= merge(desc_base_r[31:0], wdata, wstrb) & ~32'h3F;
          REG_DESC_BASE_HI: desc_base_r[63:32] <= merge(desc_base_r[63:32], wdata, wstrb);
          REG_DESC_SIZE: begin
            if (ring_size_ok(merge(32'(desc_size_r), wdata, wstrb))) begin
              desc_size_r <= 17'(merge(32'(desc_size_r), wdata, wstrb));
            end
          end
          REG_DESC_PROD: begin
            if (!i_srst_active && merge(32'(desc_prod_r), wdata, wstrb) < 32'(desc_size_r)) begin
              desc_prod_r <= 16'(merge(32'(desc_prod_r), wdata, wstrb));
            end
          end
          REG_CMPL_BASE_LO: cmpl_base_r[31:0] <= merge(cmpl_base_r[31:0], wdata, wstrb) & ~32'hFF;
          REG_CMPL_BASE_HI: cmpl_base_r[63:32] <= merge(cmpl_base_r[63:32], wdata, wstrb);
          REG_CMPL_SIZE: begin
            if (ring_size_ok(merge(32'(cmpl_size_r), wdata, wstrb))) begin
              cmpl_size_r <= 17'(merge(32'(cmpl_size_r), wdata, wstrb));
            end
          end
          REG_CMPL_CONS: begin
            if (!i_srst_active && merge(32'(cmpl_cons_r), wdata, wstrb) < 32'(cmpl_size_r)) begin
              cmpl_cons_r <= 16'(merge(32'(cmpl_cons_r), wdata, wstrb));
            end
          end
          REG_IRQ_ENABLE: irq_enable_r <= IRQ_W'(merge(32'(irq_enable_r), wdata, wstrb));
          REG_BUDGET_RESERVE: reserve_r <= RESV_UNIT_W'(merge(32'(reserve_r), wdata, wstrb));
          REG_ENC_CONTROL: if (wstrb[0]) enc_enable_r <= wdata[ENC_CONTROL_ENABLE];
          REG_ENC_DESC_BASE_LO: begin
            enc_desc_base_r[31:0] <= merge(enc_desc_base_r[31:0], wdata, wstrb) & ~32'h3F;
          end
          REG_ENC_DESC_BASE_HI: enc_desc_base_r[63:32] <= merge(enc_desc_base_r[63:32], wdata, wstrb);
          REG_ENC_DESC_SIZE: begin
            if (ring_size_ok(merge(32'(enc_desc_size_r), wdata, wstrb))) begin
              enc_desc_size_r <= 17'(merge(32'(enc_desc_size_r), wdata, wstrb));
            end
          end
          REG_ENC_DESC_PROD: begin
            if (!i_enc_srst_active
                && merge(32'(enc_desc_prod_r), wdata, wstrb) < 32'(enc_desc_size_r)) begin
              enc_desc_prod_r <= 16'(merge(32'(enc_desc_prod_r), wdata, wstrb));
            end
          end
          REG_ENC_CMPL_BASE_LO: begin
            enc_cmpl_base_r[31:0] <= merge(enc_cmpl_base_r[31:0], wdata, wstrb) & ~32'h3F;
          end
          REG_ENC_CMPL_BASE_HI: enc_cmpl_base_r[63:32] <= merge(enc_cmpl_base_r[63:32], wdata, wstrb);
          REG_ENC_CMPL_SIZE: begin
            if (ring_size_ok(merge(32'(enc_cmpl_size_r), wdata, wstrb))) begin
              enc_cmpl_size_r <= 17'(merge(32'(enc_cmpl_size_r), wdata, wstrb));
            end
          end
          REG_ENC_CMPL_CONS: begin
            if (!i_enc_srst_active
                && merge(32'(enc_cmpl_cons_r), wdata, wstrb) < 32'(enc_cmpl_size_r)) begin
              enc_cmpl_cons_r <= 16'(merge(32'(enc_cmpl_cons_r), wdata, wstrb));
            end
          end
          default: ;
        endcase
      end

      // Clear the ring indices of a direction at the end of its soft reset
      if (i_srst_clear) begin
        desc_prod_r <= '0;
        cmpl_cons_r <= '0;
      end
      if (i_enc_srst_clear) begin
        enc_desc_prod_r <= '0;
        enc_cmpl_cons_r <= '0;
      end
    end
  end

  // Start a soft reset only when none is in progress, so that setting SOFT_RESET again while
  // it reads 1 does nothing
  assign o_srst_request = do_write && (waddr == REG_CONTROL) && wstrb[0] && wdata[1] && !i_srst_active;
  assign o_enc_srst_request = do_write && (waddr == REG_ENC_CONTROL) && wstrb[0]
                           && wdata[ENC_CONTROL_SOFT_RESET] && !i_enc_srst_active;

  // Load the outside time counter with the written bytes merged over its current value
  assign o_time_load = do_write && (waddr == REG_TIME);
  assign o_time_value = merge(i_time, wdata, wstrb);

  // Select the read value of a window register
  assign raddr = {ar_addr_r, 2'b00};
  assign read_reg = win_reg(raddr);

  always_comb begin
    win_read_value = '0;
    for (int c = 0; c < HARQ_CELLS; c++) begin
      if (win_cell(raddr) == HARQ_CELL_W'(c)) begin
        case (read_reg)
          WIN_BASE_LO: win_read_value = i_harq_base[c][31:0];
          WIN_BASE_HI: win_read_value = 32'(i_harq_base[c][HARQ_PAGE_W-1:32]);
          WIN_LIMIT_LO: win_read_value = i_harq_limit[c][31:0];
          WIN_LIMIT_HI: win_read_value = 32'(i_harq_limit[c][HARQ_PAGE_W-1:32]);
          default: begin
            win_read_value[HARQ_CTRL_ENABLE] = i_harq_enable[c];
            win_read_value[HARQ_CTRL_COUNT_LSB+:HARQ_COUNT_W] = i_harq_count[c];
          end
        endcase
      end
    end
    if (!win_addr(raddr)) win_read_value = '0;
  end

  // Select the read value
  always_comb begin
    read_value = win_read_value;
    case (raddr)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_BUILD: begin
        read_value[9:0] = 10'(Z_MAX);
        read_value[16] = DUAL_ISSUE;
        read_value[17] = HARQ_COMPAND;
        read_value[21:20] = 2'(DEC_CORES);
        read_value[27:24] = 4'(HARQ_CELLS);
      end
      REG_CONTROL: read_value = {30'd0, i_srst_active, enable_r};
      REG_STATUS: begin
        read_value[3:0] = {write_err_r, i_halted, i_srst_active, i_busy};
        read_value[STATUS_ENC_BUSY] = i_enc_busy;
        read_value[STATUS_ENC_SRST] = i_enc_srst_active;
        read_value[STATUS_ENC_RING_HALTED] = i_enc_halted;
        read_value[STATUS_ENC_CMPL_WRITE_ERR] = enc_write_err_r;
      end
      REG_DESC_BASE_LO: read_value = desc_base_r[31:0];
      REG_DESC_BASE_HI: read_value = desc_base_r[63:32];
      REG_DESC_SIZE: read_value = 32'(desc_size_r);
      REG_DESC_PROD: read_value = 32'(desc_prod_r);
      REG_DESC_CONS: read_value = 32'(i_desc_cons);
      REG_CMPL_BASE_LO: read_value = cmpl_base_r[31:0];
      REG_CMPL_BASE_HI: read_value = cmpl_base_r[63:32];
      REG_CMPL_SIZE: read_value = 32'(cmpl_size_r);
      REG_CMPL_PROD: read_value = 32'(i_cmpl_prod);
      REG_CMPL_CONS: read_value = 32'(cmpl_cons_r);
      REG_IRQ_STATUS: read_value = 32'(irq_status_r);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable_r);
      REG_ERR_TAG: read_value = counter_r[CNT_ERR_TAG];
      REG_ERR_DESC: read_value = counter_r[CNT_ERR_DESC];
      REG_ERR_LENGTH: read_value = counter_r[CNT_ERR_LENGTH];
      REG_ERR_HARQ: read_value = counter_r[CNT_ERR_HARQ];
      REG_ERR_WRITE: read_value = counter_r[CNT_ERR_WRITE];
      REG_PERF_BLOCKS: read_value = counter_r[CNT_PERF_BLOCKS];
      REG_PERF_ITERS: read_value = counter_r[CNT_PERF_ITERS];
      REG_PERF_BUSY: read_value = counter_r[CNT_PERF_BUSY];
      REG_PERF_CORE_BLOCKS: read_value = counter_r[CNT_PERF_CORE0];
      REG_PERF_CORE_BLOCKS + AXIL_ADDR_W'(4): read_value = counter_r[CNT_PERF_CORE1];
      REG_TIME: read_value = i_time;
      REG_BUDGET_RESERVE: read_value = 32'(reserve_r);
      REG_PERF_BUDGET_STOPS: read_value = counter_r[CNT_PERF_BUDGET_STOPS];
      REG_ERR_DEADLINE: read_value = counter_r[CNT_ERR_DEADLINE];
      REG_ITER_CYCLES: read_value = 32'(iter_cycles[0]);
      REG_ITER_CYCLES + AXIL_ADDR_W'(4): read_value = 32'(iter_cycles[1]);
      REG_PERF_SOFT_BLOCKS: read_value = counter_r[CNT_PERF_SOFT_BLOCKS];
      REG_ENC_CONTROL: begin
        read_value[ENC_CONTROL_ENABLE] = enc_enable_r;
        read_value[ENC_CONTROL_SOFT_RESET] = i_enc_srst_active;
      end
      REG_ENC_DESC_BASE_LO: read_value = enc_desc_base_r[31:0];
      REG_ENC_DESC_BASE_HI: read_value = enc_desc_base_r[63:32];
      REG_ENC_DESC_SIZE: read_value = 32'(enc_desc_size_r);
      REG_ENC_DESC_PROD: read_value = 32'(enc_desc_prod_r);
      REG_ENC_DESC_CONS: read_value = 32'(i_enc_desc_cons);
      REG_ENC_CMPL_BASE_LO: read_value = enc_cmpl_base_r[31:0];
      REG_ENC_CMPL_BASE_HI: read_value = enc_cmpl_base_r[63:32];
      REG_ENC_CMPL_SIZE: read_value = 32'(enc_cmpl_size_r);
      REG_ENC_CMPL_PROD: read_value = 32'(i_enc_cmpl_prod);
      REG_ENC_CMPL_CONS: read_value = 32'(enc_cmpl_cons_r);
      REG_ENC_ERR_DESC: read_value = counter_r[CNT_ENC_ERR_DESC];
      REG_ENC_ERR_READ: read_value = counter_r[CNT_ENC_ERR_READ];
      REG_ENC_ERR_WRITE: read_value = counter_r[CNT_ENC_ERR_WRITE];
      REG_ENC_PERF_BLOCKS: read_value = counter_r[CNT_ENC_PERF_BLOCKS];
      REG_ERR_HARQ_ACC: read_value = counter_r[CNT_ERR_HARQ_ACC];
      default: ;
    endcase
  end

  // Sample a read one cycle after its address, the cycle in which a write taken together with it
  // updates the registers. A W1C taken with a read then never clears an event the read missed.
  assign o_s_axil_arready = up_r && !ar_pending_r && !rvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_pending_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      ar_pending_r <= i_s_axil_arvalid && o_s_axil_arready;
      if (ar_pending_r) rvalid_r <= 1'b1;
      else if (i_s_axil_rready) rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s_axil_arvalid && o_s_axil_arready) ar_addr_r <= i_s_axil_araddr[AXIL_ADDR_W-1:2];
    if (ar_pending_r) rdata_r <= read_value;
  end

  assign o_s_axil_bvalid = bvalid_r;
  assign o_s_axil_bresp = bresp_r;
  assign o_s_axil_rvalid = rvalid_r;
  assign o_s_axil_rdata = rdata_r;
  assign o_s_axil_rresp = AXI_RESP_OKAY;

  assign o_enable = enable_r;
  assign o_desc_base = desc_base_r;
  assign o_desc_size = desc_size_r;
  assign o_desc_prod = desc_prod_r;
  assign o_cmpl_base = cmpl_base_r;
  assign o_cmpl_size = cmpl_size_r;
  assign o_cmpl_cons = cmpl_cons_r;
  assign o_reserve_unit = reserve_r;
  assign o_enc_enable = enc_enable_r;
  assign o_enc_desc_base = enc_desc_base_r;
  assign o_enc_desc_size = enc_desc_size_r;
  assign o_enc_desc_prod = enc_desc_prod_r;
  assign o_enc_cmpl_base = enc_cmpl_base_r;
  assign o_enc_cmpl_size = enc_cmpl_size_r;
  assign o_enc_cmpl_cons = enc_cmpl_cons_r;
  assign o_irq = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));
  a_indices_kept_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_srst_active && !i_srst_clear |=> $stable(
      desc_prod_r
  ) && $stable(
      cmpl_cons_r
  ));
  a_enc_indices_kept_in_srst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_srst_active && !i_enc_srst_clear |=> $stable(
      enc_desc_prod_r
  ) && $stable(
      enc_cmpl_cons_r
  ));
  a_win_answer_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_done |-> o_win_valid);
  a_bresp_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && o_s_axil_bresp != AXI_RESP_OKAY |-> o_s_axil_bresp == AXI_RESP_SLVERR);
  a_build_cores :
  assert property (@(posedge i_clk) DEC_CORES inside {[1 : MAX_CORES]});
  a_irq_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |irq_set |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));
`endif

endmodule
