// Encode host-port checks

module ym_tb_enc_check
  import ym_pkg::*;
  import ym_tb_pkg::*;
  import ym_tb_enc_pkg::*;
#(
  parameter int unsigned Z_MAX = 384,
  parameter int unsigned MAX_PAYLOAD_BURSTS = ENC_PAYLOAD_BURSTS,
  parameter int unsigned MAX_OUT_BURSTS = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_s_axil_awvalid,
  input logic i_s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
  input logic i_s_axil_wvalid,
  input logic i_s_axil_wready,
  input logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
  input logic i_s_axil_bvalid,
  input logic i_s_axil_bready,
  input logic i_awvalid,
  input logic i_awready,
  input logic [AXI_ID_W-1:0] i_awid,
  input logic [AXI_ADDR_W-1:0] i_awaddr,
  input logic [AXI_LEN_W-1:0] i_awlen,
  input logic i_wvalid,
  input logic i_wready,
  input logic [AXI_DATA_W-1:0] i_wdata,
  input logic [AXI_STRB_W-1:0] i_wstrb,
  input logic i_wlast,
  input logic i_bvalid,
  input logic i_bready,
  input logic [AXI_ID_W-1:0] i_bid,
  input logic [1:0] i_bresp,
  input logic i_arvalid,
  input logic i_arready,
  input logic [AXI_ID_W-1:0] i_arid,
  input logic [AXI_ADDR_W-1:0] i_araddr,
  input logic [AXI_LEN_W-1:0] i_arlen,
  input logic i_rvalid,
  input logic i_rready,
  input logic [AXI_ID_W-1:0] i_rid,
  input logic [AXI_DATA_W-1:0] i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rlast
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned KB_BEATS = 1024 / BEAT_BYTES;
  localparam int unsigned RING_LIMIT = 65536;
  localparam int SHOW_ERRORS = 5;

  // One fetched encode job and its progress at the port
  typedef struct {
    ym_tb_enc_desc_t desc;
    ym_tb_enc_tb_t tb;
    bit legal;
    int unsigned entry;
    longint unsigned fetch_cycle;
    int unsigned read_next;
    int unsigned read_open;
    int unsigned read_errors;
    longint unsigned out_next;
    int unsigned out_open;
    int unsigned out_errors;
    longint unsigned out_last_b_cycle;
    bit cut;
    bit completed;
  } job_t;

  // One host write address waiting for its data
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int job;
    longint unsigned first_beat;
    int unsigned beats;
    longint unsigned offer_cycle;
  } burst_t;

  // Configuration, written by the testbench and followed from the register writes
  bit active = 0;
  logic [63:0] desc_base = '0;
  logic [63:0] cmpl_base = '0;
  int unsigned desc_size = 1;
  int unsigned cmpl_size = 1;

  // Jobs in fetch order, and the job that each stage serves next
  job_t jobs[$];
  int read_job = 0;
  int out_job = 0;
  int cmpl_job = 0;
  int unsigned fetch_entry = 0;
  int unsigned cmpl_entry = 0;
  bit halted = 0;

  // Open bursts per ID, in order
  int unsigned desc_reads[$];
  int unsigned discard_reads = 0;
  int payload_bursts[$];
  int out_bursts[$];
  int cmpl_bursts[$];
  burst_t aw_queue[$];
  logic [AXI_DATA_W-1:0] w_data[$];
  logic [AXI_STRB_W-1:0] w_strb[$];
  longint unsigned w_first[$];

  // Completion entries and responses since the last encode soft reset
  logic [ENC_CMPL_BYTES*8-1:0] cmpl_data[$];
  int cmpl_of_job[$];
  longint unsigned cmpl_start[$];
  longint unsigned cmpl_answer[$];
  logic [1:0] cmpl_resp[$];
  longint unsigned cons_cycle[$];
  int unsigned cons_value[$];

  // Counts for the soft-reset triggers, since the last reset of the models
  longint unsigned cycle = 0;
  int unsigned payload_ar_count = 0;
  int unsigned out_aw_count = 0;
  int unsigned cmpl_aw_count = 0;
  int unsigned payload_open = 0;
  int unsigned out_open = 0;
  int unsigned cmpl_open = 0;
  int unsigned most_payload_open = 0;
  int unsigned most_out_open = 0;
  int unsigned errors_shown = 0;

  // State when the slave took the request of an encode soft reset
  bit srst_taken = 0;
  bit srst_pending = 0;
  bit srst_answered = 0;
  longint unsigned srst_cycle = 0;
  longint unsigned srst_answer_cycle = 0;
  int unsigned srst_payload_open = 0;
  int unsigned srst_out_open = 0;
  int unsigned srst_cmpl_open = 0;
  int unsigned srst_jobs_open = 0;

  // New encode bursts offered while the testbench watches a soft reset
  bit watch = 0;
  longint unsigned watch_offers[$];
  logic [AXI_ID_W-1:0] watch_ids[$];

  always @(posedge i_clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors_shown++;
    if (errors_shown <= SHOW_ERRORS) note_error({"encode: ", text});
    else note_error("encode: further port errors");
  endfunction

  function automatic bit encode_id(logic [AXI_ID_W-1:0] id);
    return id inside {HOST_ID_ENC_DESC, HOST_ID_PAYLOAD, HOST_ID_ENC_OUT, HOST_ID_ENC_CMPL};
  endfunction

  // Bursts of a run: cut at every 1 KB boundary and at the end of the run
  function automatic int unsigned burst_beats(logic [AXI_ADDR_W-1:0] addr, longint unsigned left);
    int unsigned beats;
    beats = KB_BEATS - int'(addr[9:6]);
    return left < beats ? int'(left) : beats;
  endfunction

  function automatic string label(int j);
    return $sformatf("job %0d (entry %0d, tag %h)", j, jobs[j].entry, jobs[j].desc.tag);
  endfunction

  // Jobs in flight: fetched and legal, with no completion yet
  function automatic int unsigned jobs_open();
    int unsigned count;
    count = 0;
    for (int j = cmpl_job; j < jobs.size(); j++) count += 32'(jobs[j].legal);
    return count;
  endfunction

  // Next legal job that still has payload beats to read or output beats to write
  function automatic int next_reader();
    while (read_job < jobs.size() &&
           (!jobs[read_job].legal || jobs[read_job].read_next >= jobs[read_job].tb.payload_beats))
    read_job++;
    return read_job < jobs.size() ? read_job : -1;
  endfunction

  function automatic int next_writer();
    while (out_job < jobs.size() && (!jobs[out_job].legal || jobs[out_job].out_next >= jobs[out_job].tb.run_beats))
    out_job++;
    return out_job < jobs.size() ? out_job : -1;
  endfunction

  // ENC_CMPL_CONS as the design may have seen it in a cycle
  function automatic int unsigned cons_at(longint unsigned at);
    int unsigned value;
    value = 0;
    foreach (cons_cycle[i]) if (cons_cycle[i] <= at) value = cons_value[i];
    return value;
  endfunction

  // Completion write responses accepted before a cycle, for the ENC_CMPL_PROD reads
  function automatic int unsigned answered_before(longint unsigned at);
    int unsigned count;
    count = 0;
    foreach (cmpl_answer[i]) count += 32'(cmpl_answer[i] < at);
    return count;
  endfunction

  // Register writes that the checks follow
  function automatic void register_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    case ({
      addr[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_ENC_DESC_BASE_LO: desc_base[31:0] = {data[31:6], 6'b0};
      REG_ENC_DESC_BASE_HI: desc_base[63:32] = data;
      REG_ENC_DESC_SIZE: if (data != 0 && data <= RING_LIMIT) desc_size = data;
      REG_ENC_CMPL_BASE_LO: cmpl_base[31:0] = {data[31:6], 6'b0};
      REG_ENC_CMPL_BASE_HI: cmpl_base[63:32] = data;
      REG_ENC_CMPL_SIZE: if (data != 0 && data <= RING_LIMIT) cmpl_size = data;
      REG_ENC_CMPL_CONS: begin
        if (data < cmpl_size && !srst_pending) begin
          cons_cycle.push_back(cycle);
          cons_value.push_back(data);
        end
      end
      REG_ENC_CONTROL: begin
        if (data[ENC_CONTROL_SOFT_RESET]) begin
          srst_taken = 1;
          srst_pending = 1;
          srst_answered = 0;
          srst_cycle = cycle;
          srst_payload_open = payload_open;
          srst_out_open = out_open;
          srst_cmpl_open = cmpl_open;
          srst_jobs_open = jobs_open();
          discard_reads = desc_reads.size();
        end
      end
      default: ;
    endcase
  endfunction

  // The clear of an encode soft reset: jobs without a completion are cut, both rings restart
  function automatic void soft_reset_done();
    if (!srst_pending) return;
    srst_pending = 0;
    for (int j = cmpl_job; j < jobs.size(); j++) jobs[j].cut = 1;
    read_job = jobs.size();
    out_job = jobs.size();
    cmpl_job = jobs.size();
    fetch_entry = 0;
    cmpl_entry = 0;
    halted = 0;
    cmpl_data.delete();
    cmpl_of_job.delete();
    cmpl_start.delete();
    cmpl_answer.delete();
    cmpl_resp.delete();
    cons_cycle.delete();
    cons_value.delete();
  endfunction

  // Take a fetched descriptor
  function automatic void descriptor(int unsigned entry, logic [AXI_DATA_W-1:0] beat);
    job_t job;
    job = '{default: 0};
    job.desc = unpack_descriptor(beat);
    job.tb = derive(job.desc, Z_MAX);
    job.legal = job.tb.reason == ILLEGAL_NONE;
    job.entry = entry;
    job.fetch_cycle = cycle;
    jobs.push_back(job);
  endfunction

  // Place a payload read in the run of its job
  function automatic void payload_read(logic [AXI_ADDR_W-1:0] addr, int unsigned beats);
    int j;
    logic [AXI_ADDR_W-1:0] expected;
    int unsigned expected_beats;
    j = next_reader();
    payload_bursts.push_back(j);
    if (j < 0) begin
      fail($sformatf("payload read at %h, %0d beats, with no legal job left to read", addr, beats));
      return;
    end
    expected = jobs[j].desc.tb_addr + 64'(jobs[j].read_next * BEAT_BYTES);
    expected_beats = burst_beats(expected, jobs[j].tb.payload_beats - jobs[j].read_next);
    if (addr != expected || beats != expected_beats)
      fail($sformatf(
           "%s: payload read at %h of %0d beats, the run gives %h and %0d beats",
           label(
               j
           ),
           addr,
           beats,
           expected,
           expected_beats
           ));
    jobs[j].read_next += beats;
    jobs[j].read_open++;
  endfunction

  // Place an output write in the run of its job
  function automatic int output_write(logic [AXI_ADDR_W-1:0] addr, int unsigned beats, ref burst_t burst);
    int j;
    logic [AXI_ADDR_W-1:0] expected;
    int unsigned expected_beats;
    j = next_writer();
    if (j < 0) begin
      fail($sformatf("output write at %h, %0d beats, with no legal job left to write", addr, beats));
      return -1;
    end
    expected = jobs[j].desc.out_addr + 64'(jobs[j].out_next * BEAT_BYTES);
    expected_beats = burst_beats(expected, jobs[j].tb.run_beats - jobs[j].out_next);
    if (addr != expected || beats != expected_beats)
      fail($sformatf(
           "%s: output write at %h of %0d beats, the run gives %h and %0d beats",
           label(
               j
           ),
           addr,
           beats,
           expected,
           expected_beats
           ));
    burst.first_beat = jobs[j].out_next;
    jobs[j].out_next += beats;
    jobs[j].out_open++;
    return j;
  endfunction

  // Strobes of beat b of an output run: every byte but on the last beat
  function automatic logic [AXI_STRB_W-1:0] run_strobes(int j, longint unsigned b);
    int unsigned tail;
    if (b + 1 < jobs[j].tb.run_beats) return '1;
    tail = int'(((jobs[j].desc.g % RUN_BEAT_BITS) + 7) / 8);
    return tail == 0 ? '1 : AXI_STRB_W'((65'd1 << tail) - 1);
  endfunction

  // A completion entry against its job, written after the job's last output response
  function automatic void completion_entry(int j, logic [AXI_DATA_W-1:0] data, logic [AXI_STRB_W-1:0] strb,
                                           longint unsigned start);
    logic [AXI_DATA_W-1:0] expected;
    logic [7:0] status;
    string name;
    cmpl_data.push_back(data);
    cmpl_of_job.push_back(j);
    cmpl_start.push_back(start);
    if (j < 0) return;
    name = label(j);
    if (strb !== '1) fail($sformatf("%s: completion written with strobes %h", name, strb));
    status = '0;
    status[ECST_DESC_ERR] = !jobs[j].legal;
    status[ECST_READ_ERR] = jobs[j].read_errors != 0;
    status[ECST_OUT_ERR] = jobs[j].out_errors != 0;
    expected = '0;
    expected[15:0] = jobs[j].desc.tag;
    expected[8*ENC_CMPL_STATUS_BYTE+:8] = status;
    expected[8*ENC_CMPL_NUM_CB_BYTE+:16] = jobs[j].legal ? 16'(jobs[j].tb.c) : '0;
    expected[8*ENC_CMPL_COOKIE_BYTE+:64] = jobs[j].desc.cookie;
    if (data !== expected)
      fail($sformatf(
           "%s: completion entry %h, expected %h (tag, status, C and cookie from the descriptor and the responses)",
           name,
           data[127:0],
           expected[127:0]
           ));
    if (jobs[j].legal) begin
      if (jobs[j].read_next != jobs[j].tb.payload_beats || jobs[j].read_open != 0)
        fail($sformatf(
             "%s: completion in cycle %0d with %0d of %0d payload beats read, %0d bursts open",
             name,
             start,
             jobs[j].read_next,
             jobs[j].tb.payload_beats,
             jobs[j].read_open
             ));
      if (jobs[j].out_next != jobs[j].tb.run_beats || jobs[j].out_open != 0)
        fail($sformatf(
             "%s: completion in cycle %0d with %0d of %0d output beats written, %0d bursts unanswered",
             name,
             start,
             jobs[j].out_next,
             jobs[j].tb.run_beats,
             jobs[j].out_open
             ));
      else if (jobs[j].out_last_b_cycle >= start)
        fail($sformatf(
             "%s: completion in cycle %0d, its last output response in cycle %0d",
             name,
             start,
             jobs[j].out_last_b_cycle
             ));
    end
  endfunction

  // Port state
  bit reg_aw_taken;
  bit reg_w_taken;
  logic [AXIL_ADDR_W-1:0] reg_aw_addr;
  logic [AXIL_DATA_W-1:0] reg_w_data;
  logic aw_pending;
  logic ar_pending;
  longint unsigned aw_offer_cycle;
  longint unsigned ar_offer_cycle;
  bit w_inside;
  bit w_noted;

  always @(posedge i_clk) begin
    burst_t burst;
    int j;
    int unsigned beats;
    longint unsigned start;
    if (!i_rst_n) begin
      jobs.delete();
      read_job = 0;
      out_job = 0;
      cmpl_job = 0;
      fetch_entry = 0;
      cmpl_entry = 0;
      halted = 0;
      desc_reads.delete();
      discard_reads = 0;
      payload_bursts.delete();
      out_bursts.delete();
      cmpl_bursts.delete();
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_first.delete();
      cmpl_data.delete();
      cmpl_of_job.delete();
      cmpl_start.delete();
      cmpl_answer.delete();
      cmpl_resp.delete();
      cons_cycle.delete();
      cons_value.delete();
      payload_ar_count = 0;
      out_aw_count = 0;
      cmpl_aw_count = 0;
      payload_open = 0;
      out_open = 0;
      cmpl_open = 0;
      srst_taken = 0;
      srst_pending = 0;
      reg_aw_taken = 0;
      reg_w_taken = 0;
      aw_pending = 0;
      ar_pending = 0;
      w_inside = 0;
      w_noted = 0;
    end else begin

      // Register writes pair one address with one data beat
      if (i_s_axil_awvalid && i_s_axil_awready) begin
        reg_aw_addr = i_s_axil_awaddr;
        reg_aw_taken = 1;
      end
      if (i_s_axil_wvalid && i_s_axil_wready) begin
        reg_w_data = i_s_axil_wdata;
        reg_w_taken = 1;
      end
      if (srst_pending && !srst_answered && i_s_axil_bvalid && i_s_axil_bready && cycle > srst_cycle) begin
        srst_answered = 1;
        srst_answer_cycle = cycle;
      end
      if (reg_aw_taken && reg_w_taken) begin
        register_write(reg_aw_addr, reg_w_data);
        reg_aw_taken = 0;
        reg_w_taken = 0;
      end

      // New offers of encode bursts while a soft reset is watched
      if (watch && i_awvalid && !aw_pending && encode_id(i_awid)) begin
        watch_offers.push_back(cycle);
        watch_ids.push_back(i_awid);
      end
      if (watch && i_arvalid && !ar_pending && encode_id(i_arid)) begin
        watch_offers.push_back(cycle);
        watch_ids.push_back(i_arid);
      end
      if (i_awvalid && !aw_pending) aw_offer_cycle = cycle;
      if (i_arvalid && !ar_pending) ar_offer_cycle = cycle;
      aw_pending = i_awvalid && !i_awready;
      ar_pending = i_arvalid && !i_arready;

      // Read addresses
      if (i_arvalid && i_arready && encode_id(i_arid)) begin
        if (!active) fail($sformatf("read of ID %0d at %h in a case without encode jobs", i_arid, i_araddr));
        if (i_arid == HOST_ID_ENC_DESC) begin

          // A read offered before the soft reset took effect is discarded, a later one is the first
          // fetch after its clear
          if (srst_pending && (!srst_answered || ar_offer_cycle <= srst_answer_cycle)) discard_reads++;
          else if (srst_pending) soft_reset_done();
          if (i_araddr != desc_base + 64'(fetch_entry * DESC_BYTES))
            fail($sformatf(
                 "descriptor read at %h, ring entry %0d is at %h",
                 i_araddr,
                 fetch_entry,
                 desc_base + 64'(fetch_entry * DESC_BYTES)
                 ));
          desc_reads.push_back(fetch_entry);
          fetch_entry = (fetch_entry + 1) % desc_size;
        end else begin
          payload_read(i_araddr, int'(i_arlen) + 1);
          payload_ar_count++;
          payload_open++;
          if (payload_open > most_payload_open) most_payload_open = payload_open;
          if (payload_open > MAX_PAYLOAD_BURSTS)
            fail($sformatf("%0d payload reads outstanding", payload_open));
        end
      end

      // Read data: descriptors become jobs, payload errors count for their job
      if (i_rvalid && i_rready && i_rid == HOST_ID_ENC_DESC) begin
        if (desc_reads.size() == 0) begin
          fail("descriptor read data without an open read");
        end else if (discard_reads != 0) begin
          void'(desc_reads.pop_front());
          discard_reads--;
        end else if (halted) begin
          void'(desc_reads.pop_front());
        end else if (i_rresp != AXI_RESP_OKAY) begin
          void'(desc_reads.pop_front());
          halted = 1;
        end else begin
          descriptor(desc_reads.pop_front(), i_rdata);
        end
      end
      if (i_rvalid && i_rready && i_rid == HOST_ID_PAYLOAD) begin
        if (payload_bursts.size() == 0) begin
          fail("payload read data without an open read");
        end else begin
          j = payload_bursts[0];
          if (j >= 0 && i_rresp != AXI_RESP_OKAY) jobs[j].read_errors++;
          if (i_rlast) begin
            void'(payload_bursts.pop_front());
            payload_open--;
            if (j >= 0) jobs[j].read_open--;
          end
        end
      end

      // Write addresses, each placed in its run or ring
      if (i_awvalid && i_awready) begin
        burst = '{
            id: i_awid,
            job: -1,
            first_beat: 0,
            beats: int'(i_awlen) + 1,
            offer_cycle: aw_offer_cycle
        };
        if (encode_id(i_awid) && !active)
          fail($sformatf("write of ID %0d at %h in a case without encode jobs", i_awid, i_awaddr));
        if (i_awid == HOST_ID_ENC_OUT) begin
          burst.job = output_write(i_awaddr, burst.beats, burst);
          out_bursts.push_back(burst.job);
          out_aw_count++;
          out_open++;
          if (out_open > most_out_open) most_out_open = out_open;
          if (out_open > MAX_OUT_BURSTS) fail($sformatf("%0d output writes outstanding", out_open));
        end
        if (i_awid == HOST_ID_ENC_CMPL) begin
          if (i_awaddr != cmpl_base + 64'(cmpl_entry * ENC_CMPL_BYTES))
            fail($sformatf(
                 "completion write at %h, ring entry %0d is at %h",
                 i_awaddr,
                 cmpl_entry,
                 cmpl_base + 64'(cmpl_entry * ENC_CMPL_BYTES)
                 ));
          if ((cmpl_entry + 1) % cmpl_size == cons_at(burst.offer_cycle))
            fail($sformatf(
                 "completion offered in cycle %0d into entry %0d of a full ring, ENC_CMPL_CONS %0d",
                 burst.offer_cycle,
                 cmpl_entry,
                 cons_at(
                     burst.offer_cycle
                 )
                 ));
          cmpl_entry = (cmpl_entry + 1) % cmpl_size;
          if (cmpl_job < jobs.size()) begin
            burst.job = cmpl_job;
            cmpl_job++;
          end else begin
            fail($sformatf("completion write at %h with no fetched job waiting for one", i_awaddr));
          end
          cmpl_bursts.push_back(burst.job);
          cmpl_aw_count++;
          cmpl_open++;
        end
        aw_queue.push_back(burst);
      end

      // Write data, paired with the addresses in order, with the cycle the burst's data first showed
      if (i_wvalid && !w_inside && !w_noted) begin
        w_first.push_back(cycle);
        w_noted = 1;
      end
      if (i_wvalid && i_wready) begin
        w_data.push_back(i_wdata);
        w_strb.push_back(i_wstrb);
        w_inside = !i_wlast;
        if (i_wlast) w_noted = 0;
      end
      while (aw_queue.size() != 0 && w_data.size() >= int'(aw_queue[0].beats)) begin
        burst = aw_queue.pop_front();
        start = w_first.pop_front();
        if (burst.offer_cycle < start) start = burst.offer_cycle;
        if (burst.id == HOST_ID_ENC_OUT && burst.job >= 0) begin
          for (int unsigned b = 0; b < burst.beats; b++) begin
            if (w_strb[b] !== run_strobes(burst.job, burst.first_beat + b))
              fail($sformatf(
                   "%s: beat %0d of the output run strobes %h, expected %h",
                   label(
                       burst.job
                   ),
                   burst.first_beat + b,
                   w_strb[b],
                   run_strobes(
                       burst.job, burst.first_beat + b
                   )
                   ));
          end
        end
        if (burst.id == HOST_ID_ENC_CMPL) completion_entry(burst.job, w_data[0], w_strb[0], start);
        repeat (burst.beats) begin
          void'(w_data.pop_front());
          void'(w_strb.pop_front());
        end
      end

      // Write responses
      if (i_bvalid && i_bready && i_bid == HOST_ID_ENC_OUT) begin
        if (out_bursts.size() == 0) begin
          fail("output write response without an open burst");
        end else begin
          j = out_bursts.pop_front();
          out_open--;
          if (j >= 0) begin
            jobs[j].out_open--;
            jobs[j].out_last_b_cycle = cycle;
            if (i_bresp != AXI_RESP_OKAY) jobs[j].out_errors++;
          end
        end
      end
      if (i_bvalid && i_bready && i_bid == HOST_ID_ENC_CMPL) begin
        if (cmpl_bursts.size() == 0) begin
          fail("completion write response without an open burst");
        end else begin
          j = cmpl_bursts.pop_front();
          cmpl_open--;
          if (j >= 0) jobs[j].completed = 1;
          cmpl_answer.push_back(cycle);
          cmpl_resp.push_back(i_bresp);
        end
      end
    end
  end

  // ENC_CMPL_PROD may count only completions whose response came before the read returned its data
  function automatic void check_prod_read(int unsigned advanced, longint unsigned ar_cycle,
                                          longint unsigned r_cycle);
    if (advanced > answered_before(r_cycle))
      fail($sformatf(
           "ENC_CMPL_PROD read in cycles %0d to %0d shows %0d completions, %0d responses came before its data",
           ar_cycle,
           r_cycle,
           advanced,
           answered_before(
               r_cycle
           )
           ));
  endfunction

  // Nothing left open, and every job completed that the ring could complete
  function automatic void final_check();
    int unsigned legal;
    int unsigned cut;
    legal = 0;
    cut = 0;
    if (payload_open != 0 || out_open != 0 || cmpl_open != 0)
      fail($sformatf(
           "%0d payload reads, %0d output writes and %0d completion writes open at the end",
           payload_open,
           out_open,
           cmpl_open
           ));
    foreach (jobs[j]) begin
      legal += 32'(jobs[j].legal);
      cut += 32'(jobs[j].cut);
      if (!jobs[j].cut && !jobs[j].completed) fail($sformatf("%s: fetched but never completed", label(j)));
    end
    $display(
        "[tb] encode port: %0d jobs fetched (%0d legal, %0d cut by a soft reset), %0d payload reads, %0d output writes, %0d completions, at most %0d payload reads and %0d output writes open",
        jobs.size(), legal, cut, payload_ar_count, out_aw_count, cmpl_aw_count, most_payload_open,
        most_out_open);
  endfunction

endmodule
