const
  NREQ: 3;
  QDEPTH: 2;
  NWDB: 2;
  NSTG: 2;
  FIFO_DEPTH: 6;

type
  ReqId: 1..NREQ;
  ReqRef: 0..NREQ;
  Seq: 0..NREQ;
  Val: 0..NREQ;
  AtomIdx: 0..1;
  CellIdx: 0..1;
  WdbIdx: scalarset(NWDB);
  StgIdx: scalarset(NSTG);
  Count: 0..FIFO_DEPTH;
  Mask: array [AtomIdx] of boolean;
  Cells: array [AtomIdx] of array [CellIdx] of Val;
  Strobes: array [AtomIdx] of array [CellIdx] of boolean;
  Word: array [CellIdx] of Val;

  Kind: enum { RD, WR };

  -- lifecycle of a request as the line sees it
  ReqState: enum {
    R_IDLE,
    R_PATH,
    R_FWD,
    R_QUEUED,
    R_STARTED,
    R_ISSUED,
    R_DONE
  };

  StageState: enum { S_IDLE, S_LOADING, S_SENDING };

  Request: record
    kind: Kind;
    state: ReqState;
    seq: Seq;
    atoms: Mask;
    strobes: Strobes;
    wdb: WdbIdx;
    pred: ReqRef;
    issued: Mask;
    staged: boolean;
    stage: StgIdx;
    expect: Cells;
    data: Cells;
    back: Mask;
  end;

  WdbSlot: record
    used: boolean;
    released: boolean;
    forwards: 0..NREQ;
    data: Cells;
    strobes: Strobes;
  end;

  Stage: record
    state: StageState;
    owner: ReqId;
    wdb_done: boolean;
    merge: Mask;
    rmw_issued: Mask;
    rmw_back: Mask;
    data: Cells;
  end;

  Tag: record
    rmw: boolean;
    id: ReqId;
    atom: AtomIdx;
  end;

  ReadBeat: record
    tag: Tag;
    word: Word;
  end;

  IdFifo: record
    count: Count;
    entry: array [0..FIFO_DEPTH - 1] of ReqId;
  end;

  BeatFifo: record
    count: Count;
    entry: array [0..FIFO_DEPTH - 1] of ReadBeat;
  end;

  StgFifo: record
    count: Count;
    entry: array [0..FIFO_DEPTH - 1] of StgIdx;
  end;

  WdbFifo: record
    count: Count;
    entry: array [0..FIFO_DEPTH - 1] of WdbIdx;
  end;

  Forward: record
    used: boolean;
    copied: boolean;
    rob: ReqId;
    wdb: WdbIdx;
    data: Cells;
  end;

var
  ecc: boolean;
  next_id: 1..NREQ + 1;
  next_seq: Seq;
  req: array [ReqId] of Request;
  rd_path: IdFifo;
  wr_path: IdFifo;
  line_ref: Cells;
  dram: Cells;
  busy: ReqRef;
  wdb: array [WdbIdx] of WdbSlot;
  stg: array [StgIdx] of Stage;
  capture: BeatFifo;
  wdb_read: StgFifo;
  release: WdbFifo;
  lines: IdFifo;
  fwd_buf: Forward;

-- fifo helpers

procedure push_id(var f: IdFifo; x: ReqId);
begin
  assert f.count < FIFO_DEPTH "id fifo overflow";
  f.entry[f.count] := x;
  f.count := f.count + 1;
end;

procedure pop_id(var f: IdFifo);
begin
  for i: 0..FIFO_DEPTH - 2 do
    if i + 1 < f.count then
      f.entry[i] := f.entry[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.entry[f.count];
end;

procedure push_beat(var f: BeatFifo; x: ReadBeat);
begin
  assert f.count < FIFO_DEPTH "capture fifo overflow";
  f.entry[f.count] := x;
  f.count := f.count + 1;
end;

procedure pop_beat(var f: BeatFifo);
begin
  for i: 0..FIFO_DEPTH - 2 do
    if i + 1 < f.count then
      f.entry[i] := f.entry[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.entry[f.count];
end;

procedure push_stg(var f: StgFifo; x: StgIdx);
begin
  assert f.count < FIFO_DEPTH "wdb read fifo overflow";
  f.entry[f.count] := x;
  f.count := f.count + 1;
end;

procedure pop_stg(var f: StgFifo);
begin
  for i: 0..FIFO_DEPTH - 2 do
    if i + 1 < f.count then
      f.entry[i] := f.entry[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.entry[f.count];
end;

procedure push_wdb(var f: WdbFifo; x: WdbIdx);
begin
  assert f.count < FIFO_DEPTH "release fifo overflow";
  f.entry[f.count] := x;
  f.count := f.count + 1;
end;

procedure pop_wdb(var f: WdbFifo);
begin
  for i: 0..FIFO_DEPTH - 2 do
    if i + 1 < f.count then
      f.entry[i] := f.entry[i + 1];
    endif;
  endfor;
  f.count := f.count - 1;
  undefine f.entry[f.count];
end;

-- queries

function pending(i: ReqId): boolean;
begin
  return req[i].state = R_QUEUED | req[i].state = R_STARTED;
end;

function pred_done(i: ReqId): boolean;
begin
  return req[i].pred = 0 | req[req[i].pred].state = R_ISSUED | req[req[i].pred].state = R_DONE;
end;

function youngest_pending(): ReqRef;
var
  best: ReqRef;
begin
  best := 0;
  for j: ReqId do
    if pending(j) then
      if best = 0 then
        best := j;
      elsif req[j].seq > req[best].seq then
        best := j;
      endif;
    endif;
  endfor;
  return best;
end;

function queued(k: Kind): 0..NREQ;
var
  n: 0..NREQ;
begin
  n := 0;
  for j: ReqId do
    if pending(j) & req[j].kind = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function atom_full(s: Strobes; a: AtomIdx): boolean;
begin
  return s[a][0] & s[a][1];
end;

function covers(w: ReqId; r: ReqId): boolean;
begin
  for a: AtomIdx do
    if req[r].atoms[a] & !atom_full(req[w].strobes, a) then
      return false;
    endif;
  endfor;
  return true;
end;

function last_atom(m: Mask; issued: Mask; a: AtomIdx): boolean;
begin
  for b: AtomIdx do
    if m[b] & !issued[b] & b != a then
      return false;
    endif;
  endfor;
  return true;
end;

function first_atom(m: Mask; issued: Mask): AtomIdx;
begin
  if m[0] & !issued[0] then
    return 0;
  endif;
  return 1;
end;

function stage_ready(k: StgIdx): boolean;
begin
  if stg[k].state != S_LOADING | !stg[k].wdb_done then
    return false;
  endif;
  for a: AtomIdx do
    if stg[k].merge[a] & !stg[k].rmw_back[a] then
      return false;
    endif;
  endfor;
  return true;
end;

function fwd_ready(): boolean;
begin
  return !fwd_buf.used;
end;

procedure check_line(i: ReqId; d: Cells);
begin
  for a: AtomIdx do
    if req[i].atoms[a] then
      for c: CellIdx do
        assert d[a][c] = req[i].expect[a][c] "read returned data other than its predecessor's";
      endfor;
    endif;
  endfor;
end;

procedure retire(i: ReqId);
begin
  req[i].state := R_DONE;
  req[i].kind := RD;
  req[i].staged := false;
  undefine req[i].seq;
  undefine req[i].atoms;
  undefine req[i].strobes;
  undefine req[i].wdb;
  undefine req[i].pred;
  undefine req[i].issued;
  undefine req[i].stage;
  undefine req[i].expect;
  undefine req[i].data;
  undefine req[i].back;
end;

procedure free_wdb(s: WdbIdx);
begin
  wdb[s].used := false;
  wdb[s].released := false;
  wdb[s].forwards := 0;
  undefine wdb[s].data;
  undefine wdb[s].strobes;
end;

-- front end accepts in AXI order

ruleset r0: boolean; r1: boolean do
  rule "front end accepts a read"
    next_id <= NREQ & (r0 | r1)
  ==>
  begin
    alias q: req[next_id] do
      q.kind := RD;
      q.state := R_PATH;
      q.atoms[0] := r0;
      q.atoms[1] := r1;
      q.issued[0] := false;
      q.issued[1] := false;
      q.back[0] := false;
      q.back[1] := false;
      q.staged := false;
    endalias;
    push_id(rd_path, next_id);
    next_id := next_id + 1;
  end;
endruleset;

ruleset s00: boolean; s01: boolean; s10: boolean; s11: boolean; slot: WdbIdx do
  rule "front end accepts a write"
    next_id <= NREQ & (s00 | s01 | s10 | s11) & !wdb[slot].used
  ==>
  begin
    alias q: req[next_id] do
      q.kind := WR;
      q.state := R_PATH;
      q.strobes[0][0] := s00;
      q.strobes[0][1] := s01;
      q.strobes[1][0] := s10;
      q.strobes[1][1] := s11;
      q.atoms[0] := s00 | s01;
      q.atoms[1] := s10 | s11;
      q.issued[0] := false;
      q.issued[1] := false;
      q.wdb := slot;
      q.staged := false;
      wdb[slot].used := true;
      wdb[slot].released := false;
      wdb[slot].forwards := 0;
      wdb[slot].strobes := q.strobes;
      for a: AtomIdx do
        for c: CellIdx do
          if q.strobes[a][c] then
            wdb[slot].data[a][c] := next_id;
          else
            wdb[slot].data[a][c] := 0;
          endif;
        endfor;
      endfor;
    endalias;
    push_id(wr_path, next_id);
    next_id := next_id + 1;
  end;
endruleset;

-- scheduler insertion with the chain link and the forwarding decision

rule "scheduler inserts a read"
  rd_path.count > 0 & queued(RD) < QDEPTH
==>
var
  i: ReqId;
  p: ReqRef;
begin
  i := rd_path.entry[0];
  pop_id(rd_path);
  p := youngest_pending();
  req[i].pred := p;
  req[i].seq := next_seq;
  next_seq := next_seq + 1;
  for a: AtomIdx do
    if req[i].atoms[a] then
      req[i].expect[a] := line_ref[a];
    endif;
  endfor;
  -- the front end marks the WDB slot in the cycle of the forward, because the
  -- release of that slot may otherwise overtake the forward
  if p != 0 & req[p].kind = WR & covers(p, i) & fwd_ready() then
    req[i].state := R_FWD;
    fwd_buf.used := true;
    fwd_buf.copied := false;
    fwd_buf.rob := i;
    fwd_buf.wdb := req[p].wdb;
    wdb[req[p].wdb].forwards := wdb[req[p].wdb].forwards + 1;
  else
    req[i].state := R_QUEUED;
  endif;
end;

rule "scheduler inserts a write"
  wr_path.count > 0 & queued(WR) < QDEPTH
==>
var
  i: ReqId;
begin
  i := wr_path.entry[0];
  pop_id(wr_path);
  req[i].pred := youngest_pending();
  req[i].seq := next_seq;
  next_seq := next_seq + 1;
  req[i].state := R_QUEUED;
  for a: AtomIdx do
    for c: CellIdx do
      if req[i].strobes[a][c] then
        line_ref[a][c] := i;
      endif;
    endfor;
  endfor;
end;

-- write staging

ruleset i: ReqId; k: StgIdx do
  rule "scheduler loads a staging register"
    req[i].kind = WR & req[i].state = R_QUEUED & !req[i].staged & pred_done(i) &
    stg[k].state = S_IDLE
  ==>
  begin
    req[i].staged := true;
    req[i].stage := k;
    stg[k].state := S_LOADING;
    stg[k].owner := i;
    stg[k].wdb_done := false;
    for a: AtomIdx do
      stg[k].merge[a] := ecc & req[i].atoms[a] & !atom_full(req[i].strobes, a);
      stg[k].rmw_issued[a] := false;
      stg[k].rmw_back[a] := false;
      for c: CellIdx do
        stg[k].data[a][c] := 0;
      endfor;
    endfor;
    push_stg(wdb_read, k);
  end;
endruleset;

rule "front end answers a WDB read"
  wdb_read.count > 0
==>
var
  k: StgIdx;
  s: WdbIdx;
begin
  k := wdb_read.entry[0];
  pop_stg(wdb_read);
  assert stg[k].state = S_LOADING & !stg[k].wdb_done "WDB data for a stage that did not ask";
  s := req[stg[k].owner].wdb;
  assert wdb[s].used "WDB read of a free slot";
  for a: AtomIdx do
    for c: CellIdx do
      if wdb[s].strobes[a][c] then
        stg[k].data[a][c] := wdb[s].data[a][c];
      endif;
    endfor;
  endfor;
  stg[k].wdb_done := true;
end;

-- the device acts in issue order because the timing rules keep every read
-- behind the data of earlier writes

ruleset i: ReqId; a: AtomIdx do
  rule "scheduler issues an RMW read"
    req[i].state = R_QUEUED & req[i].kind = WR & req[i].staged & busy = 0 &
    stg[req[i].stage].state = S_LOADING &
    stg[req[i].stage].merge[a] & !stg[req[i].stage].rmw_issued[a]
  ==>
  var
    beat: ReadBeat;
  begin
    stg[req[i].stage].rmw_issued[a] := true;
    beat.tag.rmw := true;
    beat.tag.id := i;
    beat.tag.atom := a;
    for c: CellIdx do
      beat.word[c] := dram[a][c];
    endfor;
    push_beat(capture, beat);
  end;
endruleset;

ruleset i: ReqId do
  rule "scheduler issues a read"
    req[i].kind = RD & pending(i) & pred_done(i) & (busy = 0 | busy = i)
  ==>
  var
    a: AtomIdx;
    beat: ReadBeat;
  begin
    a := first_atom(req[i].atoms, req[i].issued);
    beat.tag.rmw := false;
    beat.tag.id := i;
    beat.tag.atom := a;
    for c: CellIdx do
      beat.word[c] := dram[a][c];
    endfor;
    push_beat(capture, beat);
    if last_atom(req[i].atoms, req[i].issued, a) then
      req[i].state := R_ISSUED;
      busy := 0;
    else
      req[i].state := R_STARTED;
      busy := i;
    endif;
    req[i].issued[a] := true;
  end;

  rule "scheduler issues a write"
    req[i].kind = WR & pending(i) & req[i].staged & (busy = 0 | busy = i) &
    stage_ready(req[i].stage)
  ==>
  var
    a: AtomIdx;
  begin
    assert pred_done(i) "write issued before its predecessor";
    a := first_atom(req[i].atoms, req[i].issued);
    for c: CellIdx do
      if ecc | req[i].strobes[a][c] then
        dram[a][c] := stg[req[i].stage].data[a][c];
      endif;
    endfor;
    if last_atom(req[i].atoms, req[i].issued, a) then
      req[i].state := R_ISSUED;
      busy := 0;
      stg[req[i].stage].state := S_SENDING;
    else
      req[i].state := R_STARTED;
      busy := i;
    endif;
    req[i].issued[a] := true;
  end;
endruleset;

ruleset k: StgIdx do
  rule "command path sends the last write data"
    stg[k].state = S_SENDING
  ==>
  var
    i: ReqId;
  begin
    i := stg[k].owner;
    push_wdb(release, req[i].wdb);
    retire(i);
    stg[k].state := S_IDLE;
    undefine stg[k].owner;
    undefine stg[k].wdb_done;
    undefine stg[k].merge;
    undefine stg[k].rmw_issued;
    undefine stg[k].rmw_back;
    undefine stg[k].data;
  end;
endruleset;

-- read capture, matched by order

rule "command path captures an atom"
  capture.count > 0
==>
var
  beat: ReadBeat;
  k: StgIdx;
  done: boolean;
begin
  beat := capture.entry[0];
  pop_beat(capture);
  if beat.tag.rmw then
    assert req[beat.tag.id].kind = WR & req[beat.tag.id].staged "RMW data for a write without a stage";
    k := req[beat.tag.id].stage;
    assert stg[k].state = S_LOADING & stg[k].owner = beat.tag.id &
           stg[k].merge[beat.tag.atom] & !stg[k].rmw_back[beat.tag.atom]
           "RMW data that its stage does not expect";
    for c: CellIdx do
      if !req[beat.tag.id].strobes[beat.tag.atom][c] then
        stg[k].data[beat.tag.atom][c] := beat.word[c];
      endif;
    endfor;
    stg[k].rmw_back[beat.tag.atom] := true;
  else
    alias q: req[beat.tag.id] do
      assert q.kind = RD & (q.state = R_STARTED | q.state = R_ISSUED) &
             q.atoms[beat.tag.atom] & !q.back[beat.tag.atom]
             "read data that no read expects";
      for c: CellIdx do
        q.data[beat.tag.atom][c] := beat.word[c];
      endfor;
      q.back[beat.tag.atom] := true;
      done := true;
      for a: AtomIdx do
        if q.atoms[a] & !q.back[a] then
          done := false;
        endif;
      endfor;
      if done then
        push_id(lines, beat.tag.id);
      endif;
    endalias;
  endif;
end;

-- ROB, forward buffer and WDB release

rule "front end completes a read line"
  lines.count > 0
==>
var
  i: ReqId;
begin
  i := lines.entry[0];
  pop_id(lines);
  assert req[i].state = R_ISSUED "read line for a read that is not issued";
  check_line(i, req[i].data);
  retire(i);
end;

rule "front end copies a forwarded line"
  fwd_buf.used & !fwd_buf.copied
==>
begin
  assert wdb[fwd_buf.wdb].used "forward copy from a freed WDB slot";
  fwd_buf.data := wdb[fwd_buf.wdb].data;
  fwd_buf.copied := true;
  wdb[fwd_buf.wdb].forwards := wdb[fwd_buf.wdb].forwards - 1;
  if wdb[fwd_buf.wdb].released & wdb[fwd_buf.wdb].forwards = 0 then
    free_wdb(fwd_buf.wdb);
  endif;
end;

rule "front end completes a forwarded read"
  fwd_buf.used & fwd_buf.copied
==>
begin
  check_line(fwd_buf.rob, fwd_buf.data);
  retire(fwd_buf.rob);
  fwd_buf.used := false;
  undefine fwd_buf.copied;
  undefine fwd_buf.rob;
  undefine fwd_buf.wdb;
  undefine fwd_buf.data;
end;

rule "front end releases a WDB slot"
  release.count > 0
==>
var
  s: WdbIdx;
begin
  s := release.entry[0];
  pop_wdb(release);
  assert wdb[s].used & !wdb[s].released "release of a WDB slot that is not held";
  wdb[s].released := true;
  if wdb[s].forwards = 0 then
    free_wdb(s);
  endif;
end;

-- end of a run

rule "all requests complete"
  next_id = NREQ + 1 & forall j: ReqId do req[j].state = R_DONE endforall &
  forall s: WdbIdx do !wdb[s].used endforall
==>
begin
end;

ruleset mode: boolean do
  startstate "reset"
  begin
    ecc := mode;
    next_id := 1;
    next_seq := 0;
    busy := 0;
    for j: ReqId do
      req[j].state := R_IDLE;
      req[j].kind := RD;
      undefine req[j].seq;
      undefine req[j].atoms;
      undefine req[j].strobes;
      undefine req[j].wdb;
      undefine req[j].pred;
      undefine req[j].issued;
      req[j].staged := false;
      undefine req[j].stage;
      undefine req[j].expect;
      undefine req[j].data;
      undefine req[j].back;
    endfor;
    for a: AtomIdx do
      for c: CellIdx do
        line_ref[a][c] := 0;
        dram[a][c] := 0;
      endfor;
    endfor;
    for s: WdbIdx do
      wdb[s].used := false;
      wdb[s].released := false;
      wdb[s].forwards := 0;
      undefine wdb[s].data;
      undefine wdb[s].strobes;
    endfor;
    for k: StgIdx do
      stg[k].state := S_IDLE;
      undefine stg[k].owner;
      undefine stg[k].wdb_done;
      undefine stg[k].merge;
      undefine stg[k].rmw_issued;
      undefine stg[k].rmw_back;
      undefine stg[k].data;
    endfor;
    rd_path.count := 0;
    undefine rd_path.entry;
    wr_path.count := 0;
    undefine wr_path.entry;
    capture.count := 0;
    undefine capture.entry;
    wdb_read.count := 0;
    undefine wdb_read.entry;
    release.count := 0;
    undefine release.entry;
    lines.count := 0;
    undefine lines.entry;
    fwd_buf.used := false;
    undefine fwd_buf.copied;
    undefine fwd_buf.rob;
    undefine fwd_buf.wdb;
    undefine fwd_buf.data;
  end;
endruleset;

invariant "one line issues at a time"
  busy = 0 | req[busy].state = R_STARTED;

invariant "chain links only to older requests"
  forall j: ReqId do
    !pending(j) | req[j].pred = 0 | !pending(req[j].pred) |
    req[req[j].pred].seq < req[j].seq
  endforall;
