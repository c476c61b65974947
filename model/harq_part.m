-- HARQ windows per cell, message level

const
  NCELL: 2;          -- cells, one window each
  NPAGE: 2;          -- pages of the HARQ address space
  NJOB: 2;           -- jobs the host posts in one run
  NBLK: 2;           -- code blocks per transport block
  QMAX: 2;           -- requests in flight per AXI channel
  ERR_BUDGET: 1;     -- error responses the memory may give in one run
  WR_BUDGET: 3;      -- window register writes the host may make in one run
  SRST_BUDGET: 1;    -- decode soft resets the host may request in one run
  COUNT_AFTER_READS: true;   -- false gives the count back at the last write response
  ENABLE_SEES_COUNTS: true;  -- false checks an enable only against enabled windows
  MOVE_SEES_COUNT: true;     -- false takes base and limit writes of a disabled cell

type
  cell_t: 0..NCELL-1;
  page_t: 0..NPAGE-1;
  size_t: 1..NPAGE;
  job_t: 0..NJOB-1;
  jobn_t: 0..NJOB;
  blk_t: 0..NBLK-1;
  slot_t: 0..1;
  count_t: 0..2;
  qcnt_t: 0..QMAX;
  qidx_t: 0..QMAX-1;
  kind_t: enum { K_HDR, K_DATA, K_UPD, K_VALID };
  step_t: enum { S_NONE, S_OUT, S_OK, S_ERR, S_SKIP };
  phase_t: enum { P_FREE, P_CHECK, P_FAIL, P_WAIT, P_HDR, P_RUN };
  reg_t: enum { R_BASE, R_LIMIT, R_ENABLE, R_DISABLE };
  wstate_t: enum { W_IDLE, W_OKAY, W_SLVERR };

  window_t: record
    base: page_t;
    limit: page_t;
    enable: boolean;
  end;

  desc_t: record
    job: job_t;
    cell: cell_t;
    offset: page_t;
    size: size_t;      -- footprint in pages
  end;

  msg_t: record
    kind: kind_t;
    slot: slot_t;
    blk: blk_t;
    cell: cell_t;
    page: page_t;
  end;

  queue_t: record
    count: qcnt_t;
    entry: array [qidx_t] of msg_t;
  end;

  slot_rec_t: record
    phase: phase_t;
    desc: desc_t;
    seq: 0..1;         -- age: 0 older, 1 younger
    addr: page_t;      -- first page of the buffer, fixed at the check
    rd: array [blk_t] of step_t;   -- read 3
    upd: step_t;                   -- write 2
    wr: array [blk_t] of step_t;   -- write 4
    valid: step_t;                 -- writes 5 and 6
    released: boolean;             -- count given back
  end;

var
  -- host software
  host_next: jobn_t;
  host_seen: array [job_t] of boolean;
  wr_left: 0..WR_BUDGET;
  srst_left: 0..SRST_BUDGET;

  -- register write in flight
  reg_state: wstate_t;
  reg_cell: cell_t;
  reg_kind: reg_t;
  reg_value: page_t;
  reg_before: array [cell_t] of window_t;   -- ghost

  -- ym_part
  window: array [cell_t] of window_t;
  count: array [cell_t] of count_t;
  quiesce: boolean;

  -- HARQ unit
  slot: array [slot_t] of slot_rec_t;

  -- HARQ AXI requests not yet served
  ar_q: queue_t;
  aw_q: queue_t;
  err_left: 0..ERR_BUDGET;

-- Queue helpers

procedure push(var q: queue_t; m: msg_t);
begin
  assert q.count < QMAX "AXI channel over capacity";
  q.entry[q.count] := m;
  q.count := q.count + 1;
end;

procedure pop(var q: queue_t);
begin
  for i: qidx_t do
    if i + 1 < q.count then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.count := q.count - 1;
  for i: qidx_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

function request(k: kind_t; s: slot_t; page: page_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.slot := s;
  m.cell := slot[s].desc.cell;
  m.page := page;
  return m;
end;

-- Slot helpers

function older(s: slot_t): boolean;
begin
  return slot[s].seq = 0;
end;

function answered(x: step_t): boolean;
begin
  return x = S_OK | x = S_ERR;
end;

-- Block 0 sits on the first page of the footprint, the last block on its last
function block_page(s: slot_t; b: blk_t): page_t;
begin
  if b = NBLK - 1 then
    return slot[s].addr + slot[s].desc.size - 1;
  end;
  return slot[s].addr;
end;

function prev_read_issued(s: slot_t; b: blk_t): boolean;
begin
  if b = 0 then
    return true;
  end;
  return slot[s].rd[b - 1] != S_NONE;
end;

function prev_write_issued(s: slot_t; b: blk_t): boolean;
begin
  if b = 0 then
    return true;
  end;
  return slot[s].wr[b - 1] != S_NONE;
end;

-- No read is due or outstanding
function reads_over(s: slot_t): boolean;
begin
  return forall b: blk_t do
           slot[s].rd[b] = S_OK | slot[s].rd[b] = S_SKIP
         endforall;
end;

-- Every write the transport block will make has its response
function writes_over(s: slot_t): boolean;
begin
  if slot[s].upd = S_ERR then
    return true;
  end;
  if slot[s].upd != S_OK then
    return false;
  end;
  if !(forall b: blk_t do answered(slot[s].wr[b]) endforall) then
    return false;
  end;
  if exists b: blk_t do slot[s].wr[b] = S_ERR endexists then
    return true;
  end;
  return answered(slot[s].valid);
end;

function has_traffic(s: slot_t): boolean;
begin
  return slot[s].phase = P_HDR
         | (slot[s].phase = P_RUN & !(reads_over(s) & writes_over(s)));
end;

function checked(s: slot_t): boolean;
begin
  return slot[s].phase = P_WAIT | slot[s].phase = P_HDR | slot[s].phase = P_RUN;
end;

procedure clear_slot(s: slot_t);
begin
  undefine slot[s];
  slot[s].phase := P_FREE;
end;

-- Window helpers

function live(c: cell_t): boolean;
begin
  return window[c].enable | count[c] != 0;
end;

function in_window(c: cell_t; p: page_t): boolean;
begin
  return window[c].base <= p & p <= window[c].limit;
end;

function overlap(a: window_t; b: window_t): boolean;
begin
  return a.base <= b.limit & b.base <= a.limit;
end;

function same_window(a: window_t; b: window_t): boolean;
begin
  return a.base = b.base & a.limit = b.limit & a.enable = b.enable;
end;

-- Enable rule: no overlap with a window that is enabled or still counted
function enable_allowed(c: cell_t): boolean;
begin
  if window[c].limit < window[c].base then
    return false;
  end;
  return forall m: cell_t do
           m = c
           | !(window[m].enable | (ENABLE_SEES_COUNTS & count[m] != 0))
           | !overlap(window[c], window[m])
         endforall;
end;

-- Host posts the next job, and the front takes it into a free slot

ruleset c: cell_t; o: page_t; z: size_t; s: slot_t do
  rule "host posts job"
    host_next < NJOB & o + z <= NPAGE & !quiesce & slot[s].phase = P_FREE
    & (s = 1 -> slot[0].phase != P_FREE)
  ==>
    slot[s].phase := P_CHECK;
    slot[s].desc.job := host_next;
    slot[s].desc.cell := c;
    slot[s].desc.offset := o;
    slot[s].desc.size := z;
    slot[s].seq := (slot[1 - s].phase = P_FREE) ? 0 : 1;
    host_next := host_next + 1;
  end;
end;

-- Host writes a window register, and ym_part decides it against every checked job

ruleset c: cell_t; k: reg_t; v: page_t do
  rule "host writes window register"
    reg_state = W_IDLE & wr_left > 0
    & ((k = R_ENABLE | k = R_DISABLE) -> v = 0)
  ==>
    var taken: boolean;
  begin
    reg_cell := c;
    reg_kind := k;
    if k = R_BASE | k = R_LIMIT then
      reg_value := v;
    end;
    reg_before := window;
    wr_left := wr_left - 1;

    switch k
    case R_BASE, R_LIMIT:
      taken := !window[c].enable & (!MOVE_SEES_COUNT | count[c] = 0);
      if taken then
        if k = R_BASE then
          window[c].base := v;
        else
          window[c].limit := v;
        end;
      end;
    case R_ENABLE:
      taken := window[c].enable | enable_allowed(c);
      window[c].enable := window[c].enable | taken;
    case R_DISABLE:
      taken := true;
      window[c].enable := false;
    endswitch;
    reg_state := taken ? W_OKAY : W_SLVERR;
  end;
end;

rule "host gets register write response"
  reg_state = W_OKAY | reg_state = W_SLVERR
==>
  var expect: array [cell_t] of window_t;
begin
  expect := reg_before;
  if reg_state = W_OKAY then
    switch reg_kind
    case R_BASE:
      expect[reg_cell].base := reg_value;
    case R_LIMIT:
      expect[reg_cell].limit := reg_value;
    case R_ENABLE:
      expect[reg_cell].enable := true;
    case R_DISABLE:
      expect[reg_cell].enable := false;
    endswitch;
  end;
  for m: cell_t do
    assert reg_state = W_OKAY | same_window(window[m], expect[m])
      "refused write changed a window";
    assert same_window(window[m], expect[m]) "taken write changed more than it wrote";
  end;
  reg_state := W_IDLE;
  undefine reg_cell;
  undefine reg_kind;
  undefine reg_value;
  undefine reg_before;
end;

-- ym_part checks a job in descriptor order, atomically with its count

ruleset s: slot_t do
  rule "part checks job"
    !quiesce & slot[s].phase = P_CHECK & (older(s) | slot[1 - s].phase != P_CHECK)
  ==>
    var c: cell_t;
  begin
    c := slot[s].desc.cell;
    if window[c].enable
       & slot[s].desc.offset + slot[s].desc.size
         <= window[c].limit - window[c].base + 1 then
      assert count[c] < 2 "count overflow";
      count[c] := count[c] + 1;
      slot[s].phase := P_WAIT;
      slot[s].addr := window[c].base + slot[s].desc.offset;
      slot[s].upd := S_NONE;
      for b: blk_t do slot[s].wr[b] := S_NONE; end;
      slot[s].valid := S_NONE;
      slot[s].released := false;
    else
      slot[s].phase := P_FAIL;
    end;
  end;
end;

-- HARQ unit: header read under the busy rule, which compares absolute addresses

ruleset s: slot_t do
  rule "harq header read"
    !quiesce & slot[s].phase = P_WAIT & ar_q.count < QMAX
    & (older(s)
       | slot[1 - s].phase = P_FAIL
       | ((slot[1 - s].phase = P_HDR | slot[1 - s].phase = P_RUN)
          & (slot[1 - s].released | slot[1 - s].addr != slot[s].addr)))
  ==>
    push(ar_q, request(K_HDR, s, slot[s].addr));
    slot[s].phase := P_HDR;
  end;

  rule "harq updating header write"
    !quiesce & slot[s].phase = P_RUN & slot[s].upd = S_NONE & aw_q.count < QMAX
  ==>
    push(aw_q, request(K_UPD, s, slot[s].addr));
    slot[s].upd := S_OUT;
  end;

  ruleset b: blk_t do
    rule "harq stored data read"
      !quiesce & slot[s].phase = P_RUN & slot[s].rd[b] = S_NONE
      & prev_read_issued(s, b) & ar_q.count < QMAX
    ==>
      var m: msg_t;
    begin
      m := request(K_DATA, s, block_page(s, b));
      m.blk := b;
      push(ar_q, m);
      slot[s].rd[b] := S_OUT;
    end;

    -- Write back a block once its stored data is in
    rule "harq data write"
      !quiesce & slot[s].phase = P_RUN & slot[s].upd = S_OK & slot[s].wr[b] = S_NONE
      & (slot[s].rd[b] = S_OK | slot[s].rd[b] = S_SKIP)
      & prev_write_issued(s, b) & aw_q.count < QMAX
    ==>
      var m: msg_t;
    begin
      m := request(K_DATA, s, block_page(s, b));
      m.blk := b;
      push(aw_q, m);
      slot[s].wr[b] := S_OUT;
    end;
  end;

  -- Write the maps and then beat 0 as VALID, both on the header page
  rule "harq valid header write"
    !quiesce & slot[s].phase = P_RUN & slot[s].valid = S_NONE
    & (forall b: blk_t do slot[s].wr[b] = S_OK endforall) & aw_q.count < QMAX
  ==>
    push(aw_q, request(K_VALID, s, slot[s].addr));
    slot[s].valid := S_OUT;
  end;

  -- Give the count back, and end the busy state, once both channels are quiet
  rule "harq gives back count"
    slot[s].phase = P_RUN & !slot[s].released & writes_over(s)
    & (COUNT_AFTER_READS -> reads_over(s))
  ==>
    assert count[slot[s].desc.cell] > 0 "count underflow";
    count[slot[s].desc.cell] := count[slot[s].desc.cell] - 1;
    slot[s].released := true;
  end;

  -- Report the outcome in order; a failed check has no HARQ traffic
  rule "harq reports outcome"
    (slot[s].phase = P_FAIL
     | (slot[s].phase = P_RUN & slot[s].released & reads_over(s)))
    & older(s) & !quiesce
  ==>
    assert !host_seen[slot[s].desc.job] "completion posted twice";
    for t: job_t do
      if t < slot[s].desc.job then
        assert host_seen[t] "completion out of order";
      end;
    end;
    host_seen[slot[s].desc.job] := true;
    clear_slot(s);
    slot[1 - s].seq := 0;
  end;
end;

-- HARQ memory serves reads and writes on independent channels, in any order,
-- and each response is matched against what the unit expects

ruleset fail: boolean; hit: boolean do
  rule "memory serves read"
    ar_q.count > 0
    & (fail -> (err_left > 0 & ar_q.entry[0].kind = K_HDR))
    & (hit -> (!fail & ar_q.entry[0].kind = K_HDR))
  ==>
    var m: msg_t;
    var s: slot_t;
  begin
    m := ar_q.entry[0];
    s := m.slot;
    pop(ar_q);
    if fail then
      err_left := err_left - 1;
    end;
    if m.kind = K_HDR then
      assert slot[s].phase = P_HDR "unexpected header read data";
      slot[s].phase := P_RUN;
      for b: blk_t do
        slot[s].rd[b] := hit ? S_NONE : S_SKIP;
      end;
    else
      assert m.kind = K_DATA & slot[s].phase = P_RUN & slot[s].rd[m.blk] = S_OUT
        "unexpected stored data";
      slot[s].rd[m.blk] := S_OK;
    end;
  end;
end;

ruleset fail: boolean do
  rule "memory serves write"
    aw_q.count > 0 & (fail -> err_left > 0)
  ==>
    var m: msg_t;
    var s: slot_t;
    var x: step_t;
  begin
    m := aw_q.entry[0];
    s := m.slot;
    pop(aw_q);
    if fail then
      err_left := err_left - 1;
    end;
    x := fail ? S_ERR : S_OK;
    assert slot[s].phase = P_RUN "unexpected write response";
    switch m.kind
    case K_UPD:
      assert slot[s].upd = S_OUT "unexpected updating header response";
      slot[s].upd := x;
    case K_DATA:
      assert slot[s].wr[m.blk] = S_OUT "unexpected data response";
      slot[s].wr[m.blk] := x;
    case K_VALID:
      assert slot[s].valid = S_OUT "unexpected valid header response";
      slot[s].valid := x;
    else
      error "bad write response kind";
    endswitch;
  end;
end;

-- Decode soft reset: quiesce, let every burst finish, then clear the counts

rule "host requests soft reset"
  srst_left > 0 & !quiesce
  & exists s: slot_t do slot[s].phase != P_FREE endexists
==>
  srst_left := srst_left - 1;
  quiesce := true;
end;

rule "soft reset clear"
  quiesce & ar_q.count = 0 & aw_q.count = 0
==>
  -- every job posted so far is complete or dropped; the windows stay
  for t: job_t do
    if t < host_next then
      host_seen[t] := true;
    end;
  end;
  clear_slot(0);
  clear_slot(1);
  for c: cell_t do count[c] := 0; end;
  quiesce := false;
end;

rule "all jobs complete"
  host_next = NJOB & reg_state = W_IDLE
  & slot[0].phase = P_FREE & slot[1].phase = P_FREE & !quiesce
==>
  for t: job_t do
    assert host_seen[t] "job never completed";
  end;
  for c: cell_t do
    assert count[c] = 0 "count left after the last job";
  end;
end;

startstate
  host_next := 0;
  for t: job_t do host_seen[t] := false; end;
  wr_left := WR_BUDGET;
  srst_left := SRST_BUDGET;
  reg_state := W_IDLE;
  undefine reg_cell;
  undefine reg_kind;
  undefine reg_value;
  undefine reg_before;

  -- window 0 covers the whole space after reset
  for c: cell_t do
    window[c].base := 0;
    window[c].limit := (c = 0) ? NPAGE - 1 : 0;
    window[c].enable := c = 0;
    count[c] := 0;
  end;
  quiesce := false;

  clear_slot(0);
  clear_slot(1);
  undefine ar_q; ar_q.count := 0;
  undefine aw_q; aw_q.count := 0;
  err_left := ERR_BUDGET;
end;

-- Invariants

invariant "every HARQ access lies in its cell's window"
  forall i: qidx_t do
    (i < ar_q.count -> in_window(ar_q.entry[i].cell, ar_q.entry[i].page))
    & (i < aw_q.count -> in_window(aw_q.entry[i].cell, aw_q.entry[i].page))
  endforall;

invariant "no two live windows overlap"
  forall c: cell_t do
    forall m: cell_t do
      (c < m & live(c) & live(m)) -> !overlap(window[c], window[m])
    endforall
  endforall;

invariant "a live window is at least one page"
  forall c: cell_t do
    live(c) -> window[c].base <= window[c].limit
  endforall;

invariant "count equals the checked jobs not given back"
  forall c: cell_t do
    count[c] = (((checked(0) & !slot[0].released & slot[0].desc.cell = c) ? 1 : 0)
                + ((checked(1) & !slot[1].released & slot[1].desc.cell = c) ? 1 : 0))
  endforall;

invariant "one owner per HARQ buffer"
  !(has_traffic(0) & has_traffic(1) & slot[0].addr = slot[1].addr);

invariant "jobs of two cells never share a page"
  (has_traffic(0) & has_traffic(1) & slot[0].desc.cell != slot[1].desc.cell)
  -> (slot[0].addr + slot[0].desc.size - 1 < slot[1].addr
      | slot[1].addr + slot[1].desc.size - 1 < slot[0].addr);
