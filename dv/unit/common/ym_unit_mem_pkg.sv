// Unit testbench host write memory

package ym_unit_mem_pkg;

  typedef struct {
    longint addr;
    int len;
    int index;
  } burst_t;

  // Bytes behind an AXI write slave, each with its write count. The testbench drives the
  // channels and calls a method for each handshake.
  class ym_unit_wr_mem;
    byte unsigned mem[longint];
    int mem_writes[longint];
    int aw_bursts;
    int w_beats;
    burst_t aw_q[$];
    burst_t b_wait[$];
    longint b_due[$];
    int w_beat_in_burst;

    function void clear();
      mem.delete();
      mem_writes.delete();
      aw_q.delete();
      b_wait.delete();
      b_due.delete();
      aw_bursts = 0;
      w_beats = 0;
      w_beat_in_burst = 0;
    endfunction

    // Queue a write address, with what breaks the burst rules
    function void take_aw(input longint addr, input int len, ref string problems[$]);
      burst_t br;
      br.addr = addr;
      br.len = len;
      br.index = aw_bursts;
      aw_bursts++;
      if (addr % 64 != 0) problems.push_back($sformatf("unaligned burst address %h", addr));
      if ((addr >> 6) % 16 + len > 16)
        problems.push_back($sformatf("burst %h len %0d crosses 1 KB", addr, len));
      aw_q.push_back(br);
    endfunction

    // Address of the next data beat
    function longint beat_addr();
      return aw_q[0].addr + 64 * w_beat_in_burst;
    endfunction

    // Store a data beat by strobe; after the last beat the burst waits for its response until due
    function void take_w(input logic [511:0] data, input logic [63:0] strobe, input bit last,
                         input longint due, ref string problems[$]);
      longint addr;
      addr = beat_addr();
      for (int k = 0; k < 64; k++) begin
        if (strobe[k]) begin
          mem[addr+k] = data[8*k+:8];
          mem_writes[addr+k] = mem_writes.exists(addr + k) ? mem_writes[addr+k] + 1 : 1;
        end
      end
      if (last != (w_beat_in_burst == aw_q[0].len - 1))
        problems.push_back($sformatf("wlast %0d at beat %0d of %0d", last, w_beat_in_burst, aw_q[0].len));
      if (last) begin
        b_wait.push_back(aw_q.pop_front());
        b_due.push_back(due);
        w_beat_in_burst = 0;
      end else begin
        w_beat_in_burst++;
      end
    endfunction

    function bit response_due(input longint now);
      return b_wait.size() != 0 && b_due[0] <= now;
    endfunction

    function void take_b();
      void'(b_wait.pop_front());
      void'(b_due.pop_front());
    endfunction
  endclass

endpackage
