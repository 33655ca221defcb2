const
  NREQ: 4;
  NENTRY: 4;
  QDEPTH: 2;
  NLINE: 2;

  -- rules the pipeline needs, each of which can be turned off to show its
  -- counterexample
  SAME_CYCLE_WAKE: true;
  PAIR_LINK: true;
  BYPASS_NEEDS_NO_PRED: true;

type
  ReqId: 1..NREQ;
  Entry: 0..NENTRY - 1;
  EntryRef: 0..NENTRY;
  Line: 0..NLINE - 1;
  Atoms: 1..2;
  Kind: enum { RD, WR };
  Arrival: enum { A_NONE, A_READ, A_WRITE, A_BOTH };

  Slot: record
    valid: boolean;
    kind: Kind;
    id: ReqId;
    line: Line;
    atoms: Atoms;
    issued: 0..2;
    pred: EntryRef;
    wait: boolean;
    staged: boolean;
  end;

  Candidate: record
    valid: boolean;
    entry: Entry;
  end;

var
  next_id: 1..NREQ + 1;
  done: array [ReqId] of boolean;
  slot: array [Entry] of Slot;
  ready: array [Entry] of boolean;
  issued_last: array [Entry] of boolean;
  cand: Candidate;

function count_kind(k: Kind): 0..NENTRY;
var
  n: 0..NENTRY;
begin
  n := 0;
  for e: Entry do
    if slot[e].valid & slot[e].kind = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_entry(skip: EntryRef): EntryRef;
begin
  for e: Entry do
    if !slot[e].valid & e != skip then
      return e;
    endif;
  endfor;
  return NENTRY;
end;

-- CAM compare against both queues, youngest entry of the line
function youngest(l: Line): EntryRef;
var
  best: EntryRef;
begin
  best := NENTRY;
  for e: Entry do
    if slot[e].valid & slot[e].line = l then
      if best = NENTRY then
        best := e;
      elsif slot[e].id > slot[best].id then
        best := e;
      endif;
    endif;
  endfor;
  return best;
end;

function pickable(e: Entry): boolean;
begin
  return ready[e] & !(cand.valid & cand.entry = e) & !issued_last[e];
end;

function any_pickable(): boolean;
begin
  return exists e: Entry do pickable(e) endexists;
end;

procedure clear_slot(e: Entry);
begin
  slot[e].valid := false;
  undefine slot[e].kind;
  undefine slot[e].id;
  undefine slot[e].line;
  undefine slot[e].atoms;
  undefine slot[e].issued;
  undefine slot[e].pred;
  undefine slot[e].wait;
  undefine slot[e].staged;
end;

-- one clock cycle, every stage working from the state at its start

ruleset arrival: Arrival; line: Line; atoms_rd: Atoms; atoms_wr: Atoms;
        issue: boolean; pick: EntryRef; stage: EntryRef; fwd_ready: boolean do
  rule "cycle"
    -- inputs that cannot occur are excluded here
    (arrival = A_NONE -> (line = 0 & atoms_rd = 1 & atoms_wr = 1 & !fwd_ready)) &
    (arrival = A_READ -> atoms_wr = 1) &
    (arrival = A_WRITE -> (atoms_rd = 1 & !fwd_ready)) &
    (arrival != A_NONE -> next_id <= NREQ) &
    (arrival = A_BOTH -> next_id < NREQ) &
    ((arrival = A_READ | arrival = A_BOTH) -> count_kind(RD) < QDEPTH) &
    ((arrival = A_WRITE | arrival = A_BOTH) -> count_kind(WR) < QDEPTH) &
    (issue -> (cand.valid & (slot[cand.entry].kind = RD | slot[cand.entry].staged))) &
    (pick = NENTRY -> !any_pickable()) &
    (pick != NENTRY -> pickable(pick)) &
    (stage != NENTRY -> (slot[stage].valid & slot[stage].kind = WR &
                         !slot[stage].wait & !slot[stage].staged))
  ==>
  var
    old_slot: array [Entry] of Slot;
    old_cand: Candidate;
    retire: EntryRef;
    cand_free: boolean;
    rd_entry: EntryRef;
    wr_entry: EntryRef;
    pred: EntryRef;
    cam: EntryRef;
    c: Entry;
    rd_queue_empty: boolean;
    wr_queue_empty: boolean;
    bypassed: boolean;
  begin
    old_slot := slot;
    old_cand := cand;
    cam := youngest(line);
    retire := NENTRY;
    rd_queue_empty := count_kind(RD) = 0;
    wr_queue_empty := count_kind(WR) = 0;

    -- ready stage, registered from the state at the start of the cycle
    for e: Entry do
      ready[e] := old_slot[e].valid & !old_slot[e].wait &
                  (old_slot[e].kind = RD | old_slot[e].staged);
    endfor;

    -- column issue from the candidate register
    for e: Entry do
      issued_last[e] := false;
    endfor;
    if issue then
      c := old_cand.entry;
      assert old_slot[c].valid "candidate register holds a retired entry";
      if old_slot[c].kind = WR then
        assert old_slot[c].staged "write issued before its staging register is ready";
      endif;
      if old_slot[c].issued = 0 then
        for e: Entry do
          if old_slot[e].valid & e != c & old_slot[e].line = old_slot[c].line then
            assert old_slot[e].id > old_slot[c].id "line issued ahead of an older request to it";
          endif;
        endfor;
      endif;
      slot[c].issued := old_slot[c].issued + 1;
      issued_last[c] := true;
      if slot[c].issued = old_slot[c].atoms then
        retire := c;
      endif;
    endif;
    cand_free := !old_cand.valid | retire != NENTRY;

    -- pick stage into the candidate register
    if cand_free then
      if pick != NENTRY then
        cand.valid := true;
        cand.entry := pick;
      else
        cand.valid := false;
        undefine cand.entry;
      endif;
    endif;

    -- insertion, a read ahead of a write of the same cycle
    rd_entry := NENTRY;
    wr_entry := NENTRY;
    bypassed := false;
    if arrival = A_READ | arrival = A_BOTH then
      pred := cam;
      if pred != NENTRY & old_slot[pred].kind = WR & old_slot[pred].atoms >= atoms_rd & fwd_ready then
        done[next_id] := true;
      else
        rd_entry := free_entry(NENTRY);
        alias s: slot[rd_entry] do
          s.valid := true;
          s.kind := RD;
          s.id := next_id;
          s.line := line;
          s.atoms := atoms_rd;
          s.issued := 0;
          s.staged := false;
          s.pred := pred;
          s.wait := pred != NENTRY & !(SAME_CYCLE_WAKE & pred = retire);
          if rd_queue_empty & cand_free & pick = NENTRY &
             (!BYPASS_NEEDS_NO_PRED | !s.wait) then
            cand.valid := true;
            cand.entry := rd_entry;
            bypassed := true;
          endif;
        endalias;
      endif;
      next_id := next_id + 1;
    endif;
    if arrival = A_WRITE | arrival = A_BOTH then
      if PAIR_LINK & rd_entry != NENTRY then
        pred := rd_entry;
      else
        pred := cam;
      endif;
      wr_entry := free_entry(rd_entry);
      alias s: slot[wr_entry] do
        s.valid := true;
        s.kind := WR;
        s.id := next_id;
        s.line := line;
        s.atoms := atoms_wr;
        s.issued := 0;
        s.staged := false;
        s.pred := pred;
        s.wait := pred != NENTRY & !(SAME_CYCLE_WAKE & pred = retire);
        if wr_queue_empty & cand_free & pick = NENTRY & !bypassed &
           (!BYPASS_NEEDS_NO_PRED | !s.wait) then
          cand.valid := true;
          cand.entry := wr_entry;
        endif;
      endalias;
      next_id := next_id + 1;
    endif;

    -- wake-up of the successors of a retiring entry, then retirement
    if retire != NENTRY then
      for e: Entry do
        if old_slot[e].valid & old_slot[e].wait & old_slot[e].pred = retire then
          slot[e].wait := false;
        endif;
      endfor;
      done[old_slot[retire].id] := true;
      clear_slot(retire);
    endif;

    -- staging of a write whose predecessor has issued
    if stage != NENTRY then
      slot[stage].staged := true;
    endif;
  end;
endruleset;

startstate "reset"
begin
  next_id := 1;
  for r: ReqId do
    done[r] := false;
  endfor;
  for e: Entry do
    clear_slot(e);
    ready[e] := false;
    issued_last[e] := false;
  endfor;
  cand.valid := false;
  undefine cand.entry;
end;

invariant "a waiting entry has a live predecessor"
  forall e: Entry do
    !slot[e].valid | !slot[e].wait |
    (slot[e].pred != NENTRY & slot[slot[e].pred].valid &
     slot[slot[e].pred].line = slot[e].line & slot[slot[e].pred].id < slot[e].id)
  endforall;

invariant "the candidate register holds a live entry"
  !cand.valid | slot[cand.entry].valid;

liveness "every request completes"
  next_id = NREQ + 1 & forall r: ReqId do done[r] endforall;
