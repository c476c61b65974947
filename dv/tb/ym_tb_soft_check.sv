// Soft-output write checks

module ym_tb_soft_check
  import ym_pkg::*;
  import ym_tb_pkg::*;
#(
  parameter int unsigned MAX_SOFT_BURSTS = 8,
  parameter int unsigned MAX_OUT_BURSTS = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_awvalid,
  input logic i_awready,
  input logic [AXI_ID_W-1:0] i_awid,
  input logic [AXI_ADDR_W-1:0] i_awaddr,
  input logic [AXI_LEN_W-1:0] i_awlen,
  input logic i_wvalid,
  input logic i_wready,
  input logic [AXI_STRB_W-1:0] i_wstrb,
  input logic i_wlast,
  input logic i_bvalid,
  input logic i_bready,
  input logic [AXI_ID_W-1:0] i_bid,
  input logic [1:0] i_bresp
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned BURST_BEATS = AXI_MAX_BURST;
  localparam int unsigned KB_BEATS = 1024 / BEAT_BYTES;
  localparam int unsigned CUT = 32'hFFFF_FFFF;

  // Progress of one listed soft stream
  typedef struct {
    int unsigned next_beat;
    int unsigned bursts;
    int unsigned open;
    int unsigned errors;
    longint unsigned last_b_cycle;
    bit completed;
  } progress_t;

  // One host write address waiting for its data
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned beats;
    int job;
    int unsigned first_beat;
    longint unsigned cycle;
  } burst_t;

  // Expected streams, loaded by the testbench
  ym_tb_soft_job_t jobs[$];
  progress_t progress[$];
  bit reset_ended = 0;

  // Port state
  longint unsigned cycle = 0;
  burst_t aw_queue[$];
  longint unsigned w_cycle[$];
  logic [AXI_STRB_W-1:0] w_strb[$];
  int soft_b_queue[$];
  int unsigned soft_open = 0;
  int unsigned out_open = 0;
  int unsigned cmpl_count = 0;
  bit w_inside = 0;
  int unsigned w_bubbles = 0;

  // Totals
  int unsigned soft_bursts = 0;
  int unsigned soft_beats = 0;
  int unsigned cut_bursts = 0;
  int unsigned error_bursts = 0;
  int unsigned soft_aw_count = 0;
  int unsigned most_open = 0;

  // Take the soft lines of the case, in completion order
  function automatic void load(ym_tb_job_file file);
    progress_t fresh;
    fresh = '{default: 0};
    jobs.delete();
    progress.delete();
    foreach (file.streams[i]) begin
      jobs.push_back(file.streams[i]);
      progress.push_back(fresh);
    end
    reset_ended = 0;
    if (jobs.size() != 0) $display("[tb] soft output: %0d soft_en jobs listed", jobs.size());
  endfunction

  // A job cut by the soft reset may have written part of its run, but nothing after the reset
  function automatic void soft_reset_done();
    reset_ended = 1;
  endfunction

  function automatic int job_of_completion(int unsigned k);
    foreach (jobs[j]) if (jobs[j].cmpl == k) return j;
    return -1;
  endfunction

  // soft_err that completion k must carry: some soft write of its job had an error response
  function automatic bit soft_error(int unsigned k);
    int j;
    j = job_of_completion(k);
    return j >= 0 && jobs[j].legal && progress[j].errors != 0;
  endfunction

  function automatic bit is_soft(int unsigned k);
    int j;
    j = job_of_completion(k);
    return j >= 0 && jobs[j].legal;
  endfunction

  function automatic string label(int j);
    return $sformatf("soft output of completion %0d (G %0d at %h)", jobs[j].cmpl, jobs[j].g, jobs[j].addr);
  endfunction

  function automatic bit inside_job(int j, logic [AXI_ADDR_W-1:0] addr);
    return addr >= jobs[j].addr && addr < jobs[j].addr + AXI_ADDR_W'(jobs[j].beats * BEAT_BYTES);
  endfunction

  // Strobes of beat b of a run: all bytes but on the last beat, which ends at byte G - 1
  function automatic logic [AXI_STRB_W-1:0] run_strobes(int j, int unsigned b);
    int unsigned tail;
    if (b + 1 < jobs[j].beats) return '1;
    tail = int'((jobs[j].g - 1) % BEAT_BYTES);
    return AXI_STRB_W'((65'd1 << (tail + 1)) - 1);
  endfunction

  // Place one soft write address in its job's run
  function automatic void soft_address(logic [AXI_ADDR_W-1:0] addr, int unsigned beats, ref burst_t burst);
    int j;
    int unsigned first;
    int unsigned expected;
    string name;
    j = -1;
    foreach (jobs[i]) if (jobs[i].legal && inside_job(i, addr)) j = i;
    burst.job = j;
    burst.first_beat = 0;
    soft_aw_count++;
    if (j < 0) begin
      foreach (jobs[i]) begin
        if (!jobs[i].legal && inside_job(i, addr))
          note_error($sformatf(
                     "soft burst at %h, %0d beats, in the soft region of the illegal descriptor of completion %0d",
                     addr,
                     beats,
                     jobs[i].cmpl
                     ));
      end
      note_error($sformatf("soft burst at %h, %0d beats, outside every soft region", addr, beats));
      return;
    end
    if (jobs[j].cmpl == CUT) begin
      cut_bursts++;
      if (reset_ended)
        note_error($sformatf("soft burst at %h of a job cut by the soft reset, after the reset", addr));
    end

    // A run goes out in order, cut at every 1 KB boundary and at its end
    name = label(j);
    first = int'((addr - jobs[j].addr) / BEAT_BYTES);
    burst.first_beat = first;
    if (first != progress[j].next_beat)
      note_error($sformatf(
                 "%s: burst at beat %0d of the run, expected beat %0d", name, first, progress[j].next_beat));
    expected = KB_BEATS - int'(addr[9:6]);
    if (jobs[j].beats - first < expected) expected = jobs[j].beats - first;
    if (expected > BURST_BEATS) expected = BURST_BEATS;
    if (beats != expected)
      note_error($sformatf(
                 "%s: burst of %0d beats at beat %0d, the bus rule gives %0d", name, beats, first, expected));
    if (first + beats > jobs[j].beats)
      note_error($sformatf("%s: burst at beat %0d of %0d beats runs past the run", name, first, beats));
    progress[j].next_beat = first + beats;
    progress[j].bursts++;
    progress[j].open++;
    if (progress[j].completed)
      note_error($sformatf("%s: burst at beat %0d after the completion was written", name, first));
  endfunction

  // Check the strobes of a soft burst's beats
  function automatic void soft_data(burst_t burst, int unsigned first_index);
    logic [AXI_STRB_W-1:0] expected;
    int unsigned b;
    string name;
    soft_bursts++;
    soft_beats += burst.beats;
    if (burst.job < 0) return;
    name = label(burst.job);
    for (int unsigned i = 0; i < burst.beats; i++) begin
      b = burst.first_beat + i;
      expected = run_strobes(burst.job, b);
      if (w_strb[first_index+i] !== expected)
        note_error($sformatf(
                   "%s: beat %0d of the run at %h strobes %h, expected %h",
                   name,
                   b,
                   burst.addr + AXI_ADDR_W'(i * BEAT_BYTES),
                   w_strb[first_index+i],
                   expected
                   ));
    end
  endfunction

  // A completion is written only after every soft write of its job has its response
  function automatic void completion(int unsigned k, longint unsigned start);
    int j;
    string name;
    j = job_of_completion(k);
    if (j < 0) return;
    name = label(j);
    if (!jobs[j].legal) begin
      if (progress[j].bursts != 0)
        note_error($sformatf("completion %0d: illegal descriptor with %0d soft bursts", k, progress[j].bursts
                   ));
      return;
    end
    progress[j].completed = 1;
    if (progress[j].next_beat != jobs[j].beats)
      note_error($sformatf(
                 "%s: completion written in cycle %0d with %0d of %0d beats issued",
                 name,
                 start,
                 progress[j].next_beat,
                 jobs[j].beats
                 ));
    else if (progress[j].open != 0)
      note_error(
          $sformatf(
          "%s: completion written in cycle %0d with %0d soft bursts unanswered", name, start, progress[j].open
          ));
    else if (progress[j].last_b_cycle >= start)
      note_error($sformatf(
                 "%s: completion written in cycle %0d, its last soft response in cycle %0d",
                 name,
                 start,
                 progress[j].last_b_cycle
                 ));
  endfunction

  always @(posedge i_clk) begin
    burst_t burst;
    int index;
    longint unsigned start;
    if (!i_rst_n) begin
      aw_queue.delete();
      w_cycle.delete();
      w_strb.delete();
      soft_b_queue.delete();
      w_inside = 0;
      w_bubbles = 0;
      soft_open = 0;
      out_open = 0;
      cmpl_count = 0;
      soft_bursts = 0;
      soft_beats = 0;
      cut_bursts = 0;
      error_bursts = 0;
      soft_aw_count = 0;
      foreach (progress[j]) progress[j] = '{default: 0};
    end else begin
      cycle++;

      // Addresses, with the run of a soft burst and the outstanding limits
      if (i_awvalid && i_awready) begin
        burst = '{
            id: i_awid,
            addr: i_awaddr,
            beats: int'(i_awlen) + 1,
            job: -1,
            first_beat: 0,
            cycle: cycle
        };
        if (i_awid == HOST_ID_SOFT) begin
          soft_address(i_awaddr, burst.beats, burst);
          soft_b_queue.push_back(burst.job);
          soft_open++;
          if (soft_open > most_open) most_open = soft_open;
          if (soft_open > MAX_SOFT_BURSTS)
            note_error($sformatf("%0d soft-output write bursts outstanding", soft_open));
        end else begin
          foreach (jobs[j]) begin
            if (inside_job(j, i_awaddr) || inside_job(j, i_awaddr + AXI_ADDR_W'(int'(i_awlen) * BEAT_BYTES)))
              note_error($sformatf(
                         "write of ID %0d at %h, %0d beats, into the soft region of completion %0d",
                         i_awid,
                         i_awaddr,
                         i_awlen + 1,
                         jobs[j].cmpl
                         ));
          end
          if (i_awid == HOST_ID_OUT) begin
            out_open++;
            if (out_open > MAX_OUT_BURSTS)
              note_error($sformatf("%0d output write bursts outstanding", out_open));
          end
        end
        aw_queue.push_back(burst);
      end

      // A source asks for a burst only when it holds every beat, so the data of a started burst
      // never pauses
      if (w_inside && !i_wvalid) begin
        w_bubbles++;
        if (w_bubbles <= 5)
          note_error($sformatf(
                     "host write data paused inside a burst of ID %0d in cycle %0d",
                     aw_queue.size() != 0 ? aw_queue[0].id : '0,
                     cycle
                     ));
      end
      if (i_wvalid && i_wready) w_inside = !i_wlast;

      // Data beats, paired with the addresses in order
      if (i_wvalid && i_wready) begin
        w_cycle.push_back(cycle);
        w_strb.push_back(i_wstrb);
      end
      while (aw_queue.size() != 0 && w_cycle.size() >= int'(aw_queue[0].beats)) begin
        burst = aw_queue.pop_front();
        if (burst.id == HOST_ID_SOFT) soft_data(burst, 0);
        if (burst.id == HOST_ID_CMPL) begin
          start = burst.cycle < w_cycle[0] ? burst.cycle : w_cycle[0];
          completion(cmpl_count, start);
          cmpl_count++;
        end
        repeat (burst.beats) begin
          void'(w_cycle.pop_front());
          void'(w_strb.pop_front());
        end
      end

      // Responses of soft bursts come back in the order of their addresses
      if (i_bvalid && i_bready) begin
        if (i_bid == HOST_ID_SOFT) begin
          if (soft_b_queue.size() == 0) begin
            note_error("soft-output write response without an open burst");
          end else begin
            index = soft_b_queue.pop_front();
            soft_open--;
            if (i_bresp != AXI_RESP_OKAY) error_bursts++;
            if (index >= 0) begin
              progress[index].open--;
              progress[index].last_b_cycle = cycle;
              if (i_bresp != AXI_RESP_OKAY) progress[index].errors++;
            end
          end
        end else if (i_bid == HOST_ID_OUT && out_open != 0) begin
          out_open--;
        end
      end
    end
  end

  // Every legal stream written whole and matched to its completion
  function automatic void final_check(int unsigned completions);
    int unsigned legal;
    string name;
    legal = 0;
    foreach (jobs[j]) begin
      if (!jobs[j].legal) continue;
      legal++;
      name = label(j);
      if (jobs[j].cmpl >= completions) continue;
      if (!progress[j].completed) note_error($sformatf("%s: no completion seen for the run", name));
      if (progress[j].next_beat != jobs[j].beats || progress[j].open != 0)
        note_error($sformatf(
                   "%s: %0d of %0d beats issued, %0d bursts unanswered at the end",
                   name,
                   progress[j].next_beat,
                   jobs[j].beats,
                   progress[j].open
                   ));
    end
    if (soft_open != 0) note_error($sformatf("%0d soft-output bursts unanswered at the end", soft_open));
    $display(
        "[tb] soft output: %0d legal jobs, %0d bursts of %0d beats, %0d with an error response, %0d of cut jobs, at most %0d outstanding",
        legal, soft_bursts, soft_beats, error_bursts, cut_bursts, most_open);
  endfunction

endmodule
