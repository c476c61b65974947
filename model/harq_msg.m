-- HARQ buffer and ring protocol, message level

const
  NTX: 3;            -- transmissions the host sends on one HARQ buffer
  RING: 2;           -- entries of each host ring
  QMAX: 2;           -- requests or responses in flight per AXI channel
  ERR_BUDGET: 2;     -- error responses the memories may give in one run
  SRST_BUDGET: 1;    -- soft resets the host may request in one run
  BUSY_TO_FINAL: true;      -- false ends the busy period at the last data response
  UPD_AFTER_HDR_RD: true;   -- false lets the UPDATING write race the header read
  FLUSH_ON_RESUBMIT: true;  -- host sets harq_flush on jobs resent after a soft reset
  VALID_AFTER_MAPS: true;   -- false writes VALID in the first map burst

type
  tx_t: 0..NTX-1;
  txn_t: 0..NTX;
  slot_t: 0..1;
  part_t: 0..1;      -- map bursts, each holding the maps of its own code blocks
  ring_t: 0..RING-1;
  qcnt_t: 0..QMAX;
  qidx_t: 0..QMAX-1;
  set_t: array [tx_t] of boolean;
  hstate_t: enum { H_EMPTY, H_VALID, H_UPDATING };
  kind_t: enum { K_HDR, K_DATA, K_UPD, K_MAP, K_VALID };
  step_t: enum { S_NONE, S_OUT, S_OK, S_ERR };
  phase_t: enum { P_FREE, P_WAIT, P_HDR, P_RUN, P_DONE };

  desc_t: record
    tx: tx_t;
    ndi: boolean;
    flush: boolean;
  end;

  msg_t: record
    kind: kind_t;
    slot: slot_t;
    ok: boolean;
    part: part_t;
    state: hstate_t;
    ndi: boolean;
    data: set_t;
  end;

  queue_t: record
    count: qcnt_t;
    entry: array [qidx_t] of msg_t;
  end;

  slot_rec_t: record
    phase: phase_t;
    desc: desc_t;
    seq: 0..1;          -- age: 0 older, 1 younger
    rd: step_t;         -- stored-data read
    upd: step_t;        -- UPDATING header write
    wr: step_t;         -- data write
    map: array [part_t] of step_t;  -- map bursts
    valid: step_t;      -- VALID header write
    flush: boolean;
    combined: boolean;
    stored: set_t;
    result: set_t;
    err: boolean;
  end;

  cmpl_t: record
    tx: tx_t;
    err: boolean;
  end;

var
  -- host software
  host_next: txn_t;
  host_seen: set_t;
  host_ndi: array [tx_t] of boolean;
  host_flush: set_t;
  host_srst_seen: boolean;
  desc_ring: array [ring_t] of desc_t;
  cmpl_ring: array [ring_t] of cmpl_t;
  desc_prod: ring_t;
  cmpl_cons: ring_t;

  -- front unit
  desc_cons: ring_t;
  desc_rd_out: boolean;
  cmpl_prod: ring_t;
  cmpl_q_count: 0..2;
  cmpl_q: array [0..1] of cmpl_t;
  cmpl_wr: step_t;
  quiesce: boolean;
  srst_left: 0..SRST_BUDGET;

  -- HARQ unit
  slot: array [slot_t] of slot_rec_t;

  -- HARQ AXI channels
  ar_q: queue_t;
  r_q: queue_t;
  aw_q: queue_t;
  b_q: queue_t;

  -- HARQ memory, one buffer
  mem_state: hstate_t;
  mem_ndi: boolean;
  mem_data: set_t;
  mem_map: array [part_t] of set_t;  -- contents that each map part describes
  hdr_data: set_t;      -- ghost: contents that the VALID header vouches for
  err_left: 0..ERR_BUDGET;

  -- ghost record of what each transmission achieved
  tx_ok: set_t;         -- completed without error and not cut by a soft reset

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
    if i < QMAX - 1 then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  undefine q.entry[QMAX - 1];
  q.count := q.count - 1;
  for i: qidx_t do
    if i >= q.count then
      undefine q.entry[i];
    end;
  end;
end;

function make_msg(k: kind_t; s: slot_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.slot := s;
  m.ok := true;
  return m;
end;

function empty_set(): set_t;
var r: set_t;
begin
  for t: tx_t do r[t] := false; end;
  return r;
end;

function older(s: slot_t): boolean;
begin
  return slot[s].seq = 0;
end;

function answered(x: step_t): boolean;
begin
  return x = S_OK | x = S_ERR;
end;

function map_err(s: slot_t): boolean;
begin
  return exists k: part_t do slot[s].map[k] = S_ERR endexists;
end;

-- Every write the transport block will make has its response
function writes_over(s: slot_t): boolean;
begin
  if slot[s].upd = S_ERR | slot[s].wr = S_ERR then
    return true;
  end;
  if !(forall k: part_t do answered(slot[s].map[k]) endforall) then
    return false;
  end;
  return map_err(s) | !VALID_AFTER_MAPS | answered(slot[s].valid);
end;

procedure clear_slot(s: slot_t);
begin
  undefine slot[s];
  slot[s].phase := P_FREE;
end;

-- Host submits the next transmission and rings the doorbell

ruleset ndi_pick: boolean; flush_pick: boolean do
  rule "host submits"
    host_next < NTX & (desc_prod + 1) % RING != desc_cons & !quiesce
    & (host_srst_seen -> flush_pick = FLUSH_ON_RESUBMIT)
    & (host_srst_seen & !isundefined(host_ndi[host_next]) -> !ndi_pick)
    & (!host_srst_seen & host_next = 0 -> (!ndi_pick & !flush_pick))
  ==>
    if isundefined(host_ndi[host_next]) then
      host_ndi[host_next] := ndi_pick;
    end;
    host_flush[host_next] := flush_pick;
    desc_ring[desc_prod].tx := host_next;
    desc_ring[desc_prod].ndi := host_ndi[host_next];
    desc_ring[desc_prod].flush := host_flush[host_next];
    desc_prod := (desc_prod + 1) % RING;
    host_next := host_next + 1;
  end;
end;

-- Host reads a completion

rule "host reads completion"
  cmpl_cons != cmpl_prod
==>
  assert !host_seen[cmpl_ring[cmpl_cons].tx] "completion posted twice";
  for t: tx_t do
    if t < cmpl_ring[cmpl_cons].tx then
      assert host_seen[t] "completion out of order";
    end;
  end;
  host_seen[cmpl_ring[cmpl_cons].tx] := true;
  undefine cmpl_ring[cmpl_cons];
  cmpl_cons := (cmpl_cons + 1) % RING;
end;

-- Front fetches a descriptor into a free HARQ slot

rule "front issues descriptor read"
  !quiesce & !desc_rd_out & desc_cons != desc_prod
  & (slot[0].phase = P_FREE | slot[1].phase = P_FREE)
==>
  desc_rd_out := true;
end;

ruleset s: slot_t do
  rule "descriptor read data"
    desc_rd_out & slot[s].phase = P_FREE
  ==>
    slot[s].phase := P_WAIT;
    slot[s].desc := desc_ring[desc_cons];
    slot[s].seq := (slot[1 - s].phase = P_FREE) ? 0 : 1;
    slot[s].rd := S_NONE;
    slot[s].upd := S_NONE;
    slot[s].wr := S_NONE;
    for k: part_t do slot[s].map[k] := S_NONE; end;
    slot[s].valid := S_NONE;
    slot[s].combined := false;
    slot[s].err := false;
    undefine desc_ring[desc_cons];
    desc_cons := (desc_cons + 1) % RING;
    desc_rd_out := false;
  end;
end;

-- HARQ unit: header read under the busy rule

ruleset s: slot_t do
  rule "harq header read"
    !quiesce & slot[s].phase = P_WAIT & ar_q.count < QMAX
    & (older(s) | slot[1 - s].phase = P_FREE
       | (BUSY_TO_FINAL & slot[1 - s].phase = P_DONE)
       | (!BUSY_TO_FINAL & (slot[1 - s].phase = P_DONE
                            | slot[1 - s].wr = S_OK | slot[1 - s].wr = S_ERR)))
  ==>
    push(ar_q, make_msg(K_HDR, s));
    slot[s].phase := P_HDR;
  end;

  rule "harq updating header write"
    !quiesce & slot[s].phase = P_RUN & slot[s].upd = S_NONE & aw_q.count < QMAX
  ==>
    var m: msg_t;
  begin
    m := make_msg(K_UPD, s);
    m.ndi := slot[s].desc.ndi;
    push(aw_q, m);
    slot[s].upd := S_OUT;
  end;

  rule "harq early updating header write"
    !UPD_AFTER_HDR_RD & !quiesce & slot[s].phase = P_HDR & slot[s].upd = S_NONE
    & aw_q.count < QMAX
  ==>
    var m: msg_t;
  begin
    m := make_msg(K_UPD, s);
    m.ndi := slot[s].desc.ndi;
    push(aw_q, m);
    slot[s].upd := S_OUT;
  end;

  rule "harq stored data read"
    !quiesce & slot[s].phase = P_RUN & !slot[s].flush & slot[s].rd = S_NONE
    & ar_q.count < QMAX
  ==>
    push(ar_q, make_msg(K_DATA, s));
    slot[s].rd := S_OUT;
  end;

  -- Combine once the stored data is in; the drain is always ready here
  rule "harq combine"
    slot[s].phase = P_RUN & !slot[s].combined
    & (slot[s].flush | slot[s].rd = S_OK | slot[s].rd = S_ERR)
  ==>
    var t: tx_t;
  begin
    t := slot[s].desc.tx;
    if slot[s].flush | slot[s].rd = S_ERR then
      slot[s].stored := empty_set();
    end;
    assert !slot[s].stored[t] "transmission counted twice";
    for u: tx_t do
      if slot[s].stored[u] then
        assert host_ndi[u] = slot[s].desc.ndi "data of another NDI combined";
      end;
      -- the previous transmission, completed without error, is never lost
      if u + 1 = t & tx_ok[u] & !slot[s].err & !slot[s].desc.flush
         & host_ndi[u] = slot[s].desc.ndi then
        assert slot[s].stored[u] "stored transmission lost";
      end;
    end;
    slot[s].result := slot[s].stored;
    slot[s].result[t] := true;
    slot[s].combined := true;
  end;

  rule "harq data write"
    !quiesce & slot[s].phase = P_RUN & slot[s].combined & slot[s].upd = S_OK
    & slot[s].wr = S_NONE & aw_q.count < QMAX
  ==>
    var m: msg_t;
  begin
    m := make_msg(K_DATA, s);
    m.data := slot[s].result;
    push(aw_q, m);
    slot[s].wr := S_OUT;
  end;

  -- Map bursts go out in address order, and an error on one does not stop the other
  ruleset k: part_t do
    rule "harq map write"
      !quiesce & slot[s].phase = P_RUN & slot[s].wr = S_OK & slot[s].map[k] = S_NONE
      & (k = 0 | slot[s].map[0] != S_NONE) & aw_q.count < QMAX
    ==>
      var m: msg_t;
    begin
      m := make_msg(K_MAP, s);
      m.part := k;
      m.data := slot[s].result;
      -- the faulty order carries beat 0 as VALID in the first map burst
      if !VALID_AFTER_MAPS & k = 0 then
        m.state := H_VALID;
        m.ndi := slot[s].desc.ndi;
      end;
      push(aw_q, m);
      slot[s].map[k] := S_OUT;
    end;
  end;

  rule "harq valid header write"
    VALID_AFTER_MAPS & !quiesce & slot[s].phase = P_RUN
    & (forall k: part_t do slot[s].map[k] = S_OK endforall)
    & slot[s].valid = S_NONE & aw_q.count < QMAX
  ==>
    var m: msg_t;
  begin
    m := make_msg(K_VALID, s);
    m.ndi := slot[s].desc.ndi;
    m.data := slot[s].result;
    push(aw_q, m);
    slot[s].valid := S_OUT;
  end;

  -- Report done after the combine and the last write response
  rule "harq done"
    slot[s].phase = P_RUN & older(s) & cmpl_q_count < 2 & slot[s].combined
    & writes_over(s)
  ==>
    slot[s].phase := P_DONE;
    cmpl_q[cmpl_q_count].tx := slot[s].desc.tx;
    cmpl_q[cmpl_q_count].err := slot[s].err | slot[s].upd = S_ERR | slot[s].wr = S_ERR
                                | map_err(s) | slot[s].valid = S_ERR;
    cmpl_q_count := cmpl_q_count + 1;
  end;

  rule "harq frees slot"
    slot[s].phase = P_DONE
  ==>
    clear_slot(s);
    slot[1 - s].seq := 0;
  end;
end;

-- HARQ responses, matched against what the unit expects

rule "harq read response"
  r_q.count > 0
==>
  var m: msg_t;
  var s: slot_t;
begin
  m := r_q.entry[0];
  s := m.slot;
  pop(r_q);
  if m.kind = K_HDR then
    assert slot[s].phase = P_HDR "unexpected header read data";
    slot[s].phase := P_RUN;
    slot[s].flush := !m.ok | m.state != H_VALID | m.ndi != slot[s].desc.ndi
                     | slot[s].desc.flush;
    slot[s].err := !m.ok;
    slot[s].stored := empty_set();
  else
    assert m.kind = K_DATA & slot[s].phase = P_RUN & slot[s].rd = S_OUT
      "unexpected stored data";
    slot[s].rd := m.ok ? S_OK : S_ERR;
    if m.ok then
      slot[s].stored := m.data;
    else
      slot[s].err := true;
    end;
  end;
end;

rule "harq write response"
  b_q.count > 0
==>
  var m: msg_t;
  var s: slot_t;
begin
  m := b_q.entry[0];
  s := m.slot;
  pop(b_q);
  assert slot[s].phase = P_RUN | slot[s].phase = P_HDR "unexpected write response";
  switch m.kind
  case K_UPD:
    assert slot[s].upd = S_OUT "unexpected header response";
    slot[s].upd := m.ok ? S_OK : S_ERR;
  case K_DATA:
    assert slot[s].wr = S_OUT "unexpected data response";
    slot[s].wr := m.ok ? S_OK : S_ERR;
  case K_MAP:
    assert slot[s].map[m.part] = S_OUT "unexpected map response";
    slot[s].map[m.part] := m.ok ? S_OK : S_ERR;
  case K_VALID:
    assert slot[s].valid = S_OUT "unexpected header response";
    slot[s].valid := m.ok ? S_OK : S_ERR;
  else
    error "bad write response kind";
  endswitch;
end;

-- HARQ memory serves reads and writes on independent channels

ruleset fail: boolean do
  rule "memory serves read"
    ar_q.count > 0 & r_q.count < QMAX & (fail -> err_left > 0)
  ==>
    var m: msg_t;
  begin
    m := ar_q.entry[0];
    pop(ar_q);
    m.ok := !fail;
    if fail then
      err_left := err_left - 1;
    elsif m.kind = K_HDR then
      m.state := mem_state;
      m.ndi := mem_ndi;
    else
      m.data := mem_data;
    end;
    push(r_q, m);
  end;
end;

-- A failed write may or may not have reached the memory
ruleset fail: boolean; applied: boolean do
  rule "memory serves write"
    aw_q.count > 0 & b_q.count < QMAX & (fail -> err_left > 0) & (!fail -> applied)
  ==>
    var m: msg_t;
  begin
    m := aw_q.entry[0];
    pop(aw_q);
    if applied then
      switch m.kind
      case K_UPD:
        mem_state := H_UPDATING;
        mem_ndi := m.ndi;
      case K_DATA:
        mem_data := m.data;
      case K_MAP:
        mem_map[m.part] := m.data;
        if !isundefined(m.state) then
          mem_state := m.state;
          mem_ndi := m.ndi;
          hdr_data := m.data;
        end;
      case K_VALID:
        mem_state := H_VALID;
        mem_ndi := m.ndi;
        hdr_data := m.data;
      else
        error "bad write kind";
      endswitch;
    end;
    if fail then
      err_left := err_left - 1;
    end;
    m.ok := !fail;
    undefine m.data;
    undefine m.state;
    undefine m.ndi;
    push(b_q, m);
  end;
end;

-- Front posts completions in order once the ring has room

rule "front issues completion write"
  !quiesce & cmpl_q_count > 0 & cmpl_wr = S_NONE & (cmpl_prod + 1) % RING != cmpl_cons
==>
  cmpl_wr := S_OUT;
end;

rule "completion write lands"
  cmpl_wr = S_OUT
==>
  cmpl_ring[cmpl_prod] := cmpl_q[0];
  cmpl_wr := S_OK;
end;

rule "front completion response"
  cmpl_wr = S_OK
==>
  if !cmpl_q[0].err then
    tx_ok[cmpl_q[0].tx] := true;
  end;
  cmpl_prod := (cmpl_prod + 1) % RING;
  cmpl_q[0] := cmpl_q[1];
  undefine cmpl_q[1];
  cmpl_q_count := cmpl_q_count - 1;
  cmpl_wr := S_NONE;
end;

-- Soft reset: quiesce, let every burst finish, then clear

rule "host requests soft reset"
  srst_left > 0 & !quiesce
  & exists s: slot_t do slot[s].phase != P_FREE endexists
==>
  srst_left := srst_left - 1;
  quiesce := true;
end;

rule "soft reset clear"
  quiesce & ar_q.count = 0 & r_q.count = 0 & aw_q.count = 0 & b_q.count = 0
  & !desc_rd_out & cmpl_wr != S_OUT & cmpl_wr != S_OK
==>
  -- software finds every completion that reached its ring by scanning it
  for r: ring_t do
    if !isundefined(cmpl_ring[r].tx) then
      host_seen[cmpl_ring[r].tx] := true;
    end;
  end;
  undefine cmpl_ring;
  undefine desc_ring;
  clear_slot(0);
  clear_slot(1);
  cmpl_q_count := 0;
  undefine cmpl_q;
  desc_prod := 0;
  desc_cons := 0;
  cmpl_prod := 0;
  cmpl_cons := 0;
  quiesce := false;
  host_srst_seen := true;
  -- resend from the first transmission without a completion
  host_next := NTX;
  for t: tx_t do
    if !host_seen[t] & host_next = NTX then
      host_next := t;
    end;
  end;
  for t: tx_t do
    if t > host_next & host_seen[t] then
      error "completion seen after a missing one";
    end;
  end;
end;

rule "all transmissions complete"
  host_next = NTX & cmpl_cons = cmpl_prod & cmpl_q_count = 0
  & desc_cons = desc_prod & !desc_rd_out & cmpl_wr = S_NONE
  & slot[0].phase = P_FREE & slot[1].phase = P_FREE & !quiesce
==>
  for t: tx_t do
    assert host_seen[t] "transmission never completed";
  end;
end;

startstate
  undefine host_ndi;
  undefine host_flush;
  undefine desc_ring;
  undefine cmpl_ring;
  undefine cmpl_q;
  host_next := 0;
  host_seen := empty_set();
  host_srst_seen := false;
  desc_prod := 0;
  cmpl_cons := 0;
  desc_cons := 0;
  desc_rd_out := false;
  cmpl_prod := 0;
  cmpl_q_count := 0;
  cmpl_wr := S_NONE;
  quiesce := false;
  srst_left := SRST_BUDGET;
  clear_slot(0);
  clear_slot(1);
  undefine ar_q; ar_q.count := 0;
  undefine r_q; r_q.count := 0;
  undefine aw_q; aw_q.count := 0;
  undefine b_q; b_q.count := 0;
  mem_state := H_EMPTY;
  mem_ndi := false;
  mem_data := empty_set();
  for k: part_t do mem_map[k] := empty_set(); end;
  hdr_data := empty_set();
  err_left := ERR_BUDGET;
  tx_ok := empty_set();
end;

-- Invariants

invariant "valid header vouches for the stored data and maps"
  mem_state = H_VALID
  -> (forall t: tx_t do
        mem_data[t] = hdr_data[t]
        & (forall k: part_t do mem_map[k][t] = hdr_data[t] endforall)
      endforall);

invariant "one owner per HARQ buffer"
  !(slot[0].phase = P_RUN & slot[1].phase = P_RUN)
  & !(slot[0].phase = P_HDR & slot[1].phase = P_RUN)
  & !(slot[0].phase = P_RUN & slot[1].phase = P_HDR)
  & !(slot[0].phase = P_HDR & slot[1].phase = P_HDR);

invariant "no data write before the updating header is acknowledged"
  forall s: slot_t do
    (slot[s].phase = P_RUN & slot[s].wr != S_NONE) -> slot[s].upd = S_OK
  endforall;

invariant "no map write before every data write is acknowledged"
  forall s: slot_t do
    (slot[s].phase = P_RUN & (exists k: part_t do slot[s].map[k] != S_NONE endexists))
    -> slot[s].wr = S_OK
  endforall;

invariant "no valid header write before every map write is acknowledged"
  forall s: slot_t do
    (slot[s].phase = P_RUN & slot[s].valid != S_NONE)
    -> (forall k: part_t do slot[s].map[k] = S_OK endforall)
  endforall;

invariant "done only after every write response"
  forall s: slot_t do
    slot[s].phase = P_DONE ->
      (forall i: qidx_t do
         (i < aw_q.count -> aw_q.entry[i].slot != s)
         & (i < b_q.count -> b_q.entry[i].slot != s)
       endforall)
  endforall;
