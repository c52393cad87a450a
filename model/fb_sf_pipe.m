const
  NumWays: 2;
  DrainWay: 1;                  -- left out of allocation by the way disable, still live
  LastSet: 1;
  MaxActive: 2;                 -- open transactions, more do not fit in the time limit

type
  LineId: enum {LINE_A, LINE_B, LINE_D, LINE_C};  -- A, B and D share set 0, C is set 1 of the same bank
  SetId: 0..LastSet;
  Way: 0..NumWays - 1;
  Value: 0..1;
  OpKind: enum {OP_LOOKUP, OP_COMPLETE, OP_SWEEP};
  TxnState: enum {TX_IDLE, TX_LOOKUP, TX_AGAIN, TX_HELD, TX_COMPLETE, TX_DONE};
  DrainState: enum {DRAIN_OFF, DRAIN_SWEEP, DRAIN_DONE};

  WayEntry: record
    valid: boolean;
    line: LineId;
    value: Value;
  end;

  SetView: record
    ways: array [Way] of WayEntry;
    plru: Way;                  -- least recently used way
  end;

  Op: record
    valid: boolean;
    kind: OpKind;
    set: SetId;
    line: LineId;               -- lookup and completion pass
    way: Way;                   -- completion pass: way of the first pass
    admit_clear: boolean;       -- PA: verdict on an admitted lookup, set for every other source
  end;

  Stage: record
    op: Op;
    view: SetView;
    hit_valid: boolean;         -- P4: hit found at P3
    hit_way: Way;
    blocked: array [Way] of boolean;  -- P3: busy mask and ways of older ops, P4: victim exclusion
    replay: boolean;            -- P5, P6: nothing written (replay, pending or idle sweep visit)
    touched: array [Way] of boolean;  -- P5, P6: ways hit, allocated, victimized, moved or drained
  end;

  Txn: record
    state: TxnState;
    way: Way;
    stale: boolean;             -- its line was victimized while the lookup was in flight
    stash: boolean;
    offer_due: boolean;         -- the first pass stood, the offer pass is still to come
    offers: 0..2;
  end;

  LineCopy: record
    present: boolean;           -- the line has an entry in the sequential order
    value: Value;
  end;

var
  sram: array [SetId] of SetView;
  reference: array [SetId] of SetView;
  pa: Stage;
  p1: Stage;
  p2: Stage;
  p3: Stage;
  p4: Stage;
  p5: Stage;
  p6: Stage;
  p7: Stage;
  txn: array [LineId] of Txn;
  lines: array [LineId] of LineCopy;
  drain: DrainState;
  sweep_set: SetId;
  sweep_busy: boolean;          -- a sweep operation between P0 and P4

function SetOf(l: LineId): SetId;
begin
  if l = LINE_C then
    return 1;
  endif;
  return 0;
end;

function SameSet(a: Op; b: Op): boolean;
begin
  return a.valid & b.valid & a.set = b.set;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.op.valid := false;
end;

procedure ClearWay(var e: WayEntry);
begin
  e.valid := false;
  e.line := LINE_A;
  e.value := 0;
end;

procedure CloseTxn(l: LineId);
begin
  undefine txn[l];
  txn[l].state := TX_IDLE;
end;

function HoldsWay(l: LineId): boolean;
begin
  return txn[l].state = TX_HELD | txn[l].state = TX_COMPLETE | txn[l].state = TX_DONE;
end;

-- P4 DECISION

function HeldByTracker(set: SetId; w: Way): boolean;
begin
  for l: LineId do
    if SetOf(l) = set & HoldsWay(l) & txn[l].way = w then
      return true;
    endif;
  endfor;
  return false;
end;

function Older(s: Stage; me: Op; w: Way): boolean;
begin
  return SameSet(s.op, me) & !s.replay & s.touched[w];
end;

function Decide(s: Stage): Stage;
var r: Stage;
    w: Way;
    found: boolean;
begin
  r := s;
  r.replay := false;
  for x: Way do
    r.touched[x] := false;
  endfor;

  if s.op.kind = OP_COMPLETE then
    w := s.op.way;
    r.view.ways[w].value := 1 - s.view.ways[w].value;
    r.touched[w] := true;
    r.view.plru := 1 - w;
    return r;
  endif;

  -- sweep: the draining way stays pending under the same exclusion as a free way
  if s.op.kind = OP_SWEEP then
    if s.blocked[DrainWay] | !s.view.ways[DrainWay].valid then
      r.replay := true;
      return r;
    endif;
    found := false;
    for x: Way do
      if !found & x != DrainWay & !s.view.ways[x].valid & !s.blocked[x] then
        w := x;
        found := true;
      endif;
    endfor;
    if found then
      r.view.ways[w] := s.view.ways[DrainWay];
      r.touched[w] := true;
    endif;
    ClearWay(r.view.ways[DrainWay]);
    r.touched[DrainWay] := true;
    return r;
  endif;

  -- hit way victimized by the op one cycle ahead
  if s.hit_valid then
    if !(s.view.ways[s.hit_way].valid & s.view.ways[s.hit_way].line = s.op.line) then
      r.replay := true;
      return r;
    endif;
    w := s.hit_way;
    r.view.ways[w].value := 1 - s.view.ways[w].value;
    r.touched[w] := true;
    r.view.plru := 1 - w;
    return r;
  endif;

  -- victim select
  found := false;
  for x: Way do
    if !found & !s.view.ways[x].valid & !s.blocked[x] then
      w := x;
      found := true;
    endif;
  endfor;
  if !found & !s.blocked[s.view.plru] then
    w := s.view.plru;
    found := true;
  endif;
  for x: Way do
    if !found & !s.blocked[x] then
      w := x;
      found := true;
    endif;
  endfor;
  if !found then
    r.replay := true;
    return r;
  endif;
  r.view.ways[w].valid := true;
  r.view.ways[w].line := s.op.line;
  r.view.ways[w].value := 0;
  r.touched[w] := true;
  r.view.plru := 1 - w;
  return r;
end;

-- A stash offers from its offer pass, the first completion pass after a first pass that stood, and
-- never from a lookup, which may come back stale
function Offers(s: Stage): boolean;
begin
  return s.op.kind = OP_COMPLETE & txn[s.op.line].stash & txn[s.op.line].offer_due;
end;

-- P3 ENTRY BYPASS

-- stage whose view the op in P2 takes, 0 for its own read
function Source(me: Op; p4op: Op): 0..7;
begin
  if SameSet(p4op, me) then
    return 4;
  elsif SameSet(p5.op, me) then
    return 5;
  elsif SameSet(p6.op, me) then
    return 6;
  elsif SameSet(p7.op, me) then
    return 7;
  endif;
  return 0;
end;

function Youngest(me: Op; p4result: Stage): SetView;
var source: 0..7;
begin
  source := Source(me, p4result.op);
  if source = 4 then
    return p4result.view;
  elsif source = 5 then
    return p5.view;
  elsif source = 6 then
    return p6.view;
  elsif source = 7 then
    return p7.view;
  endif;
  return p2.view;
end;

-- P5 loads the pin registers that P0 would load for its read
function P5Loads(): boolean;
begin
  return p5.op.valid & !p5.replay;
end;

-- PIPE REGISTERS

procedure KeepForBypass(var s: Stage);
begin
  undefine s.op.kind;
  undefine s.op.line;
  undefine s.op.way;
  undefine s.op.admit_clear;
  undefine s.hit_valid;
  undefine s.hit_way;
  undefine s.blocked;
end;

procedure KeepHistory(var s: Stage);
begin
  KeepForBypass(s);
  undefine s.replay;
  undefine s.touched;
end;

-- SEQUENTIAL ORDER

procedure LeaveSF(l: LineId);
begin
  lines[l].present := false;
  undefine lines[l].value;
end;

-- Line values in operation order, kept apart from the ways so that a move that loses a value shows
procedure FollowLines(s: Stage; r: Stage);
var l: LineId;
    moved: boolean;
begin
  if r.replay then
    return;
  endif;
  if s.op.kind = OP_COMPLETE then
    l := s.op.line;
    lines[l].value := 1 - lines[l].value;
  elsif s.op.kind = OP_SWEEP then
    moved := false;
    for w: Way do
      if w != DrainWay & r.touched[w] then
        moved := true;
      endif;
    endfor;
    if !moved then
      LeaveSF(s.view.ways[DrainWay].line);
    endif;
  elsif s.hit_valid then
    l := s.op.line;
    lines[l].value := 1 - lines[l].value;
  else
    l := s.op.line;
    for w: Way do
      if r.touched[w] then
        if s.view.ways[w].valid then
          LeaveSF(s.view.ways[w].line);
        endif;
        lines[l].present := true;
        lines[l].value := 0;
      endif;
    endfor;
  endif;
end;

-- Victim compare of the tracker. A lookup of the line already chosen, from P0 to P3, is marked and
-- its pass is dropped as stale, whatever the pipe makes of it.
procedure MarkStale(l: LineId);
begin
  if txn[l].state = TX_LOOKUP then
    txn[l].stale := true;
  endif;
end;

function InView(v: SetView; l: LineId): boolean;
begin
  return exists w: Way do v.ways[w].valid & v.ways[w].line = l endexists;
end;

-- every line that the op at P4 takes out of the SF, as a victim or by a drain
procedure MarkVictims(s: Stage; r: Stage);
begin
  for w: Way do
    if s.view.ways[w].valid & !InView(r.view, s.view.ways[w].line) then
      MarkStale(s.view.ways[w].line);
    endif;
  endfor;
end;

-- ONE CYCLE

procedure Cycle(issue: boolean; kind: OpKind; line: LineId; sweep: SetId; admit_clear: boolean; stash: boolean);
var p4result: Stage;
    next3: Stage;
    next4: Stage;
    next1: Stage;
    nexta: Stage;
    set: SetId;
    l: LineId;
    source: 0..7;
    offer: boolean;
begin
  -- P4 decision, checked against the sequential reference
  if p4.op.valid then
    p4result := Decide(p4);
    set := p4.op.set;
    assert p4.view = reference[set] "operation at P4 does not see the latest entry";

    if p4.op.kind = OP_LOOKUP then
      l := p4.op.line;
      assert txn[l].state = TX_LOOKUP "first pass of a line whose transaction is not waiting for it";
      for w: Way do
        if reference[set].ways[w].valid & reference[set].ways[w].line = l then
          assert p4.hit_valid & p4.hit_way = w & !p4result.replay "lookup misses a line that its set holds";
        endif;
      endfor;
    endif;

    if p4.op.kind = OP_COMPLETE then
      l := p4.op.line;
      assert p4.view.ways[p4.op.way].valid & p4.view.ways[p4.op.way].line = l
        "completion pass writes a way that no longer holds its line";
    endif;

    if !p4result.replay then
      for w: Way do
        if p4result.touched[w] & !(p4.hit_valid & w = p4.hit_way) & p4.op.kind != OP_COMPLETE then
          assert !HeldByTracker(set, w) "victim, move or drain of a way a transaction still holds";
        endif;
      endfor;
      if p4.op.kind = OP_LOOKUP & !p4.hit_valid & p4result.touched[DrainWay] then
        assert drain = DRAIN_OFF "lookup allocates the draining way";
      endif;
      FollowLines(p4, p4result);
      reference[set] := p4result.view;
    endif;
  else
    ClearStage(p4result);
  endif;

  -- P3 compare, candidate masks and P4 entry bypass from the op one cycle ahead
  ClearStage(next4);
  if p3.op.valid then
    next4 := p3;
    if SameSet(p4result.op, p3.op) then
      next4.view := p4result.view;
    endif;
    for w: Way do
      next4.blocked[w] := p3.blocked[w] | Older(p4result, p3.op, w);
    endfor;
    if p3.op.kind = OP_LOOKUP & drain != DRAIN_OFF then
      next4.blocked[DrainWay] := true;
    endif;
  endif;

  -- P2 busy answer and P3 entry bypass
  ClearStage(next3);
  if p2.op.valid then
    next3.op := p2.op;
    next3.view := Youngest(p2.op, p4result);
    set := p2.op.set;
    for w: Way do
      next3.blocked[w] := Older(p4result, p2.op, w) | Older(p5, p2.op, w) | Older(p6, p2.op, w);
    endfor;
    for x: LineId do
      if SetOf(x) = set & HoldsWay(x) then
        next3.blocked[txn[x].way] := true;
      endif;
    endfor;
    next3.hit_valid := false;
  endif;

  -- hit vector at P3 from the data it entered with
  if next4.op.valid & next4.op.kind = OP_LOOKUP then
    next4.hit_valid := false;
    for w: Way do
      if p3.view.ways[w].valid & p3.view.ways[w].line = p3.op.line then
        next4.hit_valid := true;
        next4.hit_way := w;
      endif;
    endfor;

    -- the hit follows a move of the op one cycle ahead
    if next4.hit_valid & SameSet(p4result.op, p3.op) & p4result.op.kind = OP_SWEEP
       & !p4result.replay & p4result.touched[next4.hit_way] then
      for w: Way do
        if p4result.view.ways[w].valid & p4result.view.ways[w].line = p3.op.line then
          next4.hit_way := w;
        endif;
      endfor;
    endif;

    if !next4.hit_valid then
      undefine next4.hit_way;
    endif;
  endif;

  -- PA macro read, and the drop of an admitted lookup that is not clear
  ClearStage(next1);
  if pa.op.valid & pa.op.admit_clear then
    next1.op := pa.op;
    undefine next1.op.admit_clear;
    next1.view := sram[pa.op.set];
  endif;

  -- P0 choice, never a read in a cycle in which P5 loads the bank
  ClearStage(nexta);
  if issue then
    assert !P5Loads() "read chosen at P0 for the bank that P5 loads";
    nexta.op.valid := true;
    nexta.op.kind := kind;
    nexta.op.admit_clear := admit_clear;
    if kind = OP_SWEEP then
      nexta.op.set := sweep;
    else
      nexta.op.line := line;
      nexta.op.set := SetOf(line);
    endif;
    if kind = OP_COMPLETE then
      nexta.op.way := txn[line].way;
      txn[line].state := TX_COMPLETE;
    elsif kind = OP_LOOKUP & admit_clear then
      if txn[line].state = TX_IDLE & stash then
        txn[line].stash := true;
        txn[line].offers := 0;
      elsif txn[line].state = TX_IDLE then
        txn[line].stash := false;
      endif;
      txn[line].state := TX_LOOKUP;
      txn[line].stale := false;
    endif;
  endif;

  -- victim compare, which also sees the lookup chosen in this cycle
  if p4.op.valid then
    MarkVictims(p4, p4result);
  endif;

  -- P6 write
  if p6.op.valid & !p6.replay then
    sram[p6.op.set] := p6.view;
  endif;

  -- the busy query above was taken before this update, so a first pass shows from the next cycle
  if p4.op.valid & p4.op.kind != OP_SWEEP then
    l := p4.op.line;
    offer := !p4result.replay & Offers(p4);
    if offer then
      txn[l].offers := txn[l].offers + 1;
    endif;

    -- A read carries nothing from one lookup to the next, so it is closed and any later lookup of
    -- the line stands for the next one. A stash stays open to keep its count of offers.
    if p4.op.kind = OP_LOOKUP & (p4result.replay | txn[l].stale) then
      if txn[l].stash then
        txn[l].state := TX_AGAIN;
        undefine txn[l].stale;
      else
        CloseTxn(l);
      endif;
    elsif p4result.replay then
      txn[l].state := TX_HELD;
    elsif p4.op.kind = OP_LOOKUP then
      txn[l].state := TX_HELD;
      undefine txn[l].stale;
      for w: Way do
        if p4result.view.ways[w].valid & p4result.view.ways[w].line = l then
          txn[l].way := w;
        endif;
      endfor;
      if txn[l].stash then
        txn[l].offer_due := true;
      endif;
    elsif offer then
      txn[l].offer_due := false;
      txn[l].state := TX_HELD;
    else
      txn[l].state := TX_DONE;
    endif;
  endif;

  -- sweep report: the set is complete when no draining entry is left after the visit
  if p4.op.valid & p4.op.kind = OP_SWEEP then
    if !p4.blocked[DrainWay] & !p4result.view.ways[DrainWay].valid then
      if p4.op.set = LastSet then
        drain := DRAIN_DONE;
        undefine sweep_set;
        undefine sweep_busy;
      else
        sweep_set := p4.op.set + 1;
        sweep_busy := false;
      endif;
    else
      sweep_busy := false;
    endif;
  endif;
  if issue & kind = OP_SWEEP then
    sweep_busy := true;
  endif;

  -- advance
  p7 := p6;
  if p7.op.valid then
    KeepHistory(p7);
  endif;
  p6 := p5;
  p5 := p4result;
  if p5.op.valid then
    KeepForBypass(p5);
  endif;
  p4 := next4;
  p3 := next3;
  p2 := p1;
  p1 := next1;
  pa := nexta;

  -- idle fields that no later cycle reads
  source := Source(p2.op, p4.op);
  if p7.op.valid & source != 7 then
    ClearStage(p7);
  endif;
  if p2.op.valid & source != 0 then
    undefine p2.view;
  endif;
  if p6.op.valid & !SameSet(p6.op, p2.op) then
    undefine p6.touched;
  endif;
  if p5.op.valid & !SameSet(p5.op, p2.op) & !SameSet(p5.op, p1.op) then
    undefine p5.touched;
  endif;
end;

function Holds(s: Stage; l: LineId): boolean;
begin
  if s.op.valid & s.op.kind != OP_SWEEP then
    return s.op.line = l;
  endif;
  return false;
end;

function ActiveCount(): 0..4;
var count: 0..4;
begin
  count := 0;
  for l: LineId do
    if txn[l].state != TX_IDLE then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- an admitted lookup that is not clear belongs to no transaction of the model
function LineInPipe(l: LineId): boolean;
begin
  return (Holds(pa, l) & pa.op.admit_clear) | Holds(p1, l) | Holds(p2, l) | Holds(p3, l) | Holds(p4, l);
end;

-- Runs from the empty start never drain. Nothing in this model writes an entry I, so the drain run starts
-- with a line in the draining way of each set, way 0 invalid and the disable already committed, or no
-- move could ever be found. A commit at any point of a run did not fit in the time limit.
ruleset filled: boolean do
  startstate
    for s: SetId do
      undefine sram[s];
      for w: Way do
        ClearWay(sram[s].ways[w]);
      endfor;
      sram[s].plru := 0;
    endfor;
    for l: LineId do
      undefine txn[l];
      txn[l].state := TX_IDLE;
      undefine lines[l];
      lines[l].present := false;
    endfor;
    if filled then
      sram[0].ways[DrainWay].valid := true;
      sram[0].ways[DrainWay].line := LINE_D;
      sram[1].ways[DrainWay].valid := true;
      sram[1].ways[DrainWay].line := LINE_C;
      lines[LINE_D].present := true;
      lines[LINE_D].value := 0;
      lines[LINE_C].present := true;
      lines[LINE_C].value := 0;
      drain := DRAIN_SWEEP;
      sweep_set := 0;
      sweep_busy := false;
    else
      drain := DRAIN_OFF;
      undefine sweep_set;
      undefine sweep_busy;
    endif;
    reference := sram;
    ClearStage(pa);
    ClearStage(p1);
    ClearStage(p2);
    ClearStage(p3);
    ClearStage(p4);
    ClearStage(p5);
    ClearStage(p6);
    ClearStage(p7);
  end;
end;

rule "cycle without issue"
  true
==>
begin
  Cycle(false, OP_LOOKUP, LINE_A, 0, true, false);
end;

ruleset l: LineId do

  -- B stays idle in the drain run, and only A stashes, from the empty start, to keep the run inside the
  -- time limit
  ruleset stash: boolean do
    rule "issue lookup"
      txn[l].state = TX_IDLE & ActiveCount() < MaxActive & !P5Loads() & !(drain != DRAIN_OFF & l = LINE_B)
      & (!stash | l = LINE_A & drain = DRAIN_OFF)
    ==>
    begin
      Cycle(true, OP_LOOKUP, l, 0, true, stash);
    end;
  end;

  -- a stash whose lookup replayed or came back stale
  rule "issue lookup again"
    txn[l].state = TX_AGAIN & !P5Loads()
  ==>
  begin
    Cycle(true, OP_LOOKUP, l, 0, true, true);
  end;

  -- the first one after a stash's first pass is its offer pass
  rule "issue completion pass"
    txn[l].state = TX_HELD & !LineInPipe(l) & !P5Loads()
  ==>
  begin
    Cycle(true, OP_COMPLETE, l, 0, true, false);
  end;

  -- The admitted request takes P0 only when nothing else is chosen. Its verdict stands for the
  -- tracker's compare of the admission cycle: a line with an active entry is never clear, and any
  -- other line may match a back-invalidation or a P5 victim, which this model leaves out.
  ruleset admit_clear: boolean; stash: boolean do
    rule "admitted lookup"
      (!admit_clear & !stash | admit_clear & txn[l].state = TX_IDLE & ActiveCount() < MaxActive) & !P5Loads()
      & !(drain != DRAIN_OFF & l = LINE_B) & (!stash | l = LINE_A & drain = DRAIN_OFF)
    ==>
    begin
      Cycle(true, OP_LOOKUP, l, 0, admit_clear, stash);
    end;
  end;

  -- a transaction ends between two cycles
  rule "transaction completes"
    (txn[l].state = TX_HELD & !(txn[l].stash & txn[l].offer_due) | txn[l].state = TX_DONE) & !LineInPipe(l)
  ==>
  begin
    CloseTxn(l);
  end;

end;

-- WAY DRAIN

-- any free slot, which covers every sweep share
rule "issue sweep operation"
  drain = DRAIN_SWEEP & !sweep_busy & !P5Loads()
==>
begin
  Cycle(true, OP_SWEEP, LINE_A, sweep_set, true, false);
end;

-- PROPERTIES

invariant "no line in two ways"
  forall s: SetId do
    forall x: Way do
      forall y: Way do
        (x != y & reference[s].ways[x].valid & reference[s].ways[y].valid)
          -> reference[s].ways[x].line != reference[s].ways[y].line
      endforall
    endforall
  endforall;

invariant "held way still holds its line"
  forall l: LineId do
    HoldsWay(l)
      -> (reference[SetOf(l)].ways[txn[l].way].valid & reference[SetOf(l)].ways[txn[l].way].line = l)
  endforall;

invariant "every entry holds the value of its line"
  forall l: LineId do
    forall w: Way do
      (reference[SetOf(l)].ways[w].valid & reference[SetOf(l)].ways[w].line = l)
        -> (lines[l].present & reference[SetOf(l)].ways[w].value = lines[l].value)
    endforall
  endforall;

invariant "a line leaves the SF only as a victim or a drain"
  forall l: LineId do
    lines[l].present
      -> exists w: Way do
           reference[SetOf(l)].ways[w].valid & reference[SetOf(l)].ways[w].line = l
         endexists
  endforall;

invariant "drained way holds no entry"
  drain = DRAIN_DONE
    -> forall s: SetId do !reference[s].ways[DrainWay].valid endforall;

invariant "memory catches up when the pipe drains"
  (!pa.op.valid & !p1.op.valid & !p2.op.valid & !p3.op.valid & !p4.op.valid & !p5.op.valid & !p6.op.valid)
    -> sram = reference;

invariant "no stale or replayed pass carries an offer"
  forall l: LineId do
    txn[l].state = TX_AGAIN -> txn[l].offers = 0
  endforall;

invariant "a stash makes at most one offer"
  forall l: LineId do
    (txn[l].state != TX_IDLE & txn[l].stash) -> txn[l].offers <= 1
  endforall;

liveness "the drain completes"
  drain != DRAIN_SWEEP;
