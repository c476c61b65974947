// Descriptor ring prefetch

module ym_desc_fetch
  import ym_pkg::*;
#(
  parameter int unsigned DEPTH = 4,
  parameter logic [AXI_ID_W-1:0] ARID = HOST_ID_DESC,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_srst_quiesce,
  input  logic i_srst_clear,

  input  logic i_enable,
  input  logic [AXI_ADDR_W-1:0] i_desc_base,
  input  logic [16:0] i_desc_size,
  input  logic [15:0] i_desc_prod,
  output logic [15:0] o_desc_cons,
  output logic o_halted,
  output logic o_halt_event,
  output logic o_idle,

  output logic o_m_axi_host_arvalid,
  input  logic i_m_axi_host_arready,
  output logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  output logic [AXI_ADDR_W-1:0] o_m_axi_host_araddr,
  output logic [AXI_LEN_W-1:0] o_m_axi_host_arlen,
  output logic [2:0] o_m_axi_host_arsize,
  output logic [1:0] o_m_axi_host_arburst,
  output logic [3:0] o_m_axi_host_arcache,
  output logic [2:0] o_m_axi_host_arprot,
  input  logic i_m_axi_host_rvalid,
  output logic o_m_axi_host_rready,
  input  logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input  logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input  logic [1:0] i_m_axi_host_rresp,
  input  logic i_m_axi_host_rlast,

  output logic o_job_valid,
  input  logic i_job_ready,
  output ym_job_t o_job
);

  // Unpack the descriptor fields of one beat
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved descriptor bits are ignored
  function automatic ym_job_t parse(input logic [AXI_DATA_W-1:0] beat);
    ym_job_t job;
    job = '0;
    job.tag = beat[15:0];
    job.bg2 = beat[16];
    job.ndi = beat[17];
    job.harq_flush = beat[18];
    job.harq_en = beat[19];
    job.compand = beat[20];
    job.early_term = beat[21];
    job.offset_ms = beat[22];
    job.lbrm = beat[23];
    job.qm = beat[27:24];
    job.nl = beat[30:28];
    job.rv = beat[33:32];
    job.pre_iter = beat[37:36];
    job.max_iter = beat[45:40];
    job.ms_offset = beat[51:48];
    job.llr_scale = beat[63:56];
    job.tbs = beat[64+:TBS_W];
    job.g = beat[96+:G_W];
    job.tbs_lbrm = beat[128+:32];
    job.out_addr = beat[192+:64];
    job.harq_addr = beat[256+:64];
    job.cookie = beat[320+:64];
    job.deadline = beat[160+:TIME_W];
    job.budget_en = beat[384];
    job.slot = beat[388+:SLOT_IDX_W];
    job.min_iter = beat[392+:MAX_ITER_W];
    job.slot_blocks_after = beat[400+:SLOT_AFTER_W];
    job.soft_en = beat[416];
    job.soft_mode = beat[417];
    job.harq_cell = beat[424+:HARQ_CELL_W];
    job.soft_addr = beat[448+:64];
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned INDEX_W = 16;
  localparam int unsigned ENTRY_LSB = $clog2(DESC_BYTES);
  localparam int unsigned HIGH_LSB = ENTRY_LSB + INDEX_W;
  localparam int unsigned HIGH_W = AXI_ADDR_W - HIGH_LSB;

  logic up_r;
  logic [15:0] cons_r;
  logic [15:0] issue_r;
  logic [CNT_W-1:0] pending_r;
  logic halted_r;
  logic halt_event_r;
  logic arvalid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;

  logic can_issue;
  logic beat_done;
  logic beat_ok;
  logic fifo_push;
  logic fifo_ready;
  logic [CNT_W-1:0] fifo_count;
  logic [15:0] issue_next;
  logic [15:0] cons_next;
  logic [HIGH_W-1:0] base_high_inc_r;
  logic [INDEX_W:0] entry_low;
  logic [AXI_ADDR_W-1:0] entry_addr;

  // Advance a ring index with wrap at the ring size
  function automatic logic [15:0] ring_next(input logic [15:0] index, input logic [16:0] size);
    if (17'(index) + 17'd1 >= size) return '0;
    return index + 16'd1;
  endfunction

  assign issue_next = ring_next(issue_r, i_desc_size);
  assign cons_next = ring_next(cons_r, i_desc_size);

  // Increment the upper base bits a cycle ahead
  // The entry address takes these bits when the index add carries out of the low
  // bits, to keep a 64-bit carry chain out of the issue cycle. The sum lags the
  // base by one cycle, which is safe because the base changes only while the ring
  // is idle and two register writes are at least two cycles apart.
  always_ff @(posedge i_clk) begin
    base_high_inc_r <= i_desc_base[AXI_ADDR_W-1:HIGH_LSB] + 1'b1;
  end

  // Add the index to the low base bits and select the upper bits by the carry
  assign entry_low = {1'b0, i_desc_base[HIGH_LSB-1:ENTRY_LSB]} + {1'b0, issue_r};
  assign entry_addr = {
    entry_low[INDEX_W] ? base_high_inc_r : i_desc_base[AXI_ADDR_W-1:HIGH_LSB],
    entry_low[INDEX_W-1:0],
    i_desc_base[ENTRY_LSB-1:0]
  };

  // Count a request as pending from its address until its data, so FIFO room is reserved
  assign can_issue = up_r && i_enable && !halted_r && !i_srst_quiesce && !arvalid_r
                  && (issue_r != i_desc_prod)
                  && (32'(pending_r) + 32'(fifo_count) < DEPTH);

  assign beat_done = i_m_axi_host_rvalid && o_m_axi_host_rready;
  assign beat_ok = (i_m_axi_host_rresp == AXI_RESP_OKAY) && !halted_r;
  assign fifo_push = beat_done && beat_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= 1'b0;
    end else begin
      up_r <= 1'b1;
    end
  end

  // Issue requests and track returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_srst_clear) begin
      cons_r <= '0;
      issue_r <= '0;
      pending_r <= '0;
      halted_r <= 1'b0;
      halt_event_r <= 1'b0;
      arvalid_r <= 1'b0;
      araddr_r <= '0;
    end else begin
      halt_event_r <= 1'b0;

      if (can_issue) begin
        arvalid_r <= 1'b1;
        araddr_r <= entry_addr;
        issue_r <= issue_next;
      end else if (i_m_axi_host_arready) begin
        arvalid_r <= 1'b0;
      end

      if (can_issue && !beat_done) pending_r <= pending_r + 1'b1;
      else if (beat_done && !can_issue) pending_r <= pending_r - 1'b1;

      // Halt on the first error response and drop the data of later returns
      if (fifo_push) cons_r <= cons_next;
      if (beat_done && !halted_r && i_m_axi_host_rresp != AXI_RESP_OKAY) begin
        halted_r <= 1'b1;
        halt_event_r <= 1'b1;
      end
    end
  end

  ym_fifo #(
    .WIDTH($bits(ym_job_t)),
    .DEPTH(DEPTH)
  ) u_desc_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clr(i_srst_clear),
    .i_valid(fifo_push),
    .o_ready(fifo_ready),
    .i_data(parse(i_m_axi_host_rdata)),
    .o_valid(o_job_valid),
    .i_ready(i_job_ready),
    .o_data(o_job),
    .o_count(fifo_count)
  );

  assign o_m_axi_host_arvalid = arvalid_r;
  assign o_m_axi_host_arid = ARID;
  assign o_m_axi_host_araddr = araddr_r;
  assign o_m_axi_host_arlen = '0;
  assign o_m_axi_host_arsize = AXI_SIZE_64B;
  assign o_m_axi_host_arburst = AXI_BURST_INCR;
  assign o_m_axi_host_arcache = 4'b0011;
  assign o_m_axi_host_arprot = 3'b000;
  assign o_m_axi_host_rready = up_r;

  assign o_desc_cons = cons_r;
  assign o_halted = halted_r;
  assign o_halt_event = halt_event_r;
  assign o_idle = (pending_r == '0);

`ifndef SYNTHESIS
  logic [AXI_ADDR_W-1:0] full_addr;
  assign full_addr = i_desc_base + AXI_ADDR_W'({issue_r, ENTRY_LSB'(0)});

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_host_arvalid && !i_m_axi_host_arready |=> o_m_axi_host_arvalid
      && $stable(
      o_m_axi_host_araddr
  ));
  a_room_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_ready);
  a_no_stray_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_done |-> pending_r != '0 && i_m_axi_host_rid == ARID && i_m_axi_host_rlast);
  a_entry_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) can_issue |-> entry_addr == full_addr);
  a_in_flight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r) + 32'(fifo_count) <= DEPTH);
`endif

endmodule
