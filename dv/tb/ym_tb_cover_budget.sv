// Iteration-budget cover points

module ym_tb_cover_budget
  import ym_pkg::*;
#(
  parameter int unsigned DEC_CORES = 2
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic o_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic o_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
  input logic o_m_axi_host_awvalid,
  input logic i_m_axi_host_awready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_awid,
  input logic o_m_axi_host_wvalid,
  input logic i_m_axi_host_wready,
  input logic [AXI_DATA_W-1:0] o_m_axi_host_wdata,
  input logic o_m_axi_host_wlast,
  input logic i_m_axi_host_bvalid,
  input logic o_m_axi_host_bready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_bid,
  input logic [1:0] i_m_axi_host_bresp,
  input logic o_m_axi_host_arvalid,
  input logic i_m_axi_host_arready,
  input logic [AXI_ID_W-1:0] o_m_axi_host_arid,
  input logic i_m_axi_host_rvalid,
  input logic o_m_axi_host_rready,
  input logic [AXI_ID_W-1:0] i_m_axi_host_rid,
  input logic [AXI_DATA_W-1:0] i_m_axi_host_rdata,
  input logic [1:0] i_m_axi_host_rresp
);
  timeunit 1ns; timeprecision 1ps;

  // Circulants of the four core rows, a lower bound on the cycles of any iteration
  localparam int BG1_CORE_CIRCULANTS = 76;
  localparam int BG2_CORE_CIRCULANTS = 36;

  // A stop that ends this far before its deadline needs a reserve: TIME_s + T_iter + T_TAIL
  // exceeds the deadline at the stop, TIME_s is at most the end time, and T_iter fits T_ITER_W
  localparam int RESERVE_PROOF = (1 << T_ITER_W) - 1 + T_TAIL;

  // Event codes
  localparam int BU_STOP_AT_MIN = 0;
  localparam int BU_STOP_ABOVE_MIN = 1;
  localparam int BU_STOP_RESERVE = 2;
  localparam int BU_DEADLINE_MISS = 3;
  localparam int BU_PAST_AT_FETCH = 4;
  localparam int BU_AHEAD_ACROSS_WRAP = 5;
  localparam int BU_PAST_ACROSS_WRAP = 6;
  localparam int BU_STOPS_BOTH_CORES = 7;
  localparam int BU_STOPS_ONE_CORE = 8;

  // Keep one bin a line in the covergroups
  // verilog_format: off
  // Covergroups
  covergroup cg_budget with function sample(int event_code);
    option.per_instance = 1;
    cp_event: coverpoint event_code {
      bins stop_at_min = {BU_STOP_AT_MIN};
      bins stop_above_min = {BU_STOP_ABOVE_MIN};
      bins stop_by_reserve = {BU_STOP_RESERVE};
      bins deadline_miss = {BU_DEADLINE_MISS};
      bins past_at_fetch = {BU_PAST_AT_FETCH};
      bins ahead_across_wrap = {BU_AHEAD_ACROSS_WRAP};
      bins past_across_wrap = {BU_PAST_ACROSS_WRAP};
      bins stops_both_cores = {BU_STOPS_BOTH_CORES};
      bins stops_one_core = {BU_STOPS_ONE_CORE};
    }
  endgroup
  // verilog_format: on

  cg_budget budget = new();

  // Job fields of a fetched descriptor
  typedef struct packed {
    logic known;
    logic [TAG_W-1:0] tag;
    logic bg2;
    logic early_term;
    logic [1:0] pre_iter;
    logic [MAX_ITER_W-1:0] max_iter;
    logic budget_en;
    logic [SLOT_IDX_W-1:0] slot;
    logic [MAX_ITER_W-1:0] min_iter;
    logic [TIME_W-1:0] deadline;
  } job_t;

  // Completion entry as written, with its descriptor
  typedef struct {
    job_t job;
    logic [7:0] bytes[CMPL_BYTES];
  } entry_t;

  job_t fetched[$];
  job_t entry_job[$];
  entry_t unanswered[$];
  entry_t current;
  int unsigned current_beat;
  bit current_open;
  logic [AXI_ID_W-1:0] write_ids[$];
  int unsigned desc_reads_open;
  int unsigned desc_beats_to_drop;
  logic [TIME_W-1:0] time_mirror;
  bit reg_aw_held;
  bit reg_w_held;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;
  logic [AXIL_DATA_W/8-1:0] reg_w_strb;
  logic [TIME_W-1:0] last_stop_end[BUDGET_SLOTS];
  bit last_stop_seen[BUDGET_SLOTS];

  function automatic int signed_diff(logic [TIME_W-1:0] later, logic [TIME_W-1:0] earlier);
    logic signed [TIME_W-1:0] diff;
    diff = later - earlier;
    return int'(diff);
  endfunction

  function automatic job_t decode_descriptor(logic [AXI_DATA_W-1:0] beat);
    job_t job;
    job.known = 1'b1;
    job.tag = beat[15:0];
    job.bg2 = beat[16];
    job.early_term = beat[21];
    job.pre_iter = beat[37:36];
    job.max_iter = beat[45:40];
    job.deadline = beat[191:160];
    job.budget_en = beat[384];
    job.slot = beat[391:388];
    job.min_iter = beat[397:392];
    return job;
  endfunction

  // Sample where the deadline lies against TIME when the descriptor arrives
  function automatic void sample_fetch(job_t job);
    int ahead;
    if (!job.budget_en || job.min_iter == 0 || job.min_iter > job.max_iter) return;
    ahead = signed_diff(job.deadline, time_mirror);
    if (ahead < 0) budget.sample(BU_PAST_AT_FETCH);
    if (ahead > 0 && job.deadline < time_mirror) budget.sample(BU_AHEAD_ACROSS_WRAP);
    if (ahead < 0 && job.deadline > time_mirror) budget.sample(BU_PAST_ACROSS_WRAP);
  endfunction

  // Sample the budget outcome of one completion
  function automatic void sample_completion(entry_t entry);
    logic [TAG_W-1:0] tag;
    int blocks;
    int iters;
    int pre_run;
    int last_iters;
    int core_circulants;
    int gap;
    bit side_by_side;
    bit any_stop;
    bit last_stop;
    logic [TIME_W-1:0] end_time;
    tag = {entry.bytes[1], entry.bytes[0]};
    if (!entry.job.known || tag != entry.job.tag) begin
      $display("[cover] completion tag %0h does not follow descriptor tag %0h, not sampled", tag,
               entry.job.tag);
      return;
    end
    if (entry.bytes[2][CST_DESC_ERR]) return;
    if (entry.bytes[2][CST_DEADLINE_MISS]) budget.sample(BU_DEADLINE_MISS);
    if (!entry.job.budget_en) return;

    // Classify each stopped block by its full iterations
    blocks = int'(entry.bytes[3]);
    pre_run = entry.job.early_term ? int'(entry.job.pre_iter) : 0;
    any_stop = 0;
    last_stop = 0;
    last_iters = 0;
    for (int r = 0; r < blocks; r++) begin
      if (!entry.bytes[CMPL_STOP_BYTE+r/8][r%8]) continue;
      iters = int'(entry.bytes[64+r][6:0]);
      any_stop = 1;
      if (iters == int'(entry.job.min_iter)) budget.sample(BU_STOP_AT_MIN);
      else if (iters > int'(entry.job.min_iter) + pre_run) budget.sample(BU_STOP_ABOVE_MIN);
      if (r == blocks - 1) begin
        last_stop = 1;
        last_iters = iters;
      end
    end
    if (!any_stop) return;

    // Stops this early need a nonzero reserve
    for (int b = 0; b < TIME_W / 8; b++) end_time[8*b+:8] = entry.bytes[CMPL_END_TIME_BYTE+b];
    if (signed_diff(entry.job.deadline, end_time) > RESERVE_PROOF) budget.sample(BU_STOP_RESERVE);

    // Two stopped blocks of a slot that end closer than the later one's own decoding took on
    // one core, less the hand-over of the earlier one, ran side by side
    if (!last_stop) return;
    core_circulants = entry.job.bg2 ? BG2_CORE_CIRCULANTS : BG1_CORE_CIRCULANTS;
    gap = signed_diff(end_time, last_stop_end[entry.job.slot]);
    side_by_side = DEC_CORES > 1 && last_stop_seen[entry.job.slot] &&
        gap < last_iters * core_circulants - int'(T_TAIL);
    budget.sample(side_by_side ? BU_STOPS_BOTH_CORES : BU_STOPS_ONE_CORE);
    last_stop_end[entry.job.slot] = end_time;
    last_stop_seen[entry.job.slot] = 1;
  endfunction

  // Take one register write seen at the ports
  function automatic void register_write(logic [AXIL_ADDR_W-1:0] addr, logic [AXIL_DATA_W-1:0] data,
                                         logic [AXIL_DATA_W/8-1:0] strb);
    case ({
      addr[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_TIME: begin
        for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
          if (strb[b]) time_mirror[8*b+:8] = data[8*b+:8];
        end
      end

      // Jobs without a completion write are dropped by the soft reset, and so are the
      // descriptor reads still open, whose data is discarded
      REG_CONTROL: begin
        if (strb[0] && data[1]) begin
          fetched.delete();
          desc_beats_to_drop = desc_reads_open;
          for (int s = 0; s < BUDGET_SLOTS; s++) last_stop_seen[s] = 0;
        end
      end
      default: ;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetched.delete();
      entry_job.delete();
      unanswered.delete();
      write_ids.delete();
      current_open = 0;
      current_beat = 0;
      desc_reads_open = 0;
      desc_beats_to_drop = 0;
      time_mirror = '0;
      reg_aw_held = 0;
      reg_w_held = 0;
      for (int s = 0; s < BUDGET_SLOTS; s++) last_stop_seen[s] = 0;
    end else begin
      time_mirror = time_mirror + 1'b1;

      // Pair register addresses and data
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        reg_aw_addr = i_s_axil_awaddr;
        reg_aw_held = 1;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        reg_w_data = i_s_axil_wdata;
        reg_w_strb = i_s_axil_wstrb;
        reg_w_held = 1;
      end
      if (reg_aw_held && reg_w_held) begin
        register_write(reg_aw_addr, reg_w_data, reg_w_strb);
        reg_aw_held = 0;
        reg_w_held = 0;
      end

      // Collect descriptors
      if (o_m_axi_host_arvalid && i_m_axi_host_arready && o_m_axi_host_arid == HOST_ID_DESC)
        desc_reads_open++;
      if (i_m_axi_host_rvalid && o_m_axi_host_rready && i_m_axi_host_rid == HOST_ID_DESC) begin
        if (desc_reads_open != 0) desc_reads_open--;
        if (desc_beats_to_drop != 0) desc_beats_to_drop--;
        else if (i_m_axi_host_rresp == AXI_RESP_OKAY) begin
          fetched.push_back(decode_descriptor(i_m_axi_host_rdata));
          sample_fetch(fetched[$]);
        end
      end

      // Completion addresses follow descriptor order
      if (o_m_axi_host_awvalid && i_m_axi_host_awready) begin
        write_ids.push_back(o_m_axi_host_awid);
        if (o_m_axi_host_awid == HOST_ID_CMPL)
          entry_job.push_back(fetched.size() != 0 ? fetched.pop_front() : job_t'(0));
      end

      // Assemble completion beats in address order
      if (o_m_axi_host_wvalid && i_m_axi_host_wready && write_ids.size() != 0) begin
        if (write_ids[0] == HOST_ID_CMPL && entry_job.size() != 0) begin
          if (!current_open) begin
            current.job = entry_job[0];
            current_beat = 0;
            current_open = 1;
          end
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (current_beat * AXI_STRB_W + b < CMPL_BYTES)
              current.bytes[current_beat*AXI_STRB_W+b] = o_m_axi_host_wdata[8*b+:8];
          end
          current_beat++;
          if (o_m_axi_host_wlast) begin
            void'(entry_job.pop_front());
            unanswered.push_back(current);
            current_open = 0;
          end
        end
        if (o_m_axi_host_wlast) void'(write_ids.pop_front());
      end

      // Sample an entry once its write is answered OKAY
      if (i_m_axi_host_bvalid && o_m_axi_host_bready && i_m_axi_host_bid == HOST_ID_CMPL &&
          unanswered.size() != 0) begin
        if (i_m_axi_host_bresp == AXI_RESP_OKAY) sample_completion(unanswered[0]);
        void'(unanswered.pop_front());
      end
    end
  end

endmodule
