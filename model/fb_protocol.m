const
  NumAgents: 3;
  NumLines: 2;
  ChainMax: 3;
  MaxPending: 3;               -- requests outstanding at once, over all agents and lines
  MaxRequests: 4;              -- requests sent in one run, an offline commit or a retry counting as one

type
  Agent: scalarset(NumAgents);
  Line: scalarset(NumLines);
  ChainIndex: 0..ChainMax - 1;
  ChainCount: 0..ChainMax;

  AgentState: enum {AS_I, AS_S, AS_E, AS_M, AS_O};
  EbState: enum {EB_NONE, EB_M, EB_O, EB_E, EB_S, EB_I};
  ReqOp: enum {RQ_NONE, RQ_READ_SHARED, RQ_READ_UNIQUE, RQ_UPGRADE, RQ_EVICT_CLEAN, RQ_EVICT_DIRTY,
              RQ_CLEAN_INVALID, RQ_WRITE_STASH, RQ_STASH_SHARED, RQ_STASH_UNIQUE, RQ_WRITE_CLEAN,
              RQ_STASH_ACCEPTED};  -- the last one marks an accepted offer at the target
  DirState: enum {DIR_SC, DIR_SD, DIR_UX};
  SnpOp: enum {SNP_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_SHARED_FWD, SNP_UNIQUE_FWD,
               SNP_STASH_SHARED, SNP_STASH_UNIQUE};
  SnpSource: enum {FROM_TRACKER, FROM_VICTIM, FROM_OFFLINE};
  AnsOp: enum {ANS_NONE, ANS_COMP, ANS_COMP_DBID, ANS_COMP_ERR, ANS_COMP_DATA, ANS_RETRY_ACK,
               ANS_CREDIT_GRANT};
  UpOp: enum {UP_NONE, UP_SNP_RESP, UP_SNP_RESP_FWDED, UP_SNP_RESP_DATA, UP_COMP_ACK, UP_EVICT_DATA,
              UP_WRITE_DATA, UP_STASH_ACCEPT, UP_STASH_DECLINE};
  Mode: enum {MODE_ONLINE, MODE_DRAINING, MODE_SWEEP, MODE_OFFLINE};
  Phase: enum {PH_IDLE, PH_LOOKUP, PH_WAIT};
  Finish: enum {FIN_NONE, FIN_DATA_S, FIN_DATA_E, FIN_COMP_UPGRADE, FIN_COMP, FIN_DBID};
  StashPhase: enum {STASH_NONE, STASH_WAIT, STASH_OFFERED, STASH_ACCEPTED};

  AgentLine: record
    state: AgentState;
    fresh: boolean;             -- data equals the latest written value
    pending: ReqOp;
    target: Agent;              -- stash target of the pending request
    retried: boolean;           -- waits for a credit grant
    eb: EbState;
    eb_fresh: boolean;
  end;

  SnpMsg: record
    valid: boolean;
    op: SnpOp;
    source: SnpSource;
    fwd: Agent;
  end;

  AnsMsg: record
    op: AnsOp;
    state: AgentState;
    fresh: boolean;
  end;

  UpMsg: record
    op: UpOp;
    source: SnpSource;
    kept: AgentState;
    forwarded: boolean;
    has_data: boolean;
    fresh: boolean;
  end;

  Entry: record
    valid: boolean;
    line: Line;
    state: DirState;
    owner: Agent;
    sharers: array [Agent] of boolean;
  end;

  Txn: record
    phase: Phase;
    op: ReqOp;
    requester: Agent;
    holds_way: boolean;
    waiting: array [Agent] of boolean;
    fwd_sent: boolean;
    forwarded: boolean;
    shared_fwd: boolean;        -- completion pass after SNP_SHARED_FWD
    owner_kept: AgentState;
    snoop_data: boolean;
    snoop_fresh: boolean;
    finish: Finish;
    grant: AgentState;
    need_ack: boolean;
    need_evict_data: boolean;
    target: Agent;
    stash: StashPhase;
    stash_grant: AgentState;
    stash_unique: boolean;      -- the entry names the target as UX owner
    need_write_data: boolean;
    write_held: boolean;        -- write data in the slot, waiting for the target's answer
    write_fresh: boolean;
  end;

  ChainSlot: record
    requester: Agent;
    op: ReqOp;
    target: Agent;
  end;

  BackInv: record
    active: boolean;
    waiting: array [Agent] of boolean;
  end;

var
  agent: array [Agent] of array [Line] of AgentLine;
  snp_net: array [Agent] of array [Line] of SnpMsg;
  ans_net: array [Agent] of array [Line] of AnsMsg;
  up_net: array [Agent] of array [Line] of UpMsg;

  sf: Entry;
  mem_fresh: array [Line] of boolean;
  txn: array [Line] of Txn;
  chain: array [Line] of array [ChainIndex] of ChainSlot;
  chain_count: array [Line] of ChainCount;
  victim_bi: array [Line] of BackInv;
  offline_bi: array [Line] of BackInv;

  requests_left: 0..MaxRequests;
  stash_used: boolean;
  offline_used: boolean;
  retry_used: boolean;
  home_retried: array [Agent] of array [Line] of boolean;  -- retried and not yet granted
  mode: array [Agent] of Mode;
  sweep_handled: boolean;
  sweep_wait_victim: array [Line] of boolean;  -- victim back-invalidations older than the sweep's last set

-- DIRECTORY FUNCTIONS

function Hit(l: Line): boolean;
begin
  return sf.valid & sf.line = l;
end;

function IsOwner(a: Agent): boolean;
begin
  return sf.valid & (sf.state = DIR_SD | sf.state = DIR_UX) & sf.owner = a;
end;

function Named(a: Agent): boolean;
begin
  return sf.valid & (IsOwner(a) | sf.sharers[a]);
end;

function NoSharers(): boolean;
begin
  for a: Agent do
    if sf.sharers[a] then
      return false;
    endif;
  endfor;
  return true;
end;

function OnlyOwner(): boolean;
begin
  for a: Agent do
    if sf.sharers[a] & a != sf.owner then
      return false;
    endif;
  endfor;
  return true;
end;

function Busy(v: Line): boolean;
begin
  return txn[v].phase = PH_WAIT & txn[v].holds_way;
end;

function Snoopable(a: Agent): boolean;
begin
  return mode[a] != MODE_OFFLINE;
end;

procedure ClearEntry();
begin
  sf.valid := false;
  undefine sf.line;
  undefine sf.state;
  undefine sf.owner;
  for a: Agent do
    sf.sharers[a] := false;
  endfor;
end;

procedure SetUnique(r: Agent);
begin
  sf.state := DIR_UX;
  sf.owner := r;
  for a: Agent do
    sf.sharers[a] := false;
  endfor;
end;

procedure RemoveAgent(a: Agent);
begin
  if IsOwner(a) then
    if sf.state = DIR_UX then
      ClearEntry();
    else
      sf.state := DIR_SC;
      undefine sf.owner;
    endif;
  endif;
  if sf.valid then
    sf.sharers[a] := false;
    if sf.state = DIR_SC & NoSharers() then
      ClearEntry();
    endif;
  endif;
end;

-- MESSAGE SENDS

procedure SendSnoop(a: Agent; l: Line; op: SnpOp; source: SnpSource; fwd: Agent);
begin
  assert !snp_net[a][l].valid "two snoops for one agent and line in flight";
  snp_net[a][l].valid := true;
  snp_net[a][l].op := op;
  snp_net[a][l].source := source;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
    snp_net[a][l].fwd := fwd;
  endif;
end;

procedure SendAnswer(a: Agent; l: Line; op: AnsOp; state: AgentState; fresh: boolean);
begin
  assert ans_net[a][l].op = ANS_NONE "two answers for one agent and line in flight";
  ans_net[a][l].op := op;
  if op = ANS_COMP_DATA then
    ans_net[a][l].state := state;
    ans_net[a][l].fresh := fresh;
  elsif op = ANS_COMP & state != AS_I then
    ans_net[a][l].state := state;
  endif;
end;

procedure SendUp(a: Agent; l: Line; op: UpOp; source: SnpSource; kept: AgentState;
                 forwarded: boolean; has_data: boolean; fresh: boolean);
begin
  assert up_net[a][l].op = UP_NONE "two messages from one agent and line in flight";
  up_net[a][l].op := op;
  if op = UP_SNP_RESP | op = UP_SNP_RESP_FWDED | op = UP_SNP_RESP_DATA then
    up_net[a][l].source := source;
    up_net[a][l].kept := kept;
    up_net[a][l].forwarded := forwarded;
  endif;
  if op = UP_SNP_RESP_DATA | op = UP_EVICT_DATA | op = UP_WRITE_DATA then
    up_net[a][l].has_data := has_data;
    if has_data then
      up_net[a][l].fresh := fresh;
    endif;
  endif;
end;

-- HOME: LOOKUP

function Allocates(op: ReqOp): boolean;
begin
  return op = RQ_READ_SHARED | op = RQ_READ_UNIQUE | op = RQ_UPGRADE;
end;

function StashOnce(op: ReqOp): boolean;
begin
  return op = RQ_STASH_SHARED | op = RQ_STASH_UNIQUE;
end;

function StashRequest(op: ReqOp): boolean;
begin
  return op = RQ_WRITE_STASH | StashOnce(op);
end;

-- Target check of the first pass. A kept stash allocates on a miss like a read.
function StashKept(l: Line): boolean;
var t: Agent;
begin
  if !StashRequest(txn[l].op) then
    return false;
  endif;
  t := txn[l].target;
  if t = txn[l].requester | mode[t] != MODE_ONLINE then
    return false;
  endif;
  if StashOnce(txn[l].op) & Hit(l) & Named(t) then
    return false;
  endif;
  return true;
end;

-- The head of the chain has missed and replays for want of a way or a back-invalidation entry. A
-- busy way is never a victim, and a line whose back-invalidation is still open is not taken again.
function WaitsForWay(l: Line): boolean;
var v: Line;
begin
  if txn[l].phase != PH_LOOKUP | victim_bi[l].active | offline_bi[l].active then
    return false;
  endif;
  if !(Allocates(txn[l].op) | StashKept(l)) | !sf.valid | sf.line = l then
    return false;
  endif;
  v := sf.line;
  return Busy(v) | victim_bi[v].active;
end;

function CanLookup(l: Line): boolean;
begin
  return txn[l].phase = PH_LOOKUP & !victim_bi[l].active & !offline_bi[l].active & !WaitsForWay(l);
end;

procedure Allocate(l: Line);
var v: Line;
begin
  if sf.valid then
    v := sf.line;
    for a: Agent do
      if Named(a) & Snoopable(a) then
        SendSnoop(a, v, SNP_CLEAN_INVALID, FROM_VICTIM, a);
        victim_bi[v].waiting[a] := true;
        victim_bi[v].active := true;
      endif;
    endfor;
  endif;
  ClearEntry();
  sf.valid := true;
  sf.line := l;
end;

procedure SnoopTracker(a: Agent; l: Line; op: SnpOp; fwd: Agent);
begin
  SendSnoop(a, l, op, FROM_TRACKER, fwd);
  txn[l].waiting[a] := true;
end;

procedure StartStash(l: Line; grant: AgentState; unique: boolean);
begin
  txn[l].stash := STASH_WAIT;
  txn[l].stash_grant := grant;
  txn[l].stash_unique := unique;
end;

-- A StashOnceShared that grants E is recorded as a ReadShared miss would be
procedure StashSharedUnique(l: Line);
begin
  SetUnique(txn[l].target);
  txn[l].stash_grant := AS_E;
  txn[l].stash_unique := true;
end;

procedure SnoopHolders(l: Line);
begin
  for a: Agent do
    if Named(a) & Snoopable(a) then
      SnoopTracker(a, l, SNP_UNIQUE, a);
    endif;
  endfor;
end;

procedure LookupDecide(l: Line; r: Agent; op: ReqOp);
var o: Agent;
    t: Agent;
    hit: boolean;
    keep: boolean;
begin
  hit := Hit(l);
  keep := StashKept(l);
  if keep then
    t := txn[l].target;
  endif;
  txn[l].holds_way := hit | Allocates(op) | keep;

  if op = RQ_EVICT_CLEAN then
    if Hit(l) & Named(r) then
      RemoveAgent(r);
    endif;
    SendAnswer(r, l, ANS_COMP, AS_I, false);

  elsif op = RQ_EVICT_DIRTY then
    if Hit(l) & IsOwner(r) then
      SendAnswer(r, l, ANS_COMP_DBID, AS_I, false);
      txn[l].need_evict_data := true;
      RemoveAgent(r);
    else
      if Hit(l) & Named(r) then
        RemoveAgent(r);
      endif;
      SendAnswer(r, l, ANS_COMP, AS_I, false);
    endif;

  elsif op = RQ_WRITE_CLEAN then
    txn[l].need_evict_data := Hit(l) & IsOwner(r);
    if txn[l].need_evict_data then
      SendAnswer(r, l, ANS_COMP_DBID, AS_I, false);
    else
      SendAnswer(r, l, ANS_COMP, AS_I, false);
    endif;
    -- an owner in O keeps S, and a UX entry stays as it is
    if Hit(l) & IsOwner(r) & sf.state = DIR_SD then
      sf.state := DIR_SC;
      undefine sf.owner;
      sf.sharers[r] := true;
    endif;

  elsif op = RQ_CLEAN_INVALID then
    if Hit(l) then
      for a: Agent do
        if Named(a) & Snoopable(a) then
          SnoopTracker(a, l, SNP_CLEAN_INVALID, a);
        endif;
      endfor;
      ClearEntry();
      txn[l].finish := FIN_COMP;
    else
      SendAnswer(r, l, ANS_COMP, AS_I, false);
    endif;

  elsif op = RQ_READ_SHARED then
    txn[l].need_ack := true;
    if !Hit(l) then
      Allocate(l);
      SetUnique(r);
      SendAnswer(r, l, ANS_COMP_DATA, AS_E, mem_fresh[l]);
    elsif sf.state = DIR_SC then
      sf.sharers[r] := true;
      SendAnswer(r, l, ANS_COMP_DATA, AS_S, mem_fresh[l]);
    else
      o := sf.owner;
      assert o != r "ReadShared from the owner";
      SnoopTracker(o, l, SNP_SHARED_FWD, r);
      txn[l].fwd_sent := true;
      txn[l].shared_fwd := true;
      txn[l].finish := FIN_DATA_S;
      sf.state := DIR_SD;
      sf.sharers[r] := true;
    endif;

  elsif op = RQ_WRITE_STASH then
    -- served as WriteUniqueFull, with the target as UX owner while the stash is kept
    txn[l].need_write_data := true;
    txn[l].finish := FIN_DBID;
    if hit then
      SnoopHolders(l);
    endif;
    if keep then
      if !hit then
        Allocate(l);
      endif;
      SetUnique(t);
      StartStash(l, AS_M, true);
    elsif hit then
      ClearEntry();
    endif;

  elsif op = RQ_STASH_UNIQUE then
    SendAnswer(r, l, ANS_COMP, AS_I, false);
    if keep then
      if hit then
        SnoopHolders(l);
      else
        Allocate(l);
      endif;
      SetUnique(t);
      StartStash(l, AS_E, true);
    endif;

  elsif op = RQ_STASH_SHARED then
    SendAnswer(r, l, ANS_COMP, AS_I, false);
    if keep then
      StartStash(l, AS_S, false);
      if !hit then
        Allocate(l);
        StashSharedUnique(l);
      elsif sf.state != DIR_SC then
        -- the owner keeps at most S, so it is written as a sharer at once
        o := sf.owner;
        SnoopTracker(o, l, SNP_SHARED, o);
        sf.state := DIR_SC;
        undefine sf.owner;
        sf.sharers[o] := true;
      endif;
    endif;

  elsif op = RQ_UPGRADE & Hit(l) & Named(r) then
    txn[l].need_ack := true;
    if IsOwner(r) then
      txn[l].grant := AS_M;
    else
      txn[l].grant := AS_E;
    endif;
    for a: Agent do
      if a != r & Named(a) & Snoopable(a) then
        SnoopTracker(a, l, SNP_UNIQUE, a);
      endif;
    endfor;
    txn[l].finish := FIN_COMP_UPGRADE;
    SetUnique(r);

  else
    -- ReadUnique, or an Upgrade whose requester is not named
    txn[l].need_ack := true;
    if !Hit(l) then
      Allocate(l);
      SetUnique(r);
      SendAnswer(r, l, ANS_COMP_DATA, AS_E, mem_fresh[l]);
    else
      if (sf.state = DIR_SD | sf.state = DIR_UX) & sf.owner != r & OnlyOwner() & !Named(r) then
        SnoopTracker(sf.owner, l, SNP_UNIQUE_FWD, r);
        txn[l].fwd_sent := true;
      else
        for a: Agent do
          if Named(a) & Snoopable(a) then
            SnoopTracker(a, l, SNP_UNIQUE, a);
          endif;
        endfor;
      endif;
      txn[l].finish := FIN_DATA_E;
      SetUnique(r);
    endif;
  endif;
end;

-- HOME: COMPLETION

function SnoopsDone(l: Line): boolean;
begin
  for a: Agent do
    if txn[l].waiting[a] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure HomeData(l: Line; state: AgentState);
var fresh: boolean;
begin
  if txn[l].snoop_data then
    fresh := txn[l].snoop_fresh;
  else
    fresh := mem_fresh[l];
  endif;
  SendAnswer(txn[l].requester, l, ANS_COMP_DATA, state, fresh);
end;

procedure CompletionPass(l: Line);
var o: Agent;
begin
  o := sf.owner;
  switch txn[l].owner_kept
  case AS_S:
    sf.state := DIR_SC;
    undefine sf.owner;
    sf.sharers[o] := true;
  case AS_O:
  case AS_I:
    RemoveAgent(o);
  else
    error "owner kept a state SNP_SHARED_FWD does not allow";
  endswitch;
end;

-- STASH

function StashData(l: Line): boolean;
begin
  if txn[l].snoop_data then
    return txn[l].snoop_fresh;
  endif;
  return mem_fresh[l];
end;

procedure StashDeclined(l: Line);
begin
  if txn[l].stash_unique then
    assert Hit(l) & sf.state = DIR_UX & sf.owner = txn[l].target "declined stash lost its entry";
    ClearEntry();
  endif;
  if txn[l].write_held then
    mem_fresh[l] := txn[l].write_fresh;
    txn[l].write_held := false;
    undefine txn[l].write_fresh;
  endif;
  txn[l].stash := STASH_NONE;
end;

procedure StashAccepted(l: Line);
var t: Agent;
begin
  t := txn[l].target;
  if !txn[l].stash_unique then
    assert Hit(l) & sf.state = DIR_SC "accepted shared stash without an SC entry";
    sf.sharers[t] := true;
  endif;
  txn[l].stash := STASH_ACCEPTED;
  if txn[l].op != RQ_WRITE_STASH then
    SendAnswer(t, l, ANS_COMP_DATA, txn[l].stash_grant, StashData(l));
  elsif txn[l].write_held then
    SendAnswer(t, l, ANS_COMP_DATA, AS_M, txn[l].write_fresh);
    txn[l].write_held := false;
    undefine txn[l].write_fresh;
  endif;
end;

-- An offer to a target that is no longer snoopable is not sent, and the home answers it as a decline
procedure SendOffer(l: Line);
var t: Agent;
begin
  t := txn[l].target;
  if Snoopable(t) then
    if txn[l].op = RQ_STASH_SHARED then
      SendSnoop(t, l, SNP_STASH_SHARED, FROM_TRACKER, t);
    else
      SendSnoop(t, l, SNP_STASH_UNIQUE, FROM_TRACKER, t);
    endif;
    txn[l].stash := STASH_OFFERED;
  else
    StashDeclined(l);
  endif;
end;

procedure Finalize(l: Line);
begin
  if txn[l].shared_fwd then
    assert Hit(l) & sf.state = DIR_SD "completion pass lost its entry";
    CompletionPass(l);
    txn[l].shared_fwd := false;
  endif;
  switch txn[l].finish
  case FIN_DATA_S:
    if !txn[l].forwarded then
      HomeData(l, AS_S);
    endif;
  case FIN_DATA_E:
    if !(txn[l].fwd_sent & txn[l].forwarded) then
      HomeData(l, AS_E);
    endif;
  case FIN_COMP_UPGRADE:
    SendAnswer(txn[l].requester, l, ANS_COMP, txn[l].grant, false);
  case FIN_COMP:
    SendAnswer(txn[l].requester, l, ANS_COMP, AS_I, false);
  case FIN_DBID:
    SendAnswer(txn[l].requester, l, ANS_COMP_DBID, AS_I, false);
  endswitch;
  txn[l].finish := FIN_NONE;
end;

procedure ClearTxn(l: Line);
begin
  undefine txn[l];
  txn[l].phase := PH_IDLE;
end;

procedure StartTxn(l: Line; r: Agent; op: ReqOp; t: Agent);
begin
  undefine txn[l];
  txn[l].phase := PH_LOOKUP;
  txn[l].op := op;
  txn[l].requester := r;
  if StashRequest(op) then
    txn[l].target := t;
  endif;
  txn[l].stash := STASH_NONE;
  txn[l].need_write_data := false;
  txn[l].write_held := false;
  txn[l].holds_way := false;
  for a: Agent do
    txn[l].waiting[a] := false;
  endfor;
  txn[l].fwd_sent := false;
  txn[l].forwarded := false;
  txn[l].shared_fwd := false;
  txn[l].snoop_data := false;
  txn[l].finish := FIN_NONE;
  txn[l].need_ack := false;
  txn[l].need_evict_data := false;
end;

procedure RemoveFromChain(l: Line; k: ChainIndex);
begin
  for i: ChainIndex do
    if i >= k & i < chain_count[l] - 1 then
      chain[l][i] := chain[l][i + 1];
    endif;
  endfor;
  undefine chain[l][chain_count[l] - 1];
  chain_count[l] := chain_count[l] - 1;
end;

procedure CompleteTxn(l: Line);
begin
  ClearTxn(l);
  if chain_count[l] > 0 then
    StartTxn(l, chain[l][0].requester, chain[l][0].op, chain[l][0].target);
    RemoveFromChain(l, 0);
  endif;
end;

procedure Lookup(l: Line);
var r: Agent;
    op: ReqOp;
begin
  r := txn[l].requester;
  op := txn[l].op;
  txn[l].phase := PH_WAIT;
  LookupDecide(l, r, op);
  if SnoopsDone(l) & (txn[l].finish != FIN_NONE | txn[l].shared_fwd) then
    Finalize(l);
  endif;
end;

-- AGENT: SNOOPS

procedure Forward(a: Agent; l: Line; target: Agent; state: AgentState; fresh: boolean);
begin
  SendAnswer(target, l, ANS_COMP_DATA, state, fresh);
end;

procedure AgentSnoop(a: Agent; l: Line);
var s: SnpMsg;
    dirty: boolean;
    fresh: boolean;
begin
  s := snp_net[a][l];
  undefine snp_net[a][l];
  snp_net[a][l].valid := false;

  if agent[a][l].eb != EB_NONE then
    -- answer from the eviction buffer, which ends in EB_I
    dirty := agent[a][l].eb = EB_M | agent[a][l].eb = EB_O;
    fresh := agent[a][l].eb_fresh;
    if agent[a][l].eb = EB_I then
      SendUp(a, l, UP_SNP_RESP, s.source, AS_I, false, false, false);
    elsif s.op = SNP_SHARED_FWD | s.op = SNP_UNIQUE_FWD then
      if s.op = SNP_SHARED_FWD then
        Forward(a, l, s.fwd, AS_S, fresh);
      else
        Forward(a, l, s.fwd, AS_E, fresh);
      endif;
      if dirty then
        SendUp(a, l, UP_SNP_RESP_DATA, s.source, AS_I, true, true, fresh);
      else
        SendUp(a, l, UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
      endif;
    elsif dirty then
      SendUp(a, l, UP_SNP_RESP_DATA, s.source, AS_I, false, true, fresh);
    else
      SendUp(a, l, UP_SNP_RESP, s.source, AS_I, false, false, false);
    endif;
    agent[a][l].eb := EB_I;
    undefine agent[a][l].eb_fresh;
    return;
  endif;

  -- an agent in I has no data bit
  if agent[a][l].state != AS_I then
    fresh := agent[a][l].fresh;
  endif;
  switch agent[a][l].state
  case AS_I:
    SendUp(a, l, UP_SNP_RESP, s.source, AS_I, false, false, false);
  case AS_M, AS_O:
    switch s.op
    case SNP_SHARED:
      agent[a][l].state := AS_S;
      SendUp(a, l, UP_SNP_RESP_DATA, s.source, AS_S, false, true, fresh);
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      agent[a][l].state := AS_I;
      undefine agent[a][l].fresh;
      SendUp(a, l, UP_SNP_RESP_DATA, s.source, AS_I, false, true, fresh);
    case SNP_SHARED_FWD:
      agent[a][l].state := AS_O;
      Forward(a, l, s.fwd, AS_S, fresh);
      SendUp(a, l, UP_SNP_RESP_FWDED, s.source, AS_O, true, false, false);
    case SNP_UNIQUE_FWD:
      agent[a][l].state := AS_I;
      undefine agent[a][l].fresh;
      Forward(a, l, s.fwd, AS_M, fresh);
      SendUp(a, l, UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
    endswitch;
  case AS_E, AS_S:
    switch s.op
    case SNP_SHARED:
      agent[a][l].state := AS_S;
      SendUp(a, l, UP_SNP_RESP, s.source, AS_S, false, false, false);
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      agent[a][l].state := AS_I;
      undefine agent[a][l].fresh;
      SendUp(a, l, UP_SNP_RESP, s.source, AS_I, false, false, false);
    case SNP_SHARED_FWD:
      agent[a][l].state := AS_S;
      Forward(a, l, s.fwd, AS_S, fresh);
      SendUp(a, l, UP_SNP_RESP_FWDED, s.source, AS_S, true, false, false);
    case SNP_UNIQUE_FWD:
      agent[a][l].state := AS_I;
      undefine agent[a][l].fresh;
      Forward(a, l, s.fwd, AS_E, fresh);
      SendUp(a, l, UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
    endswitch;
  endswitch;
end;

-- AGENT: WRITE

procedure MakeOthersStale(w: Agent; l: Line);
begin
  mem_fresh[l] := false;
  if txn[l].phase != PH_IDLE & txn[l].snoop_data then
    txn[l].snoop_fresh := false;
  endif;
  if txn[l].phase != PH_IDLE & txn[l].write_held then
    txn[l].write_fresh := false;
  endif;
  for a: Agent do
    if a != w then
      if agent[a][l].state != AS_I then
        agent[a][l].fresh := false;
      endif;
      if agent[a][l].eb != EB_NONE & agent[a][l].eb != EB_I then
        agent[a][l].eb_fresh := false;
      endif;
    endif;
    if ans_net[a][l].op = ANS_COMP_DATA then
      ans_net[a][l].fresh := false;
    endif;
    if (up_net[a][l].op = UP_SNP_RESP_DATA | up_net[a][l].op = UP_EVICT_DATA | up_net[a][l].op = UP_WRITE_DATA)
       & up_net[a][l].has_data then
      up_net[a][l].fresh := false;
    endif;
  endfor;
end;

-- HOME: ADMISSION

-- The REQ port order is the admission order, so a request is admitted as it is sent. A fresh
-- request that is not refused may be retried instead, once per run, and the retry spends one more
-- request of the run. Capacity is not modelled, so a grant may follow at any time.
procedure Admit(a: Agent; l: Line; op: ReqOp; t: Agent; fresh: boolean; retry: boolean);
var evict: boolean;
begin
  if fresh then
    requests_left := requests_left - 1;
  endif;
  evict := op = RQ_EVICT_CLEAN | op = RQ_EVICT_DIRTY;
  if mode[a] = MODE_OFFLINE | (mode[a] != MODE_ONLINE & !evict) then
    SendAnswer(a, l, ANS_COMP_ERR, AS_I, false);
  elsif fresh & retry then
    requests_left := requests_left - 1;
    retry_used := true;
    home_retried[a][l] := true;
    SendAnswer(a, l, ANS_RETRY_ACK, AS_I, false);
  elsif txn[l].phase = PH_IDLE then
    StartTxn(l, a, op, t);
  else
    assert chain_count[l] < ChainMax "line chain overflow";
    chain[l][chain_count[l]].requester := a;
    chain[l][chain_count[l]].op := op;
    if StashRequest(op) then
      chain[l][chain_count[l]].target := t;
    endif;
    chain_count[l] := chain_count[l] + 1;
  endif;
end;

-- START

startstate
  for a: Agent do
    for l: Line do
      undefine agent[a][l];
      agent[a][l].state := AS_I;
      agent[a][l].pending := RQ_NONE;
      agent[a][l].retried := false;
      agent[a][l].eb := EB_NONE;
      home_retried[a][l] := false;
      undefine snp_net[a][l];
      snp_net[a][l].valid := false;
      undefine ans_net[a][l];
      ans_net[a][l].op := ANS_NONE;
      undefine up_net[a][l];
      up_net[a][l].op := UP_NONE;
    endfor;
    mode[a] := MODE_ONLINE;
  endfor;
  undefine sf;
  ClearEntry();
  for l: Line do
    mem_fresh[l] := true;
    ClearTxn(l);
    undefine chain[l];
    chain_count[l] := 0;
    undefine victim_bi[l];
    undefine offline_bi[l];
    victim_bi[l].active := false;
    offline_bi[l].active := false;
    sweep_wait_victim[l] := false;
    for a: Agent do
      victim_bi[l].waiting[a] := false;
      offline_bi[l].waiting[a] := false;
    endfor;
  endfor;
  undefine sweep_handled;
  requests_left := MaxRequests;
  stash_used := false;
  offline_used := false;
  retry_used := false;
end;

-- AGENT RULES

function CanIssue(): boolean;
var n: 0..NumAgents * NumLines;
begin
  n := 0;
  for a: Agent do
    for l: Line do
      if agent[a][l].pending != RQ_NONE & agent[a][l].pending != RQ_STASH_ACCEPTED then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n < MaxPending & requests_left > 0;
end;

function CleanState(s: AgentState): AgentState;
begin
  if s = AS_M then
    return AS_E;
  endif;
  return AS_S;
end;

-- a retired agent sends nothing until it is brought online again
function Quiet(a: Agent): boolean;
begin
  return mode[a] = MODE_OFFLINE;
end;

ruleset a: Agent; l: Line; retry: boolean do

  rule "agent load miss"
    agent[a][l].state = AS_I & agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    agent[a][l].pending := RQ_READ_SHARED;
    Admit(a, l, RQ_READ_SHARED, a, true, retry);
  end;

  rule "agent store miss"
    agent[a][l].state = AS_I & agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    agent[a][l].pending := RQ_READ_UNIQUE;
    Admit(a, l, RQ_READ_UNIQUE, a, true, retry);
  end;

  rule "agent upgrade"
    (agent[a][l].state = AS_S | agent[a][l].state = AS_O) & agent[a][l].pending = RQ_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    agent[a][l].pending := RQ_UPGRADE;
    Admit(a, l, RQ_UPGRADE, a, true, retry);
  end;

  rule "agent write"
    !retry & (agent[a][l].state = AS_E | (agent[a][l].state = AS_M & mem_fresh[l]))
    & (agent[a][l].pending = RQ_NONE | agent[a][l].pending = RQ_WRITE_CLEAN)
  ==>
  begin
    agent[a][l].state := AS_M;
    agent[a][l].fresh := true;
    MakeOthersStale(a, l);
  end;

  rule "agent evict"
    agent[a][l].state != AS_I & agent[a][l].pending = RQ_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    switch agent[a][l].state
    case AS_S:
      agent[a][l].eb := EB_S;
      agent[a][l].pending := RQ_EVICT_CLEAN;
    case AS_E:
      agent[a][l].eb := EB_E;
      agent[a][l].pending := RQ_EVICT_CLEAN;
    case AS_M:
      agent[a][l].eb := EB_M;
      agent[a][l].pending := RQ_EVICT_DIRTY;
    case AS_O:
      agent[a][l].eb := EB_O;
      agent[a][l].pending := RQ_EVICT_DIRTY;
    endswitch;
    agent[a][l].eb_fresh := agent[a][l].fresh;
    agent[a][l].state := AS_I;
    undefine agent[a][l].fresh;
    Admit(a, l, agent[a][l].pending, a, true, retry);
  end;

  rule "agent write clean"
    (agent[a][l].state = AS_M | agent[a][l].state = AS_O) & agent[a][l].pending = RQ_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    agent[a][l].pending := RQ_WRITE_CLEAN;
    Admit(a, l, RQ_WRITE_CLEAN, a, true, retry);
  end;

  rule "agent clean invalid"
    agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & (!retry | (!retry_used & requests_left > 1))
  ==>
  begin
    agent[a][l].pending := RQ_CLEAN_INVALID;
    Admit(a, l, RQ_CLEAN_INVALID, a, true, retry);
  end;

end;

-- A write stash is sent from I, a StashOnce from any state. A run holds one stash, and the stash
-- spends one more request of the run, so that runs with a stash keep within the time limit.
ruleset a: Agent; l: Line; retry: boolean; t: Agent do

  rule "agent write stash"
    agent[a][l].state = AS_I & agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & !stash_used & requests_left > 1
    & (!retry | (!retry_used & requests_left > 2))
  ==>
  begin
    stash_used := true;
    requests_left := requests_left - 1;
    agent[a][l].pending := RQ_WRITE_STASH;
    agent[a][l].target := t;
    Admit(a, l, RQ_WRITE_STASH, t, true, retry);
  end;

  rule "agent stash once shared"
    agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & !stash_used & requests_left > 1
    & (!retry | (!retry_used & requests_left > 2))
  ==>
  begin
    stash_used := true;
    requests_left := requests_left - 1;
    agent[a][l].pending := RQ_STASH_SHARED;
    agent[a][l].target := t;
    Admit(a, l, RQ_STASH_SHARED, t, true, retry);
  end;

  rule "agent stash once unique"
    agent[a][l].pending = RQ_NONE & agent[a][l].eb = EB_NONE
    & CanIssue() & !Quiet(a) & !stash_used & requests_left > 1
    & (!retry | (!retry_used & requests_left > 2))
  ==>
  begin
    stash_used := true;
    requests_left := requests_left - 1;
    agent[a][l].pending := RQ_STASH_UNIQUE;
    agent[a][l].target := t;
    Admit(a, l, RQ_STASH_UNIQUE, t, true, retry);
  end;

end;

function StashOffer(s: SnpMsg): boolean;
begin
  return s.valid & (s.op = SNP_STASH_SHARED | s.op = SNP_STASH_UNIQUE);
end;

ruleset a: Agent; l: Line do

  rule "agent takes snoop"
    snp_net[a][l].valid & !StashOffer(snp_net[a][l])
  ==>
  begin
    AgentSnoop(a, l);
  end;

  -- A target that holds the line, has it in its EB or has a request outstanding for it must decline
  rule "agent accepts stash"
    StashOffer(snp_net[a][l])
    & agent[a][l].state = AS_I & agent[a][l].eb = EB_NONE & agent[a][l].pending = RQ_NONE
  ==>
  begin
    undefine snp_net[a][l];
    snp_net[a][l].valid := false;
    agent[a][l].pending := RQ_STASH_ACCEPTED;
    SendUp(a, l, UP_STASH_ACCEPT, FROM_TRACKER, AS_I, false, false, false);
  end;

  rule "agent declines stash"
    StashOffer(snp_net[a][l])
  ==>
  begin
    undefine snp_net[a][l];
    snp_net[a][l].valid := false;
    SendUp(a, l, UP_STASH_DECLINE, FROM_TRACKER, AS_I, false, false, false);
  end;

  rule "agent takes answer"
    ans_net[a][l].op != ANS_NONE
  ==>
  var m: AnsMsg;
  begin
    m := ans_net[a][l];
    undefine ans_net[a][l];
    ans_net[a][l].op := ANS_NONE;
    switch m.op
    case ANS_COMP_DATA:
      assert agent[a][l].pending = RQ_READ_SHARED | agent[a][l].pending = RQ_READ_UNIQUE
             | agent[a][l].pending = RQ_UPGRADE | agent[a][l].pending = RQ_STASH_ACCEPTED
             "data without a read, upgrade or accepted stash";
      agent[a][l].state := m.state;
      agent[a][l].fresh := m.fresh;
      agent[a][l].pending := RQ_NONE;
      SendUp(a, l, UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
    case ANS_COMP:
      if agent[a][l].pending = RQ_UPGRADE then
        assert agent[a][l].state = AS_S | agent[a][l].state = AS_O "upgrade granted without a copy";
        agent[a][l].state := m.state;
        agent[a][l].pending := RQ_NONE;
        SendUp(a, l, UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
      elsif agent[a][l].pending = RQ_CLEAN_INVALID | StashOnce(agent[a][l].pending) then
        agent[a][l].pending := RQ_NONE;
        undefine agent[a][l].target;
      elsif agent[a][l].pending = RQ_WRITE_CLEAN then
        agent[a][l].pending := RQ_NONE;
      else
        assert agent[a][l].pending = RQ_EVICT_CLEAN | agent[a][l].pending = RQ_EVICT_DIRTY
               "completion without a request";
        agent[a][l].eb := EB_NONE;
        undefine agent[a][l].eb_fresh;
        agent[a][l].pending := RQ_NONE;
      endif;
    case ANS_COMP_DBID:
      assert agent[a][l].pending = RQ_EVICT_DIRTY | agent[a][l].pending = RQ_WRITE_STASH
             | agent[a][l].pending = RQ_WRITE_CLEAN
             "data buffer id without EvictDirty or a write";
      if agent[a][l].pending = RQ_WRITE_STASH then
        -- the write takes effect as its data leaves
        MakeOthersStale(a, l);
        SendUp(a, l, UP_WRITE_DATA, FROM_TRACKER, AS_I, false, true, true);
        undefine agent[a][l].target;
      elsif agent[a][l].pending = RQ_WRITE_CLEAN then
        -- the byte enables follow the state at this step, and the line stays cached clean
        if agent[a][l].state = AS_M | agent[a][l].state = AS_O then
          SendUp(a, l, UP_EVICT_DATA, FROM_TRACKER, AS_I, false, true, agent[a][l].fresh);
          agent[a][l].state := CleanState(agent[a][l].state);
        else
          SendUp(a, l, UP_EVICT_DATA, FROM_TRACKER, AS_I, false, false, false);
        endif;
      elsif agent[a][l].eb = EB_M | agent[a][l].eb = EB_O then
        SendUp(a, l, UP_EVICT_DATA, FROM_TRACKER, AS_I, false, true, agent[a][l].eb_fresh);
      else
        assert agent[a][l].eb = EB_I "eviction data asked from a clean buffer";
        SendUp(a, l, UP_EVICT_DATA, FROM_TRACKER, AS_I, false, false, false);
      endif;
      agent[a][l].eb := EB_NONE;
      undefine agent[a][l].eb_fresh;
      agent[a][l].pending := RQ_NONE;
    case ANS_RETRY_ACK:
      assert agent[a][l].pending != RQ_NONE & !agent[a][l].retried "retry without a request";
      agent[a][l].retried := true;
    case ANS_CREDIT_GRANT:
      assert agent[a][l].retried "credit grant without a retried request";
      agent[a][l].retried := false;
      Admit(a, l, agent[a][l].pending, agent[a][l].target, false, false);
    case ANS_COMP_ERR:
      assert agent[a][l].pending != RQ_NONE "error without a request";
      agent[a][l].eb := EB_NONE;
      undefine agent[a][l].eb_fresh;
      agent[a][l].pending := RQ_NONE;
      undefine agent[a][l].target;
    endswitch;
  end;

end;

-- HOME RULES

ruleset a: Agent; l: Line do

  -- Every retried request gets a grant, whatever the mode of its agent
  rule "home sends credit grant"
    home_retried[a][l] & ans_net[a][l].op = ANS_NONE
  ==>
  begin
    home_retried[a][l] := false;
    SendAnswer(a, l, ANS_CREDIT_GRANT, AS_I, false);
  end;

  rule "home takes agent message"
    up_net[a][l].op != UP_NONE
  ==>
  var m: UpMsg;
  begin
    m := up_net[a][l];
    undefine up_net[a][l];
    up_net[a][l].op := UP_NONE;
    switch m.op
    case UP_COMP_ACK:
      if txn[l].phase = PH_WAIT & txn[l].stash = STASH_ACCEPTED & txn[l].target = a then
        txn[l].stash := STASH_NONE;
      else
        assert txn[l].phase = PH_WAIT & txn[l].requester = a & txn[l].need_ack "unexpected CompAck";
        txn[l].need_ack := false;
      endif;
    case UP_WRITE_DATA:
      assert txn[l].phase = PH_WAIT & txn[l].requester = a & txn[l].need_write_data "unexpected write data";
      txn[l].need_write_data := false;
      switch txn[l].stash
      case STASH_ACCEPTED:
        -- the target holds the only copy, so memory is not written
        SendAnswer(txn[l].target, l, ANS_COMP_DATA, AS_M, m.fresh);
      case STASH_WAIT, STASH_OFFERED:
        txn[l].write_held := true;
        txn[l].write_fresh := m.fresh;
      case STASH_NONE:
        mem_fresh[l] := m.fresh;
      endswitch;
    case UP_STASH_ACCEPT:
      assert txn[l].phase = PH_WAIT & txn[l].stash = STASH_OFFERED & txn[l].target = a "unexpected accept";
      StashAccepted(l);
    case UP_STASH_DECLINE:
      assert txn[l].phase = PH_WAIT & txn[l].stash = STASH_OFFERED & txn[l].target = a "unexpected decline";
      StashDeclined(l);
    case UP_EVICT_DATA:
      assert txn[l].phase = PH_WAIT & txn[l].requester = a & txn[l].need_evict_data "unexpected eviction data";
      if m.has_data then
        mem_fresh[l] := m.fresh;
      endif;
      txn[l].need_evict_data := false;
    else
      if m.op = UP_SNP_RESP_DATA & m.has_data then
        mem_fresh[l] := m.fresh;
      endif;
      switch m.source
      case FROM_TRACKER:
        assert txn[l].phase = PH_WAIT & txn[l].waiting[a] "unexpected snoop response";
        txn[l].waiting[a] := false;
        if m.forwarded then
          txn[l].forwarded := true;
        endif;
        if m.op = UP_SNP_RESP_DATA & m.has_data then
          txn[l].snoop_data := true;
          txn[l].snoop_fresh := m.fresh;
        endif;
        if txn[l].shared_fwd then
          txn[l].owner_kept := m.kept;
        endif;
        if SnoopsDone(l) then
          Finalize(l);
        endif;
      case FROM_VICTIM:
        assert victim_bi[l].active & victim_bi[l].waiting[a] "unexpected victim response";
        victim_bi[l].waiting[a] := false;
        victim_bi[l].active := exists b: Agent do victim_bi[l].waiting[b] endexists;
        if !victim_bi[l].active then
          sweep_wait_victim[l] := false;
        endif;
      case FROM_OFFLINE:
        assert offline_bi[l].active & offline_bi[l].waiting[a] "unexpected offline response";
        offline_bi[l].waiting[a] := false;
        offline_bi[l].active := exists b: Agent do offline_bi[l].waiting[b] endexists;
      endswitch;
    endswitch;
  end;

end;

ruleset l: Line do

  rule "home lookup"
    CanLookup(l)
  ==>
  begin
    Lookup(l);
  end;

  -- A stash never offers from its first pass, which may be stale. The offer pass is a step of its own
  -- once the first pass has stood and its snoops are answered, also when it sent none.
  rule "home offer pass"
    txn[l].phase = PH_WAIT & txn[l].stash = STASH_WAIT & SnoopsDone(l)
    & txn[l].finish = FIN_NONE & !txn[l].shared_fwd
  ==>
  begin
    SendOffer(l);
  end;

  rule "home completes"
    txn[l].phase = PH_WAIT & SnoopsDone(l) & txn[l].finish = FIN_NONE & !txn[l].shared_fwd
    & !txn[l].need_ack & !txn[l].need_evict_data & txn[l].stash = STASH_NONE & !txn[l].need_write_data
  ==>
  begin
    CompleteTxn(l);
  end;

end;

-- A line without an entry names no agent, so every EvictClean, EvictDirty and WriteClean behind a
-- head that waits for a way is stale and is answered at once. The head's own back-invalidation is
-- no way wait, because its snoops may still be on their way to these agents.
function WriteBack(op: ReqOp): boolean;
begin
  return op = RQ_EVICT_CLEAN | op = RQ_EVICT_DIRTY | op = RQ_WRITE_CLEAN;
end;

ruleset l: Line; k: ChainIndex do

  rule "home answers a write-back behind a waiting miss"
    k < chain_count[l] & WaitsForWay(l) & WriteBack(chain[l][k].op)
  ==>
  begin
    SendAnswer(chain[l][k].requester, l, ANS_COMP, AS_I, false);
    RemoveFromChain(l, k);
  end;

end;

-- RECONFIGURATION

function AgentInstalling(a: Agent): boolean;
begin
  for l: Line do
    if txn[l].phase != PH_IDLE & txn[l].requester = a & Allocates(txn[l].op) then
      return true;
    endif;
    for i: ChainIndex do
      if i < chain_count[l] then
        if chain[l][i].requester = a & Allocates(chain[l][i].op) then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function AgentBusy(a: Agent): boolean;
begin
  for l: Line do
    if txn[l].phase != PH_IDLE & txn[l].requester = a then
      return true;
    endif;
    for i: ChainIndex do
      if i < chain_count[l] then
        if chain[l][i].requester = a then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

function OfflineBusy(): boolean;
begin
  for a: Agent do
    if mode[a] = MODE_DRAINING | mode[a] = MODE_SWEEP then
      return true;
    endif;
  endfor;
  return false;
end;

ruleset a: Agent do

  -- The commit spends one request of the run. Runs with an offline operation then hold at most
  -- three requests, which keeps the model well inside the time limit of make model.
  rule "commit agent offline"
    mode[a] = MODE_ONLINE & !OfflineBusy() & !offline_used & requests_left > 0
  ==>
  begin
    mode[a] := MODE_DRAINING;
    offline_used := true;
    requests_left := requests_left - 1;
  end;

  rule "offline sweep starts"
    mode[a] = MODE_DRAINING & !AgentInstalling(a)
  ==>
  begin
    mode[a] := MODE_SWEEP;
    sweep_handled := false;
  end;

  rule "offline sweep visits the set"
    mode[a] = MODE_SWEEP & !sweep_handled
    -- a busy way stays pending even when it is invalid, because its transaction may still snoop
    & !(exists v: Line do Busy(v) endexists)
    & !(sf.valid & offline_bi[sf.line].active)
  ==>
  var v: Line;
  begin
    for l: Line do
      sweep_wait_victim[l] := victim_bi[l].active;
    endfor;
    if Named(a) then
      v := sf.line;
      SendSnoop(a, v, SNP_CLEAN_INVALID, FROM_OFFLINE, a);
      offline_bi[v].waiting[a] := true;
      offline_bi[v].active := true;
      RemoveAgent(a);
    endif;
    sweep_handled := true;
  end;

  rule "offline operation completes"
    mode[a] = MODE_SWEEP & sweep_handled & !AgentBusy(a)
    & !(exists l: Line do offline_bi[l].active | sweep_wait_victim[l] endexists)
  ==>
  begin
    mode[a] := MODE_OFFLINE;
    undefine sweep_handled;
  end;

  -- Only a quiet agent is brought online again, so that no request of an offline agent is answered
  -- by the return alone
  rule "commit agent online"
    mode[a] = MODE_OFFLINE & forall l: Line do agent[a][l].pending = RQ_NONE endforall
  ==>
  begin
    mode[a] := MODE_ONLINE;
  end;

end;

-- END OF A RUN

-- The run ends quiet once its requests are spent. This rule keeps that state from counting as stuck.
rule "run over"
  requests_left = 0 & !OfflineBusy()
  & forall l: Line do txn[l].phase = PH_IDLE endforall
  & forall a: Agent do forall l: Line do
      agent[a][l].pending = RQ_NONE & !snp_net[a][l].valid
      & ans_net[a][l].op = ANS_NONE & up_net[a][l].op = UP_NONE
    endforall endforall
==>
begin
end;

-- PROPERTIES

function ValidCopy(s: AgentState): boolean;
begin
  return s != AS_I;
end;

ruleset l: Line do

  invariant "single writer or multiple readers"
    forall a: Agent do
      (agent[a][l].state = AS_E | agent[a][l].state = AS_M) ->
        forall b: Agent do b != a -> !ValidCopy(agent[b][l].state) endforall
    endforall;

  invariant "at most one owner"
    forall a: Agent do
      agent[a][l].state = AS_O ->
        forall b: Agent do b != a -> agent[b][l].state != AS_O endforall
    endforall;

  invariant "inclusion"
    forall a: Agent do
      (ValidCopy(agent[a][l].state) | (agent[a][l].eb != EB_NONE & agent[a][l].eb != EB_I)) ->
        ((Hit(l) & Named(a)) | snp_net[a][l].valid
         | (agent[a][l].eb != EB_NONE & ans_net[a][l].op != ANS_NONE))
    endforall;

  -- The home takes eviction and WriteClean data only from the owner, which relies on this. The
  -- entry of a WriteClean is written before its RSP_COMP_DBID reaches the agent.
  invariant "a dirty copy is the owner"
    forall a: Agent do
      (agent[a][l].state = AS_M | agent[a][l].state = AS_O) ->
        ((Hit(l) & IsOwner(a)) | snp_net[a][l].valid
         | (agent[a][l].pending = RQ_WRITE_CLEAN & ans_net[a][l].op = ANS_COMP_DBID))
    endforall;

  invariant "cached data is the latest"
    forall a: Agent do
      ValidCopy(agent[a][l].state) -> agent[a][l].fresh
    endforall;

  invariant "dirty eviction buffer is the latest"
    forall a: Agent do
      (agent[a][l].eb = EB_M | agent[a][l].eb = EB_O) -> agent[a][l].eb_fresh
    endforall;

  invariant "data in flight is the latest"
    forall a: Agent do
      (ans_net[a][l].op = ANS_COMP_DATA -> ans_net[a][l].fresh)
      & ((up_net[a][l].op = UP_WRITE_DATA & up_net[a][l].has_data) -> up_net[a][l].fresh)
      -- a WriteClean writer may write again, or evict, before its data reaches the home
      & ((up_net[a][l].op = UP_EVICT_DATA & up_net[a][l].has_data)
         -> (up_net[a][l].fresh | agent[a][l].state = AS_M | agent[a][l].eb = EB_M))
      -- a requester that got E by a unique forward may write before the old dirty data reaches the home
      & ((up_net[a][l].op = UP_SNP_RESP_DATA & !up_net[a][l].forwarded) -> up_net[a][l].fresh)
    endforall;

  invariant "write data held for a stash is the latest"
    txn[l].phase = PH_WAIT & txn[l].write_held -> txn[l].write_fresh;

  invariant "memory is the latest when no dirty copy exists"
    (forall a: Agent do
       agent[a][l].state != AS_M & agent[a][l].state != AS_O
       & agent[a][l].eb != EB_M & agent[a][l].eb != EB_O
       & !((up_net[a][l].op = UP_SNP_RESP_DATA | up_net[a][l].op = UP_EVICT_DATA | up_net[a][l].op = UP_WRITE_DATA)
           & up_net[a][l].has_data)
       & !(ans_net[a][l].op = ANS_COMP_DATA & ans_net[a][l].state = AS_M)
     endforall
     & !(txn[l].phase = PH_WAIT & txn[l].write_held)) -> mem_fresh[l];

end;

invariant "offline agent holds nothing"
  forall a: Agent do
    mode[a] = MODE_OFFLINE ->
      forall l: Line do
        agent[a][l].state = AS_I & agent[a][l].eb != EB_M & agent[a][l].eb != EB_O
      endforall
  endforall;
