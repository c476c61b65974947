-- HARQ read-combine-write pipeline, cycle level

const
  NBLK: 2;           -- code blocks of the transport block
  NCOL: 3;           -- CB columns per block, one beat each
  MAXB: 2;           -- beats per burst, and their address alignment
  RDB: 3;            -- read data buffer, beats
  RD_MAX: 2;         -- outstanding read bursts
  WB: 3;             -- write buffer, beats
  WR_MAX: 2;         -- outstanding write bursts
  RECQ: 2;           -- completed-burst records, fewer than the buffer's beats
  AWQ: 2;            -- closed bursts waiting for AW
  ERR_BUDGET: 1;
  NADDR: 8;          -- beat addresses of the soft data
  MAP_BEATS: 3;      -- header beats 1 to MAP_BEATS hold the maps, two bursts at either alignment

type
  blk_t: 0..NBLK-1;
  blkn_t: 0..NBLK;
  col_t: 0..NCOL-1;
  coln_t: 0..NCOL;
  addr_t: 0..NADDR-1;
  len_t: 1..MAXB;
  beat_t: 0..MAXB;
  step_t: enum { S_NONE, S_OUT, S_OK, S_ERR };
  map_beat_t: 1..MAP_BEATS;
  map_next_t: 1..MAP_BEATS+1;
  kind_t: enum { K_HDR, K_DATA, K_UPD, K_MAP, K_VALID };
  map_t: array [blk_t] of array [col_t] of boolean;

  burst_t: record
    kind: kind_t;
    addr: addr_t;
    len: len_t;
    got: beat_t;
  end;

  rec_t: record
    n: len_t;
    err: boolean;
  end;

var
  -- transmission under test
  base: 0..MAXB-1;
  stored: map_t;
  rx: map_t;

  -- header and write control
  hdr: step_t;
  upd: step_t;
  map_next: map_next_t;  -- next map beat to issue
  map_out: 0..WR_MAX;    -- map bursts without a response
  map_err: boolean;
  valid: step_t;
  wr_err: boolean;
  pending: 0..NBLK * NCOL;
  quiesce: boolean;
  finished: boolean;
  parked: boolean;       -- toggles after the run so that the end is no deadlock
  err_left: 0..ERR_BUDGET;

  -- read engine and its burst tables
  rd_blk: blkn_t;
  rd_col: coln_t;
  credit: 0..RDB;
  rd_out: 0..RD_MAX;
  ar_q: array [0..RD_MAX-1] of burst_t;
  ar_n: 0..RD_MAX;
  r_beat: beat_t;
  rdb: array [0..RDB-1] of addr_t;
  rdb_n: 0..RDB;
  rec_q: array [0..RECQ-1] of rec_t;
  rec_n: 0..RECQ;
  rec_used: beat_t;

  -- combine
  c_blk: blkn_t;
  c_col: coln_t;

  -- write builder, buffer and tables
  open: boolean;
  open_addr: addr_t;
  open_len: beat_t;
  wb: array [0..WB-1] of addr_t;
  wb_n: 0..WB;
  aw_q: array [0..AWQ-1] of burst_t;
  aw_n: 0..AWQ;
  w_q: array [0..WR_MAX-1] of burst_t;
  w_n: 0..WR_MAX;
  wr_out: 0..WR_MAX;
  mem_q: array [0..WR_MAX-1] of burst_t;
  mem_n: 0..WR_MAX;
  written: array [addr_t] of 0..2;
  map_written: array [map_beat_t] of 0..2;

function col_addr(b: blk_t; c: col_t): addr_t;
begin
  return base + b * NCOL + c;
end;

function drained(b: blk_t; c: col_t): boolean;
begin
  return c = 0 | rx[b][c];
end;

function shown(b: blk_t; c: col_t): boolean;
begin
  return drained(b, c) | stored[b][c];
end;

-- Bursts end at MAXB-aligned addresses, so none crosses a page
function ends_burst(a: addr_t): boolean;
begin
  return (a + 1) % MAXB = 0;
end;

function all_combined(): boolean;
begin
  return c_blk = NBLK;
end;

-- Every data write answered OKAY, so the maps may go out
function data_acked(): boolean;
begin
  return all_combined() & !open & aw_n = 0 & pending = 0 & upd = S_OK & !wr_err;
end;

-- Every map burst answered OKAY, so beat 0 may turn VALID
function maps_acked(): boolean;
begin
  return data_acked() & map_next > MAP_BEATS & map_out = 0 & !map_err;
end;

function axi_idle(): boolean;
begin
  return ar_n = 0 & rd_out = 0 & wr_out = 0 & w_n = 0 & mem_n = 0;
end;

-- One clock cycle; the environment picks memory and neighbour timing

ruleset r_go: boolean; r_fail: boolean; b_go: boolean; b_fail: boolean;
        drain_valid: boolean; ch_ready: boolean do
rule "cycle"
  !finished & (r_fail -> (r_go & err_left > 0)) & (b_fail -> (b_go & err_left > 0))
  & !(r_fail & b_fail)
==>
  var r_pop: boolean;          -- combine takes a stored beat
  var fire: boolean;
  var need_new: boolean;
  var need_st: boolean;
  var need_wr: boolean;
  var c: col_t;
  var a: addr_t;
  var close: boolean;
  var len: len_t;
  var found: boolean;
  var grant: boolean;
  var head: burst_t;
  var i: 0..NADDR;
begin
  ---------------------------------------------------------------- memory R
  if r_go & ar_n > 0 then
    head := ar_q[0];
    if head.kind = K_HDR then
      assert hdr = S_OUT "header data without a header read";
      hdr := r_fail ? S_ERR : S_OK;
      r_beat := 0;
      for k: 0..RD_MAX-2 do if k + 1 < ar_n then ar_q[k] := ar_q[k + 1]; else undefine ar_q[k]; end; end;
      undefine ar_q[RD_MAX - 1];
      ar_n := ar_n - 1;
      rd_out := rd_out - 1;
    else
      assert rdb_n < RDB "read data buffer overflow";
      assert r_beat + 1 < head.len | rec_n < RECQ "burst record table overflow";
      rdb[rdb_n] := head.addr + r_beat;
      rdb_n := rdb_n + 1;
      if r_beat + 1 = head.len then
        rec_q[rec_n].n := head.len;
        rec_q[rec_n].err := r_fail;
        rec_n := rec_n + 1;
        r_beat := 0;
        for k: 0..RD_MAX-2 do if k + 1 < ar_n then ar_q[k] := ar_q[k + 1]; else undefine ar_q[k]; end; end;
        undefine ar_q[RD_MAX - 1];
        ar_n := ar_n - 1;
        rd_out := rd_out - 1;
      else
        r_beat := r_beat + 1;
      end;
    end;
    if r_fail then err_left := err_left - 1; end;
  end;

  ---------------------------------------------------------------- memory B
  if b_go & mem_n > 0 then
    if mem_q[0].got = mem_q[0].len then
      switch mem_q[0].kind
      case K_UPD:
        assert upd = S_OUT "unexpected header response";
        upd := b_fail ? S_ERR : S_OK;
      case K_MAP:
        assert map_out > 0 "unexpected map response";
        map_out := map_out - 1;
        if b_fail then map_err := true; end;
      case K_VALID:
        assert valid = S_OUT "unexpected header response";
        valid := b_fail ? S_ERR : S_OK;
      case K_DATA:
        assert pending > 0 "unexpected data response";
        pending := pending - 1;
        if b_fail then wr_err := true; end;
      else
        error "bad burst kind";
      endswitch;
      if b_fail then err_left := err_left - 1; end;
      for k: 0..WR_MAX-2 do if k + 1 < mem_n then mem_q[k] := mem_q[k + 1]; else undefine mem_q[k]; end; end;
      undefine mem_q[WR_MAX - 1];
      mem_n := mem_n - 1;
      wr_out := wr_out - 1;
    end;
  end;

  ---------------------------------------------------------------- W channel
  if w_n > 0 then
    assert mem_n > 0 "write data ahead of its address";
    i := NADDR;
    for k: 0..WR_MAX-1 do
      if i = NADDR & k < mem_n then
        if mem_q[k].got < mem_q[k].len then i := k; end;
      end;
    end;
    assert i < NADDR "write data without an open burst";
    if w_q[0].kind = K_DATA then
      assert wb_n > 0 "write buffer underrun";
      assert wb[0] = mem_q[i].addr + mem_q[i].got "write data out of order";
      written[wb[0]] := written[wb[0]] + 1;
      for k: 0..WB-2 do if k + 1 < wb_n then wb[k] := wb[k + 1]; else undefine wb[k]; end; end;
      undefine wb[WB - 1];
      wb_n := wb_n - 1;
    elsif w_q[0].kind = K_MAP then
      map_written[mem_q[i].addr + mem_q[i].got - base] :=
        map_written[mem_q[i].addr + mem_q[i].got - base] + 1;
    end;
    mem_q[i].got := mem_q[i].got + 1;
    w_q[0].got := w_q[0].got + 1;
    if w_q[0].got = w_q[0].len then
      for k: 0..WR_MAX-2 do if k + 1 < w_n then w_q[k] := w_q[k + 1]; else undefine w_q[k]; end; end;
      undefine w_q[WR_MAX - 1];
      w_n := w_n - 1;
    end;
  end;

  ---------------------------------------------------------------- combine
  r_pop := false;
  fire := false;
  if c_blk < NBLK then
    found := false;
    for k: col_t do
      if !found & k >= c_col then
        if shown(c_blk, k) then
          found := true;
          c := k;
        end;
      end;
    end;
    if !found then
      c_blk := c_blk + 1;
      c_col := 0;
    else
      a := col_addr(c_blk, c);
      need_new := drained(c_blk, c);
      need_st := stored[c_blk][c];
      need_wr := rx[c_blk][c];
      close := need_wr & (ends_burst(a)
                          | c = NCOL - 1 | !rx[c_blk][(c + 1) % NCOL]);
      fire := (!need_new | drain_valid) & ch_ready
              & (!need_st | rec_n > 0)
              & (!need_wr | (wb_n < WB & (!close | aw_n < AWQ)));
      if fire then
        if need_st then
          if !rec_q[0].err then
            assert rdb[0] = a "stored data of another column";
          end;
          for k: 0..RDB-2 do if k + 1 < rdb_n then rdb[k] := rdb[k + 1]; else undefine rdb[k]; end; end;
          undefine rdb[RDB - 1];
          rdb_n := rdb_n - 1;
          r_pop := true;
          rec_used := rec_used + 1;
          if rec_used = rec_q[0].n then
            for k: 0..RECQ-2 do if k + 1 < rec_n then rec_q[k] := rec_q[k + 1]; else undefine rec_q[k]; end; end;
            undefine rec_q[RECQ - 1];
            rec_n := rec_n - 1;
            rec_used := 0;
          end;
        end;
        if need_wr then
          if !open then
            open := true;
            open_addr := a;
            open_len := 0;
          end;
          assert open_addr + open_len = a "write burst not contiguous";
          wb[wb_n] := a;
          wb_n := wb_n + 1;
          open_len := open_len + 1;
          if close then
            aw_q[aw_n].kind := K_DATA;
            aw_q[aw_n].addr := open_addr;
            aw_q[aw_n].len := open_len;
            aw_q[aw_n].got := 0;
            aw_n := aw_n + 1;
            pending := pending + 1;
            open := false;
            undefine open_addr;
            open_len := 0;
          end;
        end;
        c_col := c + 1;
      end;
    end;
  end;

  ---------------------------------------------------------------- AW grant
  grant := false;
  if !quiesce & wr_out < WR_MAX & w_n < WR_MAX then
    if (hdr = S_OK | hdr = S_ERR) & upd = S_NONE then
      head.kind := K_UPD;
      head.addr := 0;
      head.len := 1;
      grant := true;
      upd := S_OUT;
    elsif data_acked() & map_next <= MAP_BEATS then
      -- The soft data starts 40 beats after the header, so both share the burst grid
      head.kind := K_MAP;
      head.addr := base + map_next;
      len := 1;
      for k: 1..MAXB-1 do
        if len = k & map_next + k <= MAP_BEATS then
          if !ends_burst(base + map_next + k - 1) then
            len := len + 1;
          end;
        end;
      end;
      head.len := len;
      grant := true;
      map_next := map_next + len;
      map_out := map_out + 1;
    elsif maps_acked() & valid = S_NONE then
      head.kind := K_VALID;
      head.addr := 0;
      head.len := 1;
      grant := true;
      valid := S_OUT;
    elsif aw_n > 0 & upd = S_OK then
      head := aw_q[0];
      grant := true;
      for k: 0..AWQ-2 do if k + 1 < aw_n then aw_q[k] := aw_q[k + 1]; else undefine aw_q[k]; end; end;
      undefine aw_q[AWQ - 1];
      aw_n := aw_n - 1;
    end;
    if grant then
      head.got := 0;
      mem_q[mem_n] := head;
      mem_n := mem_n + 1;
      w_q[w_n] := head;
      w_n := w_n + 1;
      wr_out := wr_out + 1;
    end;
  end;

  -- Drop the buffered bursts of a transport block whose updating header failed
  if !grant & aw_n > 0 & upd = S_ERR then
    assert wb_n >= aw_q[0].len "dropped burst not buffered";
    for n: 1..MAXB do
      if n <= aw_q[0].len then
        for k: 0..WB-2 do if k + 1 < wb_n then wb[k] := wb[k + 1]; else undefine wb[k]; end; end;
        undefine wb[WB - 1];
        wb_n := wb_n - 1;
      end;
    end;
    pending := pending - 1;
    for k: 0..AWQ-2 do if k + 1 < aw_n then aw_q[k] := aw_q[k + 1]; else undefine aw_q[k]; end; end;
    undefine aw_q[AWQ - 1];
    aw_n := aw_n - 1;
  end;

  ---------------------------------------------------------------- read engine
  if !quiesce & rd_out < RD_MAX then
    if hdr = S_NONE then
      ar_q[ar_n].kind := K_HDR;
      ar_q[ar_n].addr := 0;
      ar_q[ar_n].len := 1;
      ar_q[ar_n].got := 0;
      ar_n := ar_n + 1;
      rd_out := rd_out + 1;
      hdr := S_OUT;
    elsif hdr = S_OK & rd_blk < NBLK then
      found := false;
      for k: col_t do
        if !found & k >= rd_col then
          if stored[rd_blk][k] then
            found := true;
            c := k;
          end;
        end;
      end;
      if !found then
        rd_blk := rd_blk + 1;
        rd_col := 0;
      else
        a := col_addr(rd_blk, c);
        len := 1;
        for k: 1..MAXB-1 do
          if len = k & c + k < NCOL then
            if stored[rd_blk][c + k] & !ends_burst(a + k - 1) then
              len := len + 1;
            end;
          end;
        end;
        -- a burst holds a record from its issue until its data is consumed
        if credit >= len & rd_out + rec_n < RECQ then
          credit := credit - len;
          ar_q[ar_n].kind := K_DATA;
          ar_q[ar_n].addr := a;
          ar_q[ar_n].len := len;
          ar_q[ar_n].got := 0;
          ar_n := ar_n + 1;
          rd_out := rd_out + 1;
          rd_col := c + len;
        end;
      end;
    end;
  end;

  -- A header read error flushes the stored data
  if hdr = S_ERR & rd_blk < NBLK then
    for b: blk_t do
      for k: col_t do
        if b >= rd_blk then stored[b][k] := false; end;
      end;
    end;
    rd_blk := NBLK;
  end;

  -- Return the credit of a popped beat at the end of the cycle
  if r_pop then
    credit := credit + 1;
  end;
end;
end;

-- Soft reset arrives at any time

rule "quiesce"
  !quiesce & !finished
==>
  quiesce := true;
end;

rule "end of run"
  !finished
  & ((quiesce & axi_idle())
     | (all_combined() & axi_idle() & aw_n = 0 & pending = 0
        & (valid = S_OK | valid = S_ERR | upd = S_ERR | wr_err
           | (map_next > MAP_BEATS & map_out = 0 & map_err))))
==>
  if !quiesce then
    for j: map_beat_t do
      if upd = S_OK & !wr_err then
        assert map_written[j] = 1 "map beat not written once";
      else
        assert map_written[j] = 0 "map beat written after an error";
      end;
    end;
    assert (valid != S_NONE) = (upd = S_OK & !wr_err & !map_err)
      "valid header write made or missed";
    for b: blk_t do
      for k: col_t do
        if rx[b][k] & upd = S_OK then
          assert written[col_addr(b, k)] = 1 "received column not written once";
        end;
        if !rx[b][k] then
          assert written[col_addr(b, k)] = 0 "column written without data";
        end;
      end;
    end;
    assert rdb_n = 0 & rec_n = 0 & wb_n = 0 "data left in a buffer";
    assert credit = RDB "read credit lost";
  end;
  finished := true;
end;

rule "idle after the run"
  finished
==>
  parked := !parked;
end;

ruleset b0: 0..MAXB-1 do
ruleset s00: boolean; s01: boolean; s02: boolean; s10: boolean; s11: boolean; s12: boolean do
ruleset x01: boolean; x02: boolean; x11: boolean; x12: boolean do
startstate
  base := b0;
  stored[0][0] := s00; stored[0][1] := s01; stored[0][2] := s02;
  stored[1][0] := s10; stored[1][1] := s11; stored[1][2] := s12;
  rx[0][0] := true; rx[0][1] := x01; rx[0][2] := x02;
  rx[1][0] := false; rx[1][1] := x11; rx[1][2] := x12;
  hdr := S_NONE;
  upd := S_NONE;
  map_next := 1;
  map_out := 0;
  map_err := false;
  valid := S_NONE;
  wr_err := false;
  pending := 0;
  quiesce := false;
  finished := false;
  parked := false;
  err_left := ERR_BUDGET;
  rd_blk := 0;
  rd_col := 0;
  credit := RDB;
  rd_out := 0;
  undefine ar_q;
  ar_n := 0;
  r_beat := 0;
  undefine rdb;
  rdb_n := 0;
  undefine rec_q;
  rec_n := 0;
  rec_used := 0;
  c_blk := 0;
  c_col := 0;
  open := false;
  undefine open_addr;
  open_len := 0;
  undefine wb;
  wb_n := 0;
  undefine aw_q;
  aw_n := 0;
  undefine w_q;
  w_n := 0;
  wr_out := 0;
  undefine mem_q;
  mem_n := 0;
  for a: addr_t do written[a] := 0; end;
  for j: map_beat_t do map_written[j] := 0; end;
end;
end;
end;
end;

invariant "read credit covers the buffer"
  credit + rdb_n <= RDB;

invariant "at most RD_MAX reads and WR_MAX writes"
  rd_out <= RD_MAX & wr_out <= WR_MAX;

invariant "no data write before the updating header is acknowledged"
  forall k: 0..WR_MAX-1 do
    (k < mem_n -> (mem_q[k].kind = K_DATA -> upd = S_OK))
  endforall;

invariant "no map write before every data write is acknowledged"
  forall k: 0..WR_MAX-1 do
    (k < mem_n -> (mem_q[k].kind = K_MAP -> (pending = 0 & upd = S_OK & !wr_err)))
  endforall;

invariant "no valid header write before every map write is acknowledged"
  forall k: 0..WR_MAX-1 do
    (k < mem_n -> (mem_q[k].kind = K_VALID
                   -> (map_next > MAP_BEATS & map_out = 0 & !map_err & !wr_err)))
  endforall;

invariant "every granted burst is buffered"
  wb_n >= 0;
