const
  NumWays: 2;

type
  LineId: enum {LINE_A, LINE_B, LINE_D, LINE_C};  -- A, B and D share set 0, C is set 1 of the same bank
  SetId: 0..1;
  Way: 0..NumWays - 1;
  Value: 0..1;
  OpKind: enum {OP_LOOKUP, OP_COMPLETE};
  TxnState: enum {TX_IDLE, TX_LOOKUP, TX_HELD, TX_COMPLETE, TX_DONE};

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
    line: LineId;
    way: Way;                   -- completion pass: way of the first pass
  end;

  Stage: record
    op: Op;
    view: SetView;
    hit_valid: boolean;         -- P4: hit found at P3
    hit_way: Way;
    blocked: array [Way] of boolean;  -- P3: busy mask and ways of older ops, P4: victim exclusion
    replay: boolean;            -- P5, P6
    touched: array [Way] of boolean;  -- P5, P6: ways hit, allocated or victimized
  end;

  Txn: record
    state: TxnState;
    way: Way;
  end;

var
  sram: array [SetId] of SetView;
  reference: array [SetId] of SetView;
  p1: Stage;
  p2: Stage;
  p3: Stage;
  p4: Stage;
  p5: Stage;
  p6: Stage;
  txn: array [LineId] of Txn;

function SetOf(l: LineId): SetId;
begin
  if l = LINE_C then
    return 1;
  endif;
  return 0;
end;

function SameSet(a: Op; b: Op): boolean;
begin
  return a.valid & b.valid & SetOf(a.line) = SetOf(b.line);
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.op.valid := false;
end;

-- P4 DECISION

function HeldByTracker(set: SetId; w: Way): boolean;
begin
  for l: LineId do
    if SetOf(l) = set & txn[l].state != TX_IDLE & txn[l].state != TX_LOOKUP & txn[l].way = w then
      return true;
    endif;
  endfor;
  return false;
end;

function Older(s: Stage; me: Op; w: Way): boolean;
begin
  return SameSet(s.op, me) & !s.replay & s.touched[w];
end;

-- Result of the op in P4 at the end of this cycle, victim candidates as built at P3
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

-- P3 ENTRY BYPASS

function Youngest(me: Op; p4result: Stage): SetView;
begin
  if SameSet(p4result.op, me) then
    return p4result.view;
  elsif SameSet(p5.op, me) then
    return p5.view;
  elsif SameSet(p6.op, me) then
    return p6.view;
  endif;
  return p2.view;
end;

function P5Writes(): boolean;
begin
  return p5.op.valid & !p5.replay;
end;

-- ONE CYCLE

procedure Cycle(issue: boolean; kind: OpKind; line: LineId);
var p4result: Stage;
    next3: Stage;
    next4: Stage;
    next1: Stage;
    set: SetId;
    l: LineId;
begin
  -- P4 decision, checked against the sequential reference
  if p4.op.valid then
    p4result := Decide(p4);
    set := SetOf(p4.op.line);
    l := p4.op.line;
    assert p4.view = reference[set] "operation at P4 does not see the latest entry";
    if !p4result.replay then
      for w: Way do
        if p4result.touched[w] & !(p4.hit_valid & w = p4.hit_way) & p4.op.kind = OP_LOOKUP then
          assert !HeldByTracker(set, w) "victim is a way a transaction still holds";
        endif;
      endfor;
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
  endif;

  -- P2 busy query and P3 entry bypass
  ClearStage(next3);
  if p2.op.valid then
    next3.op := p2.op;
    next3.view := Youngest(p2.op, p4result);
    set := SetOf(p2.op.line);
    for w: Way do
      next3.blocked[w] := Older(p4result, p2.op, w) | Older(p5, p2.op, w) | Older(p6, p2.op, w);
    endfor;
    for x: LineId do
      if SetOf(x) = set & txn[x].state != TX_IDLE & txn[x].state != TX_LOOKUP then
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
    if !next4.hit_valid then
      undefine next4.hit_way;
    endif;
  endif;

  -- P0 read, never in a cycle in which P5 writes the bank
  ClearStage(next1);
  if issue then
    assert !P5Writes() "read issued to the bank P5 writes";
    next1.op.valid := true;
    next1.op.kind := kind;
    next1.op.line := line;
    if kind = OP_COMPLETE then
      next1.op.way := txn[line].way;
      txn[line].state := TX_COMPLETE;
    else
      txn[line].state := TX_LOOKUP;
    endif;
    next1.view := sram[SetOf(line)];
  endif;

  -- P5 write
  if P5Writes() then
    sram[SetOf(p5.op.line)] := p5.view;
  endif;

  -- the busy query above was taken before this update, so a first pass shows from the next cycle
  if p4.op.valid then
    l := p4.op.line;
    if p4result.replay then
      if p4.op.kind = OP_LOOKUP then
        txn[l].state := TX_IDLE;
        undefine txn[l].way;
      else
        txn[l].state := TX_HELD;
      endif;
    elsif p4.op.kind = OP_LOOKUP then
      txn[l].state := TX_HELD;
      for w: Way do
        if p4result.view.ways[w].valid & p4result.view.ways[w].line = l then
          txn[l].way := w;
        endif;
      endfor;
    else
      txn[l].state := TX_DONE;
    endif;
  endif;

  -- advance
  p6 := p5;
  p5 := p4result;
  p4 := next4;
  p3 := next3;
  p2 := p1;
  p1 := next1;
end;

function LineInPipe(l: LineId): boolean;
begin
  return (p1.op.valid & p1.op.line = l) | (p2.op.valid & p2.op.line = l)
       | (p3.op.valid & p3.op.line = l) | (p4.op.valid & p4.op.line = l);
end;

startstate
  for s: SetId do
    undefine sram[s];
    for w: Way do
      sram[s].ways[w].valid := false;
      sram[s].ways[w].line := LINE_A;
      sram[s].ways[w].value := 0;
    endfor;
    sram[s].plru := 0;
  endfor;
  reference := sram;
  ClearStage(p1);
  ClearStage(p2);
  ClearStage(p3);
  ClearStage(p4);
  ClearStage(p5);
  ClearStage(p6);
  for l: LineId do
    undefine txn[l];
    txn[l].state := TX_IDLE;
  endfor;
end;

rule "cycle without issue"
  true
==>
begin
  Cycle(false, OP_LOOKUP, LINE_A);
end;

ruleset l: LineId do

  rule "issue lookup"
    txn[l].state = TX_IDLE & !P5Writes()
  ==>
  begin
    Cycle(true, OP_LOOKUP, l);
  end;

  rule "issue completion pass"
    txn[l].state = TX_HELD & !LineInPipe(l) & !P5Writes()
  ==>
  begin
    Cycle(true, OP_COMPLETE, l);
  end;

  -- a transaction ends between two cycles
  rule "transaction completes"
    (txn[l].state = TX_HELD | txn[l].state = TX_DONE) & !LineInPipe(l)
  ==>
  begin
    txn[l].state := TX_IDLE;
    undefine txn[l].way;
  end;

end;

invariant "no way holds two lines"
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
    (txn[l].state = TX_HELD | txn[l].state = TX_COMPLETE | txn[l].state = TX_DONE)
      -> (reference[SetOf(l)].ways[txn[l].way].valid & reference[SetOf(l)].ways[txn[l].way].line = l)
  endforall;

invariant "memory catches up when the pipe drains"
  (!p1.op.valid & !p2.op.valid & !p3.op.valid & !p4.op.valid & !p5.op.valid) -> sram = reference;
