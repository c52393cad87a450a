const
  NumLocal: 2;
  MaxRequests: 7;              -- requests sent in one run over all agents, a victim counting as one

type
  LAgent: scalarset(NumLocal);
  BPort: enum {BP_SOCKET, BP_REMOTE};  -- agents of the remote home: this socket and its own agent

  AgentState: enum {AS_I, AS_S, AS_E, AS_M, AS_O};
  EbState: enum {EB_NONE, EB_M, EB_O, EB_E, EB_S, EB_I};
  ReqOp: enum {RQ_NONE, RQ_READ_SHARED, RQ_READ_EXCL, RQ_READ_UNIQUE, RQ_UPGRADE, RQ_STORE_EXCL,
               RQ_EVICT_CLEAN, RQ_EVICT_DIRTY, RQ_WRITE_CLEAN, RQ_READ_ONCE, RQ_VICTIM};
  SnpOp: enum {SNP_SHARED, SNP_CLEAN_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_SHARED_FWD,
               SNP_UNIQUE_FWD};
  SnpSource: enum {FROM_TRACKER, FROM_LINK};
  AnsOp: enum {ANS_NONE, ANS_COMP, ANS_COMP_DBID, ANS_COMP_ERR, ANS_COMP_DATA, ANS_EXCL_FAIL};
  UpOp: enum {UP_NONE, UP_SNP_RESP, UP_SNP_RESP_FWDED, UP_SNP_RESP_DATA, UP_COMP_ACK, UP_EVICT_DATA,
              UP_WRITE_DATA};
  DirState: enum {DIR_SC, DIR_SD, DIR_UX};
  Socket: enum {SK_I, SK_S, SK_U};
  Phase: enum {PH_IDLE, PH_LOOKUP, PH_LINK, PH_WAIT, PH_LINK_WRITE};
  Finish: enum {FIN_NONE, FIN_DATA_S, FIN_DATA_E, FIN_COMP_UPGRADE, FIN_COMP};
  LinkSnoopPhase: enum {LS_NONE, LS_QUEUED, LS_WAIT};
  HomePhase: enum {BH_IDLE, BH_SNOOP, BH_ACK, BH_DATA};

  AgentLine: record
    state: AgentState;
    fresh: boolean;             -- data equals the latest written value
    pending: ReqOp;
    eb: EbState;
    eb_fresh: boolean;
  end;

  SnpMsg: record
    valid: boolean;
    op: SnpOp;
    source: SnpSource;
    fwd: LAgent;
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
    state: DirState;
    owner: LAgent;
    sharers: array [LAgent] of boolean;
  end;

  Txn: record
    phase: Phase;
    op: ReqOp;
    requester: LAgent;
    waiting: array [LAgent] of boolean;
    fwd_sent: boolean;
    forwarded: boolean;
    shared_fwd: boolean;        -- completion pass after SNP_SHARED_FWD
    owner_kept: AgentState;
    finish: Finish;
    grant: AgentState;
    need_ack: boolean;
    need_evict_data: boolean;
    need_write_data: boolean;
    link_op: ReqOp;             -- link request in flight
    link_ack: boolean;          -- link CompAck follows the requester's
    line_valid: boolean;        -- slot holds the line
    line_fresh: boolean;
    dirty: boolean;             -- slot data not yet written to the remote home
    evict: boolean;             -- the socket gives the line up
  end;

  LinkSnoop: record
    phase: LinkSnoopPhase;
    op: SnpOp;
    waiting: array [LAgent] of boolean;
    has_data: boolean;
    fresh: boolean;
  end;

  ChainSlot: record
    requester: LAgent;
    op: ReqOp;
  end;

  HomeReq: record
    port: BPort;
    op: ReqOp;
  end;

  HomeTxn: record
    phase: HomePhase;
    port: BPort;
    op: ReqOp;
    waiting: array [BPort] of boolean;
    kept: array [BPort] of AgentState;
  end;

var
  -- PROXY SLICE
  agent: array [LAgent] of AgentLine;
  snp_net: array [LAgent] of SnpMsg;
  ans_net: array [LAgent] of AnsMsg;
  up_net: array [LAgent] of UpMsg;
  sf: Entry;
  socket: Socket;
  txn: Txn;
  chain: array [0..NumLocal - 1] of ChainSlot;
  chain_count: 0..NumLocal;
  lsnp: LinkSnoop;
  monitor: array [LAgent] of boolean;
  monitor_broken: array [LAgent] of boolean;  -- another agent wrote since the data of the last ReadExcl
  link_enabled: boolean;

  -- REMOTE HOME
  remote: AgentLine;
  bsnp: array [BPort] of SnpMsg;
  bans: array [BPort] of AnsMsg;
  bup: array [BPort] of UpMsg;
  bdir: array [BPort] of Socket;
  bmem_fresh: boolean;
  btxn: HomeTxn;
  bqueue: array [0..1] of HomeReq;
  bqueue_count: 0..2;

  requests_left: 0..MaxRequests;
  victim_used: boolean;

-- PROXY DIRECTORY

function IsOwner(a: LAgent): boolean;
begin
  return sf.valid & (sf.state = DIR_SD | sf.state = DIR_UX) & sf.owner = a;
end;

function Named(a: LAgent): boolean;
begin
  return sf.valid & (IsOwner(a) | sf.sharers[a]);
end;

function NoSharers(): boolean;
begin
  for a: LAgent do
    if sf.sharers[a] then
      return false;
    endif;
  endfor;
  return true;
end;

function OnlyOwner(): boolean;
begin
  for a: LAgent do
    if sf.sharers[a] & a != sf.owner then
      return false;
    endif;
  endfor;
  return true;
end;

procedure ClearEntry();
begin
  sf.valid := false;
  undefine sf.state;
  undefine sf.owner;
  for a: LAgent do
    sf.sharers[a] := false;
  endfor;
end;

procedure SetUnique(r: LAgent);
begin
  sf.valid := true;
  sf.state := DIR_UX;
  sf.owner := r;
  for a: LAgent do
    sf.sharers[a] := false;
  endfor;
end;

procedure AddSharer(r: LAgent);
begin
  if !sf.valid then
    sf.valid := true;
    sf.state := DIR_SC;
  endif;
  sf.sharers[r] := true;
end;

procedure RemoveAgent(a: LAgent);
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

-- The ghost bit matters only to an armed monitor or an open StoreExcl
procedure ClearMonitor(a: LAgent);
begin
  monitor[a] := false;
  if agent[a].pending != RQ_STORE_EXCL then
    monitor_broken[a] := false;
  endif;
end;

procedure ClearOtherMonitors(r: LAgent);
begin
  for a: LAgent do
    if a != r then
      ClearMonitor(a);
    endif;
  endfor;
end;

-- Writes at the remote home no longer reach the socket once it holds nothing
procedure SocketInvalid();
begin
  socket := SK_I;
  for a: LAgent do
    ClearMonitor(a);
  endfor;
end;

-- MESSAGE SENDS

procedure SendSnoop(a: LAgent; op: SnpOp; source: SnpSource; fwd: LAgent);
begin
  assert !snp_net[a].valid "two snoops for one agent in flight";
  snp_net[a].valid := true;
  snp_net[a].op := op;
  snp_net[a].source := source;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
    snp_net[a].fwd := fwd;
  endif;
end;

procedure SendAnswer(a: LAgent; op: AnsOp; state: AgentState; fresh: boolean);
begin
  assert ans_net[a].op = ANS_NONE "two answers for one agent in flight";
  ans_net[a].op := op;
  if op = ANS_COMP_DATA then
    ans_net[a].state := state;
    ans_net[a].fresh := fresh;
  elsif op = ANS_COMP & state != AS_I then
    ans_net[a].state := state;
  endif;
end;

procedure FillUp(var m: UpMsg; op: UpOp; source: SnpSource; kept: AgentState;
                 forwarded: boolean; has_data: boolean; fresh: boolean);
begin
  assert m.op = UP_NONE "two messages from one agent in flight";
  m.op := op;
  if op = UP_SNP_RESP | op = UP_SNP_RESP_FWDED | op = UP_SNP_RESP_DATA then
    m.source := source;
    m.kept := kept;
    m.forwarded := forwarded;
  endif;
  if op = UP_SNP_RESP_DATA | op = UP_EVICT_DATA | op = UP_WRITE_DATA then
    m.has_data := has_data;
    if has_data then
      m.fresh := fresh;
    endif;
  endif;
end;

procedure SendHomeSnoop(p: BPort; op: SnpOp);
begin
  assert !bsnp[p].valid "two remote snoops for one agent in flight";
  bsnp[p].valid := true;
  bsnp[p].op := op;
  bsnp[p].source := FROM_TRACKER;
end;

procedure SendHomeAnswer(p: BPort; op: AnsOp; state: AgentState; fresh: boolean);
begin
  assert bans[p].op = ANS_NONE "two remote answers for one agent in flight";
  bans[p].op := op;
  if op = ANS_COMP_DATA then
    bans[p].state := state;
    bans[p].fresh := fresh;
  elsif op = ANS_COMP & state != AS_I then
    bans[p].state := state;
  endif;
end;

-- REMOTE HOME

procedure HomeAdmit(p: BPort; op: ReqOp);
begin
  assert bqueue_count < 2 "remote home queue overflow";
  bqueue[bqueue_count].port := p;
  bqueue[bqueue_count].op := op;
  bqueue_count := bqueue_count + 1;
end;

function Other(p: BPort): BPort;
begin
  if p = BP_SOCKET then
    return BP_REMOTE;
  endif;
  return BP_SOCKET;
end;

function HomeSnoopsDone(): boolean;
begin
  return !btxn.waiting[BP_SOCKET] & !btxn.waiting[BP_REMOTE];
end;

procedure HomeSnoop(p: BPort; op: SnpOp);
begin
  SendHomeSnoop(p, op);
  btxn.waiting[p] := true;
  btxn.phase := BH_SNOOP;
end;

procedure HomeClear();
begin
  undefine btxn;
  btxn.phase := BH_IDLE;
end;

-- Grant after every snoop answer is in
procedure HomeGrant();
var p: BPort;
    q: BPort;
begin
  p := btxn.port;
  q := Other(p);
  switch btxn.op
  case RQ_READ_SHARED:
    if bdir[q] = SK_I then
      bdir[p] := SK_U;
      SendHomeAnswer(p, ANS_COMP_DATA, AS_E, bmem_fresh);
    else
      bdir[p] := SK_S;
      SendHomeAnswer(p, ANS_COMP_DATA, AS_S, bmem_fresh);
    endif;
    btxn.phase := BH_ACK;
  case RQ_READ_ONCE:
    SendHomeAnswer(p, ANS_COMP_DATA, AS_I, bmem_fresh);
    HomeClear();
  case RQ_UPGRADE:
    bdir[p] := SK_U;
    SendHomeAnswer(p, ANS_COMP, AS_E, false);
    btxn.phase := BH_ACK;
  case RQ_READ_UNIQUE:
    bdir[p] := SK_U;
    SendHomeAnswer(p, ANS_COMP_DATA, AS_E, bmem_fresh);
    btxn.phase := BH_ACK;
  endswitch;
end;

procedure HomeServe(p: BPort; op: ReqOp);
var q: BPort;
begin
  undefine btxn;
  btxn.port := p;
  btxn.op := op;
  btxn.waiting[BP_SOCKET] := false;
  btxn.waiting[BP_REMOTE] := false;
  q := Other(p);
  switch op
  case RQ_READ_SHARED:
    if bdir[q] = SK_U then
      HomeSnoop(q, SNP_SHARED);
    endif;
  case RQ_READ_ONCE:
    if bdir[q] = SK_U then
      HomeSnoop(q, SNP_CLEAN_SHARED);
    endif;
  case RQ_UPGRADE, RQ_READ_UNIQUE:
    -- an Upgrade from a port it does not name is a ReadUnique, and a named ReadUnique requester is snooped
    if op = RQ_UPGRADE & bdir[p] != SK_S then
      btxn.op := RQ_READ_UNIQUE;
    endif;
    if bdir[q] != SK_I then
      HomeSnoop(q, SNP_UNIQUE);
    endif;
    if btxn.op = RQ_READ_UNIQUE & bdir[p] != SK_I then
      HomeSnoop(p, SNP_UNIQUE);
    endif;
  case RQ_EVICT_CLEAN:
    bdir[p] := SK_I;
    SendHomeAnswer(p, ANS_COMP, AS_I, false);
    HomeClear();
    return;
  case RQ_EVICT_DIRTY, RQ_WRITE_CLEAN:
    if bdir[p] = SK_U then
      if op = RQ_EVICT_DIRTY then
        bdir[p] := SK_I;
      endif;
      SendHomeAnswer(p, ANS_COMP_DBID, AS_I, false);
      btxn.phase := BH_DATA;
    else
      if op = RQ_EVICT_DIRTY then
        bdir[p] := SK_I;
      endif;
      SendHomeAnswer(p, ANS_COMP, AS_I, false);
      HomeClear();
    endif;
    return;
  endswitch;
  if HomeSnoopsDone() then
    HomeGrant();
  endif;
end;

-- PROXY: LINK DECISION

function ReadOp(op: ReqOp): boolean;
begin
  return op = RQ_READ_SHARED | op = RQ_READ_EXCL;
end;

function UniqueOp(op: ReqOp): boolean;
begin
  return op = RQ_READ_UNIQUE | op = RQ_UPGRADE | op = RQ_STORE_EXCL;
end;

-- Upgrade, or a StoreExcl served as one
function UpgradeRow(r: LAgent; op: ReqOp): boolean;
begin
  return (op = RQ_UPGRADE | op = RQ_STORE_EXCL) & Named(r);
end;

-- The row forwards from the owner and takes no home data
function ForwardRow(r: LAgent; op: ReqOp): boolean;
begin
  if !sf.valid | sf.state = DIR_SC then
    return false;
  endif;
  if sf.owner = r then
    return false;
  endif;
  return ReadOp(op) | (OnlyOwner() & !Named(r));
end;

-- The link request a transaction needs before its first pass, given the entry as it stands. A row
-- that takes home data sends ReadOnce first, even where snoop data will replace it.
function LinkNeed(): ReqOp;
var r: LAgent;
    op: ReqOp;
    upgrade: boolean;
begin
  r := txn.requester;
  op := txn.op;
  if ReadOp(op) then
    if socket = SK_I then
      return RQ_READ_SHARED;
    endif;
    if !txn.line_valid & !ForwardRow(r, op) then
      return RQ_READ_ONCE;
    endif;
  elsif op = RQ_STORE_EXCL & !monitor[r] then
    return RQ_NONE;
  elsif UniqueOp(op) then
    upgrade := UpgradeRow(r, op);
    if socket = SK_I then
      return RQ_READ_UNIQUE;
    endif;
    if socket = SK_S then
      if upgrade then
        return RQ_UPGRADE;
      endif;
      return RQ_READ_UNIQUE;
    endif;
    if !txn.line_valid & !upgrade & !ForwardRow(r, op) then
      return RQ_READ_ONCE;
    endif;
  endif;
  return RQ_NONE;
end;

procedure SendLinkRequest(op: ReqOp);
begin
  txn.link_op := op;
  txn.phase := PH_LINK;
  HomeAdmit(BP_SOCKET, op);
end;

-- The grant of the requester is capped by what the socket holds
function Cap(g: AgentState): AgentState;
begin
  if socket != SK_U & g = AS_E then
    return AS_S;
  endif;
  return g;
end;

-- PROXY: FIRST PASS

procedure SnoopTracker(a: LAgent; op: SnpOp; fwd: LAgent);
begin
  SendSnoop(a, op, FROM_TRACKER, fwd);
  txn.waiting[a] := true;
end;

procedure LineData(a: LAgent; g: AgentState);
begin
  assert txn.line_valid "the proxy grants data it has not got";
  SendAnswer(a, ANS_COMP_DATA, g, txn.line_fresh);
end;

procedure LookupDecide();
var r: LAgent;
    op: ReqOp;
    o: LAgent;
    g: AgentState;
begin
  op := txn.op;
  if op = RQ_VICTIM then
    for a: LAgent do
      if Named(a) then
        SnoopTracker(a, SNP_CLEAN_INVALID, a);
      endif;
    endfor;
    ClearEntry();
    return;
  endif;

  r := txn.requester;

  -- a StoreExcl whose monitor a passing link snoop cleared keeps the socket's new state
  if op = RQ_STORE_EXCL & !monitor[r] then
    SendAnswer(r, ANS_EXCL_FAIL, AS_I, false);
    if txn.link_ack then
      FillUp(bup[BP_SOCKET], UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
      txn.link_ack := false;
    endif;
    return;
  endif;

  if op = RQ_EVICT_CLEAN then
    if Named(r) then
      RemoveAgent(r);
    endif;
    SendAnswer(r, ANS_COMP, AS_I, false);

  elsif op = RQ_EVICT_DIRTY then
    if IsOwner(r) then
      SendAnswer(r, ANS_COMP_DBID, AS_I, false);
      txn.need_evict_data := true;
      RemoveAgent(r);
    else
      if Named(r) then
        RemoveAgent(r);
      endif;
      SendAnswer(r, ANS_COMP, AS_I, false);
    endif;

  elsif op = RQ_WRITE_CLEAN then
    -- the owner keeps a clean copy, M to E and O to S
    if IsOwner(r) then
      SendAnswer(r, ANS_COMP_DBID, AS_I, false);
      txn.need_write_data := true;
      if sf.state = DIR_SD then
        sf.state := DIR_SC;
        undefine sf.owner;
        sf.sharers[r] := true;
      endif;
    else
      SendAnswer(r, ANS_COMP, AS_I, false);
    endif;

  elsif ReadOp(op) then
    txn.need_ack := true;
    if !sf.valid then
      if op = RQ_READ_EXCL then
        g := AS_S;
      else
        g := Cap(AS_E);
      endif;
      if g = AS_E then
        SetUnique(r);
      else
        AddSharer(r);
      endif;
      LineData(r, g);
    elsif sf.state = DIR_SC then
      sf.sharers[r] := true;
      LineData(r, AS_S);
    elsif sf.owner = r then
      -- ReadExcl from the owner
      SnoopTracker(r, SNP_SHARED, r);
      sf.state := DIR_SC;
      undefine sf.owner;
      sf.sharers[r] := true;
      txn.finish := FIN_DATA_S;
    else
      o := sf.owner;
      SnoopTracker(o, SNP_SHARED_FWD, r);
      txn.fwd_sent := true;
      txn.shared_fwd := true;
      txn.finish := FIN_DATA_S;
      sf.state := DIR_SD;
      sf.sharers[r] := true;
    endif;
    if op = RQ_READ_EXCL then
      monitor[r] := true;
      monitor_broken[r] := false;
    elsif IsOwner(r) then
      ClearOtherMonitors(r);
    endif;

  elsif UpgradeRow(r, op) then
    txn.need_ack := true;
    if IsOwner(r) then
      txn.grant := AS_M;
    else
      txn.grant := AS_E;
    endif;
    for a: LAgent do
      if a != r & Named(a) then
        SnoopTracker(a, SNP_UNIQUE, a);
      endif;
    endfor;
    txn.finish := FIN_COMP_UPGRADE;
    SetUnique(r);
    ClearOtherMonitors(r);

  else
    -- ReadUnique, or an Upgrade or StoreExcl whose requester is not named
    txn.need_ack := true;
    if !sf.valid then
      SetUnique(r);
      LineData(r, AS_E);
    else
      if (sf.state = DIR_SD | sf.state = DIR_UX) & sf.owner != r & OnlyOwner() & !Named(r) then
        SnoopTracker(sf.owner, SNP_UNIQUE_FWD, r);
        txn.fwd_sent := true;
      else
        for a: LAgent do
          if Named(a) then
            SnoopTracker(a, SNP_UNIQUE, a);
          endif;
        endfor;
      endif;
      txn.finish := FIN_DATA_E;
      SetUnique(r);
    endif;
    ClearOtherMonitors(r);
  endif;
end;

-- PROXY: COMPLETION

function SnoopsDone(): boolean;
begin
  for a: LAgent do
    if txn.waiting[a] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure CompletionPass();
var o: LAgent;
begin
  o := sf.owner;
  switch txn.owner_kept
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

procedure Finalize();
begin
  if txn.shared_fwd then
    assert sf.valid & sf.state = DIR_SD "completion pass lost its entry";
    CompletionPass();
    txn.shared_fwd := false;
  endif;
  switch txn.finish
  case FIN_DATA_S:
    if !txn.forwarded then
      LineData(txn.requester, AS_S);
    endif;
  case FIN_DATA_E:
    if !(txn.fwd_sent & txn.forwarded) then
      LineData(txn.requester, AS_E);
    endif;
  case FIN_COMP_UPGRADE:
    SendAnswer(txn.requester, ANS_COMP, txn.grant, false);
  endswitch;
  txn.finish := FIN_NONE;
end;

procedure InitTxn(op: ReqOp);
begin
  undefine txn;
  txn.phase := PH_LOOKUP;
  txn.op := op;
  for a: LAgent do
    txn.waiting[a] := false;
  endfor;
  txn.fwd_sent := false;
  txn.forwarded := false;
  txn.shared_fwd := false;
  txn.finish := FIN_NONE;
  txn.need_ack := false;
  txn.need_evict_data := false;
  txn.need_write_data := false;
  txn.link_op := RQ_NONE;
  txn.link_ack := false;
  txn.line_valid := false;
  txn.dirty := false;
  txn.evict := false;
end;

procedure StartTxn(r: LAgent; op: ReqOp);
begin
  InitTxn(op);
  txn.requester := r;
end;

procedure CompleteTxn();
begin
  undefine txn;
  txn.phase := PH_IDLE;
  if chain_count > 0 then
    StartTxn(chain[0].requester, chain[0].op);
    for i: 0..NumLocal - 2 do
      if i < chain_count - 1 then
        chain[i] := chain[i + 1];
      endif;
    endfor;
    undefine chain[chain_count - 1];
    chain_count := chain_count - 1;
  endif;
end;

procedure LinkAnswered();
begin
  txn.link_op := RQ_NONE;
  txn.phase := PH_LOOKUP;
end;

-- Lookup after the link answer, or at once when no link request is due
procedure Lookup();
var need: ReqOp;
begin
  if txn.op != RQ_VICTIM then
    need := LinkNeed();
    if need != RQ_NONE then
      SendLinkRequest(need);
      return;
    endif;
  endif;
  txn.phase := PH_WAIT;
  LookupDecide();
  if !sf.valid & socket != SK_I then
    SocketInvalid();
    txn.evict := true;
  endif;
  if SnoopsDone() & (txn.finish != FIN_NONE | txn.shared_fwd) then
    Finalize();
  endif;
end;

-- PROXY: LINK WRITE AND EVICTION

-- Collected dirty data goes to the remote home by WriteClean while the socket keeps the line, and
-- by the socket's EvictDirty once the last local holder has left
procedure LinkWriteOrComplete();
var op: ReqOp;
begin
  if txn.evict then
    if txn.dirty then
      op := RQ_EVICT_DIRTY;
    else
      op := RQ_EVICT_CLEAN;
    endif;
  elsif txn.dirty then
    assert socket = SK_U & sf.valid "dirty data in a socket that is not unique";
    op := RQ_WRITE_CLEAN;
  else
    CompleteTxn();
    return;
  endif;
  txn.link_op := op;
  txn.phase := PH_LINK_WRITE;
  HomeAdmit(BP_SOCKET, op);
end;

-- PROXY: LINK SNOOPS

-- A link snoop passes a transaction that waits for its link answer with nothing decided, or one whose
-- only open item is its own WriteClean or socket eviction. An EvictClean counts as well, because it
-- waits at the remote home behind the transaction that sent the snoop.
function LinkSnoopMayPass(): boolean;
begin
  switch txn.phase
  case PH_IDLE, PH_LINK, PH_LINK_WRITE:
    return true;
  else
    return false;
  endswitch;
end;

function LinkSnoopDone(): boolean;
begin
  for a: LAgent do
    if lsnp.waiting[a] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure LinkSnoopAnswer();
var kept: AgentState;
begin
  -- a socket left without local holders gives the line up in its answer
  if !sf.valid & socket != SK_I then
    SocketInvalid();
  endif;
  switch socket
  case SK_I:
    kept := AS_I;
  case SK_S:
    kept := AS_S;
  case SK_U:
    kept := AS_E;
  endswitch;
  if lsnp.has_data then
    FillUp(bup[BP_SOCKET], UP_SNP_RESP_DATA, FROM_TRACKER, kept, false, true, lsnp.fresh);
  else
    FillUp(bup[BP_SOCKET], UP_SNP_RESP, FROM_TRACKER, kept, false, false, false);
  endif;
  undefine lsnp;
  lsnp.phase := LS_NONE;
end;

procedure LinkSnoopLookup();
var o: LAgent;
begin
  for a: LAgent do
    lsnp.waiting[a] := false;
  endfor;
  lsnp.has_data := false;
  if txn.phase = PH_LINK_WRITE & txn.dirty then
    -- answered from the slot, as an agent answers from its EB
    lsnp.has_data := true;
    lsnp.fresh := txn.line_fresh;
    txn.dirty := false;
  endif;
  switch lsnp.op
  case SNP_SHARED:
    if socket = SK_U then
      if sf.valid & sf.state != DIR_SC then
        o := sf.owner;
        SendSnoop(o, SNP_SHARED, FROM_LINK, o);
        lsnp.waiting[o] := true;
        sf.state := DIR_SC;
        undefine sf.owner;
        sf.sharers[o] := true;
      endif;
      socket := SK_S;
    endif;
  case SNP_CLEAN_SHARED:
    -- the socket stays unique, and an O owner keeps S
    if socket = SK_U & sf.valid & sf.state != DIR_SC then
      o := sf.owner;
      SendSnoop(o, SNP_CLEAN_SHARED, FROM_LINK, o);
      lsnp.waiting[o] := true;
      if sf.state = DIR_SD then
        sf.state := DIR_SC;
        undefine sf.owner;
        sf.sharers[o] := true;
      endif;
    endif;
  case SNP_UNIQUE:
    for a: LAgent do
      if Named(a) then
        SendSnoop(a, SNP_UNIQUE, FROM_LINK, a);
        lsnp.waiting[a] := true;
      endif;
    endfor;
    ClearEntry();
    SocketInvalid();
  else
    error "link snoop the remote home never sends";
  endswitch;
  lsnp.phase := LS_WAIT;
  if LinkSnoopDone() then
    LinkSnoopAnswer();
  endif;
end;

-- LOCAL AGENTS: SNOOPS

procedure Forward(target: LAgent; state: AgentState; fresh: boolean);
begin
  SendAnswer(target, ANS_COMP_DATA, state, fresh);
end;

procedure AgentSnoop(a: LAgent);
var s: SnpMsg;
    dirty: boolean;
    fresh: boolean;
begin
  s := snp_net[a];
  undefine snp_net[a];
  snp_net[a].valid := false;

  if agent[a].eb != EB_NONE then
    -- answer from the eviction buffer, which ends in EB_I
    dirty := agent[a].eb = EB_M | agent[a].eb = EB_O;
    fresh := agent[a].eb_fresh;
    if agent[a].eb = EB_I then
      FillUp(up_net[a], UP_SNP_RESP, s.source, AS_I, false, false, false);
    elsif s.op = SNP_SHARED_FWD | s.op = SNP_UNIQUE_FWD then
      if s.op = SNP_SHARED_FWD then
        Forward(s.fwd, AS_S, fresh);
      else
        Forward(s.fwd, AS_E, fresh);
      endif;
      if dirty then
        FillUp(up_net[a], UP_SNP_RESP_DATA, s.source, AS_I, true, true, fresh);
      else
        FillUp(up_net[a], UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
      endif;
    elsif dirty then
      FillUp(up_net[a], UP_SNP_RESP_DATA, s.source, AS_I, false, true, fresh);
    else
      FillUp(up_net[a], UP_SNP_RESP, s.source, AS_I, false, false, false);
    endif;
    agent[a].eb := EB_I;
    undefine agent[a].eb_fresh;
    return;
  endif;

  if agent[a].state != AS_I then
    fresh := agent[a].fresh;
  endif;
  switch agent[a].state
  case AS_I:
    FillUp(up_net[a], UP_SNP_RESP, s.source, AS_I, false, false, false);
  case AS_M, AS_O:
    switch s.op
    case SNP_SHARED:
      agent[a].state := AS_S;
      FillUp(up_net[a], UP_SNP_RESP_DATA, s.source, AS_S, false, true, fresh);
    case SNP_CLEAN_SHARED:
      if agent[a].state = AS_M then
        agent[a].state := AS_E;
      else
        agent[a].state := AS_S;
      endif;
      FillUp(up_net[a], UP_SNP_RESP_DATA, s.source, agent[a].state, false, true, fresh);
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      agent[a].state := AS_I;
      undefine agent[a].fresh;
      FillUp(up_net[a], UP_SNP_RESP_DATA, s.source, AS_I, false, true, fresh);
    case SNP_SHARED_FWD:
      agent[a].state := AS_O;
      Forward(s.fwd, AS_S, fresh);
      FillUp(up_net[a], UP_SNP_RESP_FWDED, s.source, AS_O, true, false, false);
    case SNP_UNIQUE_FWD:
      agent[a].state := AS_I;
      undefine agent[a].fresh;
      Forward(s.fwd, AS_M, fresh);
      FillUp(up_net[a], UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
    else
      error "snoop a local agent never gets";
    endswitch;
  case AS_E, AS_S:
    switch s.op
    case SNP_SHARED:
      agent[a].state := AS_S;
      FillUp(up_net[a], UP_SNP_RESP, s.source, AS_S, false, false, false);
    case SNP_CLEAN_SHARED:
      FillUp(up_net[a], UP_SNP_RESP, s.source, agent[a].state, false, false, false);
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      agent[a].state := AS_I;
      undefine agent[a].fresh;
      FillUp(up_net[a], UP_SNP_RESP, s.source, AS_I, false, false, false);
    case SNP_SHARED_FWD:
      agent[a].state := AS_S;
      Forward(s.fwd, AS_S, fresh);
      FillUp(up_net[a], UP_SNP_RESP_FWDED, s.source, AS_S, true, false, false);
    case SNP_UNIQUE_FWD:
      agent[a].state := AS_I;
      undefine agent[a].fresh;
      Forward(s.fwd, AS_E, fresh);
      FillUp(up_net[a], UP_SNP_RESP_FWDED, s.source, AS_I, true, false, false);
    else
      error "snoop a local agent never gets";
    endswitch;
  endswitch;
end;

-- REMOTE AGENT: SNOOPS

procedure RemoteSnoop();
var s: SnpMsg;
    fresh: boolean;
begin
  s := bsnp[BP_REMOTE];
  undefine bsnp[BP_REMOTE];
  bsnp[BP_REMOTE].valid := false;

  if remote.eb != EB_NONE then
    if remote.eb = EB_M then
      FillUp(bup[BP_REMOTE], UP_SNP_RESP_DATA, FROM_TRACKER, AS_I, false, true, remote.eb_fresh);
    else
      FillUp(bup[BP_REMOTE], UP_SNP_RESP, FROM_TRACKER, AS_I, false, false, false);
    endif;
    remote.eb := EB_I;
    undefine remote.eb_fresh;
    return;
  endif;

  if remote.state != AS_I then
    fresh := remote.fresh;
  endif;
  switch remote.state
  case AS_I:
    FillUp(bup[BP_REMOTE], UP_SNP_RESP, FROM_TRACKER, AS_I, false, false, false);
  case AS_M:
    switch s.op
    case SNP_SHARED:
      remote.state := AS_S;
      FillUp(bup[BP_REMOTE], UP_SNP_RESP_DATA, FROM_TRACKER, AS_S, false, true, fresh);
    case SNP_CLEAN_SHARED:
      remote.state := AS_E;
      FillUp(bup[BP_REMOTE], UP_SNP_RESP_DATA, FROM_TRACKER, AS_E, false, true, fresh);
    else
      remote.state := AS_I;
      undefine remote.fresh;
      FillUp(bup[BP_REMOTE], UP_SNP_RESP_DATA, FROM_TRACKER, AS_I, false, true, fresh);
    endswitch;
  case AS_E, AS_S:
    switch s.op
    case SNP_SHARED:
      remote.state := AS_S;
      FillUp(bup[BP_REMOTE], UP_SNP_RESP, FROM_TRACKER, AS_S, false, false, false);
    case SNP_CLEAN_SHARED:
      FillUp(bup[BP_REMOTE], UP_SNP_RESP, FROM_TRACKER, remote.state, false, false, false);
    else
      remote.state := AS_I;
      undefine remote.fresh;
      FillUp(bup[BP_REMOTE], UP_SNP_RESP, FROM_TRACKER, AS_I, false, false, false);
    endswitch;
  else
    error "remote agent in O";
  endswitch;
end;

-- WRITES

procedure LocalStale(a: LAgent);
begin
  if agent[a].state != AS_I then
    agent[a].fresh := false;
  endif;
  if agent[a].eb != EB_NONE & agent[a].eb != EB_I then
    agent[a].eb_fresh := false;
  endif;
  if monitor[a] | agent[a].pending = RQ_STORE_EXCL then
    monitor_broken[a] := true;
  endif;
end;

procedure RemoteStale();
begin
  if remote.state != AS_I then
    remote.fresh := false;
  endif;
  if remote.eb != EB_NONE & remote.eb != EB_I then
    remote.eb_fresh := false;
  endif;
end;

-- memory, slots and every message with data
procedure MessagesStale();
begin
  bmem_fresh := false;
  if txn.phase != PH_IDLE & txn.line_valid then
    txn.line_fresh := false;
  endif;
  if lsnp.phase = LS_WAIT & lsnp.has_data then
    lsnp.fresh := false;
  endif;
  for a: LAgent do
    if ans_net[a].op = ANS_COMP_DATA then
      ans_net[a].fresh := false;
    endif;
    if (up_net[a].op = UP_SNP_RESP_DATA | up_net[a].op = UP_EVICT_DATA | up_net[a].op = UP_WRITE_DATA)
       & up_net[a].has_data then
      up_net[a].fresh := false;
    endif;
  endfor;
  for p: BPort do
    if bans[p].op = ANS_COMP_DATA then
      bans[p].fresh := false;
    endif;
    if (bup[p].op = UP_SNP_RESP_DATA | bup[p].op = UP_EVICT_DATA | bup[p].op = UP_WRITE_DATA)
       & bup[p].has_data then
      bup[p].fresh := false;
    endif;
  endfor;
end;

procedure LocalWrite(w: LAgent);
begin
  agent[w].state := AS_M;
  agent[w].fresh := true;
  MessagesStale();
  for b: LAgent do
    if b != w then
      LocalStale(b);
    endif;
  endfor;
  RemoteStale();
end;

procedure StoreExclusive(a: LAgent);
begin
  assert !monitor_broken[a] "StoreExcl succeeded after another agent wrote";
  LocalWrite(a);
end;

-- PROXY: ADMISSION

-- A request is admitted as it is sent. A remote line is refused while the link is disabled.
procedure Admit(a: LAgent; op: ReqOp);
begin
  requests_left := requests_left - 1;
  if !link_enabled then
    SendAnswer(a, ANS_COMP_ERR, AS_I, false);
  elsif txn.phase = PH_IDLE then
    StartTxn(a, op);
  else
    assert chain_count < NumLocal "line chain overflow";
    chain[chain_count].requester := a;
    chain[chain_count].op := op;
    chain_count := chain_count + 1;
  endif;
end;

-- START

startstate
  for a: LAgent do
    undefine agent[a];
    agent[a].state := AS_I;
    agent[a].pending := RQ_NONE;
    agent[a].eb := EB_NONE;
    undefine snp_net[a];
    snp_net[a].valid := false;
    undefine ans_net[a];
    ans_net[a].op := ANS_NONE;
    undefine up_net[a];
    up_net[a].op := UP_NONE;
    monitor[a] := false;
    monitor_broken[a] := false;
  endfor;
  undefine sf;
  ClearEntry();
  socket := SK_I;
  undefine txn;
  txn.phase := PH_IDLE;
  undefine chain;
  chain_count := 0;
  undefine lsnp;
  lsnp.phase := LS_NONE;
  link_enabled := false;

  undefine remote;
  remote.state := AS_I;
  remote.pending := RQ_NONE;
  remote.eb := EB_NONE;
  for p: BPort do
    undefine bsnp[p];
    bsnp[p].valid := false;
    undefine bans[p];
    bans[p].op := ANS_NONE;
    undefine bup[p];
    bup[p].op := UP_NONE;
    bdir[p] := SK_I;
  endfor;
  bmem_fresh := true;
  undefine btxn;
  btxn.phase := BH_IDLE;
  undefine bqueue;
  bqueue_count := 0;

  requests_left := MaxRequests;
  victim_used := false;
end;

-- LOCAL AGENT RULES

ruleset a: LAgent do

  rule "agent load miss"
    agent[a].state = AS_I & agent[a].pending = RQ_NONE & agent[a].eb = EB_NONE & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_READ_SHARED;
    Admit(a, RQ_READ_SHARED);
  end;

  rule "agent load exclusive"
    agent[a].state = AS_I & agent[a].pending = RQ_NONE & agent[a].eb = EB_NONE & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_READ_EXCL;
    Admit(a, RQ_READ_EXCL);
  end;

  rule "agent store miss"
    agent[a].state = AS_I & agent[a].pending = RQ_NONE & agent[a].eb = EB_NONE & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_READ_UNIQUE;
    Admit(a, RQ_READ_UNIQUE);
  end;

  rule "agent upgrade"
    (agent[a].state = AS_S | agent[a].state = AS_O) & agent[a].pending = RQ_NONE & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_UPGRADE;
    Admit(a, RQ_UPGRADE);
  end;

  -- a StoreExcl follows a ReadExcl, and may find its copy gone
  rule "agent store exclusive"
    agent[a].state != AS_E & agent[a].state != AS_M & agent[a].pending = RQ_NONE & agent[a].eb = EB_NONE
    & monitor[a] & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_STORE_EXCL;
    Admit(a, RQ_STORE_EXCL);
  end;

  rule "agent write"
    agent[a].state = AS_E & agent[a].pending = RQ_NONE
  ==>
  begin
    LocalWrite(a);
  end;

  rule "agent write clean"
    (agent[a].state = AS_M | agent[a].state = AS_O) & agent[a].pending = RQ_NONE & requests_left > 0
  ==>
  begin
    agent[a].pending := RQ_WRITE_CLEAN;
    Admit(a, RQ_WRITE_CLEAN);
  end;

  rule "agent evict"
    agent[a].state != AS_I & agent[a].pending = RQ_NONE & requests_left > 0
  ==>
  begin
    switch agent[a].state
    case AS_S:
      agent[a].eb := EB_S;
      agent[a].pending := RQ_EVICT_CLEAN;
    case AS_E:
      agent[a].eb := EB_E;
      agent[a].pending := RQ_EVICT_CLEAN;
    case AS_M:
      agent[a].eb := EB_M;
      agent[a].pending := RQ_EVICT_DIRTY;
    case AS_O:
      agent[a].eb := EB_O;
      agent[a].pending := RQ_EVICT_DIRTY;
    endswitch;
    agent[a].eb_fresh := agent[a].fresh;
    agent[a].state := AS_I;
    undefine agent[a].fresh;
    Admit(a, agent[a].pending);
  end;

  rule "agent takes snoop"
    snp_net[a].valid
  ==>
  begin
    AgentSnoop(a);
  end;

  rule "agent takes answer"
    ans_net[a].op != ANS_NONE
  ==>
  var m: AnsMsg;
  begin
    m := ans_net[a];
    undefine ans_net[a];
    ans_net[a].op := ANS_NONE;
    switch m.op
    case ANS_COMP_DATA:
      assert agent[a].pending = RQ_READ_SHARED | agent[a].pending = RQ_READ_EXCL
             | agent[a].pending = RQ_READ_UNIQUE | agent[a].pending = RQ_UPGRADE
             | agent[a].pending = RQ_STORE_EXCL
             "data without a read or upgrade";
      -- the pair is checked from the value the ReadExcl returned
      if agent[a].pending = RQ_READ_EXCL then
        monitor_broken[a] := false;
      endif;
      agent[a].state := m.state;
      agent[a].fresh := m.fresh;
      if agent[a].pending = RQ_STORE_EXCL then
        StoreExclusive(a);
      endif;
      agent[a].pending := RQ_NONE;
      FillUp(up_net[a], UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
    case ANS_EXCL_FAIL:
      assert agent[a].pending = RQ_STORE_EXCL "exclusive fail without a StoreExcl";
      agent[a].pending := RQ_NONE;
      if !monitor[a] then
        monitor_broken[a] := false;
      endif;
    case ANS_COMP:
      if agent[a].pending = RQ_UPGRADE | agent[a].pending = RQ_STORE_EXCL then
        assert agent[a].state = AS_S | agent[a].state = AS_O "upgrade granted without a copy";
        agent[a].state := m.state;
        if agent[a].pending = RQ_STORE_EXCL then
          StoreExclusive(a);
        endif;
        agent[a].pending := RQ_NONE;
        FillUp(up_net[a], UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
      elsif agent[a].pending = RQ_WRITE_CLEAN then
        agent[a].pending := RQ_NONE;
      else
        assert agent[a].pending = RQ_EVICT_CLEAN | agent[a].pending = RQ_EVICT_DIRTY
               "completion without a request";
        agent[a].eb := EB_NONE;
        undefine agent[a].eb_fresh;
        agent[a].pending := RQ_NONE;
      endif;
    case ANS_COMP_DBID:
      if agent[a].pending = RQ_WRITE_CLEAN then
        switch agent[a].state
        case AS_M:
          FillUp(up_net[a], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, true, agent[a].fresh);
          agent[a].state := AS_E;
        case AS_O:
          FillUp(up_net[a], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, true, agent[a].fresh);
          agent[a].state := AS_S;
        else
          FillUp(up_net[a], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, false, false);
        endswitch;
      else
        assert agent[a].pending = RQ_EVICT_DIRTY "data buffer id without EvictDirty or WriteClean";
        if agent[a].eb = EB_M | agent[a].eb = EB_O then
          FillUp(up_net[a], UP_EVICT_DATA, FROM_TRACKER, AS_I, false, true, agent[a].eb_fresh);
        else
          assert agent[a].eb = EB_I "eviction data asked from a clean buffer";
          FillUp(up_net[a], UP_EVICT_DATA, FROM_TRACKER, AS_I, false, false, false);
        endif;
        agent[a].eb := EB_NONE;
        undefine agent[a].eb_fresh;
      endif;
      agent[a].pending := RQ_NONE;
    case ANS_COMP_ERR:
      assert agent[a].pending != RQ_NONE "error without a request";
      agent[a].eb := EB_NONE;
      undefine agent[a].eb_fresh;
      if agent[a].pending = RQ_EVICT_CLEAN | agent[a].pending = RQ_EVICT_DIRTY then
        error "eviction refused";
      endif;
      agent[a].pending := RQ_NONE;
    endswitch;
  end;

end;

-- REMOTE AGENT RULES

rule "remote load miss"
  remote.state = AS_I & remote.pending = RQ_NONE & remote.eb = EB_NONE & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  remote.pending := RQ_READ_SHARED;
  HomeAdmit(BP_REMOTE, RQ_READ_SHARED);
end;

rule "remote store miss"
  remote.state = AS_I & remote.pending = RQ_NONE & remote.eb = EB_NONE & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  remote.pending := RQ_READ_UNIQUE;
  HomeAdmit(BP_REMOTE, RQ_READ_UNIQUE);
end;

rule "remote read once"
  remote.state = AS_I & remote.pending = RQ_NONE & remote.eb = EB_NONE & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  remote.pending := RQ_READ_ONCE;
  HomeAdmit(BP_REMOTE, RQ_READ_ONCE);
end;

rule "remote write"
  remote.state = AS_E & remote.pending = RQ_NONE
==>
begin
  remote.state := AS_M;
  remote.fresh := true;
  MessagesStale();
  for a: LAgent do
    LocalStale(a);
  endfor;
end;

rule "remote write clean"
  remote.state = AS_M & remote.pending = RQ_NONE & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  remote.pending := RQ_WRITE_CLEAN;
  HomeAdmit(BP_REMOTE, RQ_WRITE_CLEAN);
end;

rule "remote evict"
  remote.state != AS_I & remote.pending = RQ_NONE & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  switch remote.state
  case AS_S:
    remote.eb := EB_S;
    remote.pending := RQ_EVICT_CLEAN;
  case AS_E:
    remote.eb := EB_E;
    remote.pending := RQ_EVICT_CLEAN;
  case AS_M:
    remote.eb := EB_M;
    remote.pending := RQ_EVICT_DIRTY;
  endswitch;
  remote.eb_fresh := remote.fresh;
  remote.state := AS_I;
  undefine remote.fresh;
  HomeAdmit(BP_REMOTE, remote.pending);
end;

rule "remote takes snoop"
  bsnp[BP_REMOTE].valid
==>
begin
  RemoteSnoop();
end;

rule "remote takes answer"
  bans[BP_REMOTE].op != ANS_NONE
==>
var m: AnsMsg;
begin
  m := bans[BP_REMOTE];
  undefine bans[BP_REMOTE];
  bans[BP_REMOTE].op := ANS_NONE;
  switch m.op
  case ANS_COMP_DATA:
    assert remote.pending = RQ_READ_SHARED | remote.pending = RQ_READ_UNIQUE | remote.pending = RQ_READ_ONCE
           "remote data without a read";
    if remote.pending = RQ_READ_ONCE then
      remote.pending := RQ_NONE;
      return;
    endif;
    remote.state := m.state;
    remote.fresh := m.fresh;
    remote.pending := RQ_NONE;
    FillUp(bup[BP_REMOTE], UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
  case ANS_COMP:
    if remote.pending = RQ_WRITE_CLEAN then
      remote.pending := RQ_NONE;
    else
      assert remote.pending = RQ_EVICT_CLEAN | remote.pending = RQ_EVICT_DIRTY "remote completion without a request";
      remote.eb := EB_NONE;
      undefine remote.eb_fresh;
      remote.pending := RQ_NONE;
    endif;
  case ANS_COMP_DBID:
    if remote.pending = RQ_WRITE_CLEAN then
      -- a SNP_CLEAN_SHARED that crossed the WriteClean has already taken the dirty data
      if remote.state = AS_M then
        FillUp(bup[BP_REMOTE], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, true, remote.fresh);
        remote.state := AS_E;
      else
        FillUp(bup[BP_REMOTE], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, false, false);
      endif;
    else
      assert remote.pending = RQ_EVICT_DIRTY "remote data buffer id without a write";
      if remote.eb = EB_M then
        FillUp(bup[BP_REMOTE], UP_EVICT_DATA, FROM_TRACKER, AS_I, false, true, remote.eb_fresh);
      else
        FillUp(bup[BP_REMOTE], UP_EVICT_DATA, FROM_TRACKER, AS_I, false, false, false);
      endif;
      remote.eb := EB_NONE;
      undefine remote.eb_fresh;
    endif;
    remote.pending := RQ_NONE;
  else
    error "remote answer the home never sends";
  endswitch;
end;

-- PROXY RULES

rule "commit link enable"
  !link_enabled
==>
begin
  link_enabled := true;
end;

-- Another line's allocation takes the way when it is not busy
rule "proxy victimizes the entry"
  sf.valid & txn.phase = PH_IDLE & lsnp.phase != LS_WAIT & !victim_used & requests_left > 0
==>
begin
  victim_used := true;
  requests_left := requests_left - 1;
  InitTxn(RQ_VICTIM);
end;

rule "proxy lookup"
  txn.phase = PH_LOOKUP & lsnp.phase != LS_WAIT
==>
begin
  Lookup();
end;

rule "proxy completes"
  txn.phase = PH_WAIT & SnoopsDone() & txn.finish = FIN_NONE & !txn.shared_fwd
  & !txn.need_ack & !txn.need_evict_data & !txn.need_write_data
==>
begin
  LinkWriteOrComplete();
end;

-- LSNP is sunk without condition into a queue as deep as the snoops the remote home can have open
rule "proxy takes link snoop"
  bsnp[BP_SOCKET].valid & lsnp.phase = LS_NONE
==>
begin
  lsnp.phase := LS_QUEUED;
  lsnp.op := bsnp[BP_SOCKET].op;
  undefine bsnp[BP_SOCKET];
  bsnp[BP_SOCKET].valid := false;
end;

rule "link snoop looks up"
  lsnp.phase = LS_QUEUED & LinkSnoopMayPass()
==>
begin
  LinkSnoopLookup();
end;

ruleset a: LAgent do

  rule "proxy takes agent message"
    up_net[a].op != UP_NONE
  ==>
  var m: UpMsg;
  begin
    m := up_net[a];
    undefine up_net[a];
    up_net[a].op := UP_NONE;
    switch m.op
    case UP_COMP_ACK:
      assert txn.phase = PH_WAIT & txn.requester = a & txn.need_ack "unexpected CompAck";
      txn.need_ack := false;
      if txn.link_ack then
        FillUp(bup[BP_SOCKET], UP_COMP_ACK, FROM_TRACKER, AS_I, false, false, false);
        txn.link_ack := false;
      endif;
    case UP_EVICT_DATA, UP_WRITE_DATA:
      assert txn.phase = PH_WAIT & txn.requester = a & (txn.need_evict_data | txn.need_write_data)
             "unexpected write data";
      if m.has_data then
        txn.line_valid := true;
        txn.line_fresh := m.fresh;
        txn.dirty := true;
      endif;
      txn.need_evict_data := false;
      txn.need_write_data := false;
    else
      switch m.source
      case FROM_TRACKER:
        assert txn.phase != PH_IDLE & txn.waiting[a] "unexpected snoop response";
        txn.waiting[a] := false;
        if m.forwarded then
          txn.forwarded := true;
        endif;
        if m.op = UP_SNP_RESP_DATA & m.has_data then
          txn.line_valid := true;
          txn.line_fresh := m.fresh;
          txn.dirty := true;
        endif;
        if txn.shared_fwd then
          txn.owner_kept := m.kept;
        endif;
        if SnoopsDone() & txn.phase = PH_WAIT then
          Finalize();
        endif;
      case FROM_LINK:
        assert lsnp.phase = LS_WAIT & lsnp.waiting[a] "unexpected link snoop response";
        lsnp.waiting[a] := false;
        if m.op = UP_SNP_RESP_DATA & m.has_data then
          lsnp.has_data := true;
          lsnp.fresh := m.fresh;
        endif;
        if m.kept = AS_I & Named(a) then
          RemoveAgent(a);
        endif;
        if LinkSnoopDone() then
          LinkSnoopAnswer();
        endif;
      endswitch;
    endswitch;
  end;

end;

rule "proxy takes link answer"
  bans[BP_SOCKET].op != ANS_NONE
==>
var m: AnsMsg;
begin
  m := bans[BP_SOCKET];
  undefine bans[BP_SOCKET];
  bans[BP_SOCKET].op := ANS_NONE;
  switch m.op
  case ANS_COMP_DATA:
    assert txn.phase = PH_LINK & txn.link_op != RQ_NONE "unexpected link data";
    txn.line_valid := true;
    txn.line_fresh := m.fresh;
    if txn.link_op != RQ_READ_ONCE then
      if m.state = AS_E then
        socket := SK_U;
      else
        socket := SK_S;
      endif;
      txn.link_ack := true;
    endif;
    LinkAnswered();
  case ANS_COMP:
    if txn.phase = PH_LINK then
      assert txn.link_op = RQ_UPGRADE "unexpected link completion";
      socket := SK_U;
      txn.link_ack := true;
      LinkAnswered();
    else
      assert txn.phase = PH_LINK_WRITE "unexpected link completion";
      CompleteTxn();
    endif;
  case ANS_COMP_DBID:
    assert txn.phase = PH_LINK_WRITE & (txn.link_op = RQ_WRITE_CLEAN | txn.link_op = RQ_EVICT_DIRTY)
           "unexpected link data buffer id";
    if txn.link_op = RQ_WRITE_CLEAN then
      FillUp(bup[BP_SOCKET], UP_WRITE_DATA, FROM_TRACKER, AS_I, false, txn.dirty, txn.line_fresh);
    else
      FillUp(bup[BP_SOCKET], UP_EVICT_DATA, FROM_TRACKER, AS_I, false, txn.dirty, txn.line_fresh);
    endif;
    CompleteTxn();
  else
    error "link answer the remote home never sends";
  endswitch;
end;

-- REMOTE HOME RULES

rule "remote home serves"
  btxn.phase = BH_IDLE & bqueue_count > 0
==>
var r: HomeReq;
begin
  r := bqueue[0];
  bqueue[0] := bqueue[1];
  undefine bqueue[1];
  bqueue_count := bqueue_count - 1;
  HomeServe(r.port, r.op);
end;

ruleset p: BPort do

  rule "remote home takes message"
    bup[p].op != UP_NONE
  ==>
  var m: UpMsg;
  begin
    m := bup[p];
    undefine bup[p];
    bup[p].op := UP_NONE;
    switch m.op
    case UP_COMP_ACK:
      assert btxn.phase = BH_ACK & btxn.port = p "unexpected remote CompAck";
      HomeClear();
    case UP_EVICT_DATA, UP_WRITE_DATA:
      assert btxn.phase = BH_DATA & btxn.port = p "unexpected remote write data";
      if m.has_data then
        bmem_fresh := m.fresh;
      endif;
      HomeClear();
    else
      assert btxn.phase = BH_SNOOP & btxn.waiting[p] "unexpected remote snoop response";
      btxn.waiting[p] := false;
      if m.op = UP_SNP_RESP_DATA & m.has_data then
        bmem_fresh := m.fresh;
      endif;
      switch m.kept
      case AS_I:
        bdir[p] := SK_I;
      case AS_S:
        bdir[p] := SK_S;
      else
        bdir[p] := SK_U;
      endswitch;
      if HomeSnoopsDone() then
        HomeGrant();
      endif;
    endswitch;
  end;

end;

-- END OF A RUN

-- The run ends quiet once its requests are spent. This rule keeps that state from counting as stuck.
rule "run over"
  requests_left = 0 & txn.phase = PH_IDLE & lsnp.phase = LS_NONE & btxn.phase = BH_IDLE
  & bqueue_count = 0 & remote.pending = RQ_NONE
  & forall a: LAgent do
      agent[a].pending = RQ_NONE & !snp_net[a].valid & ans_net[a].op = ANS_NONE & up_net[a].op = UP_NONE
    endforall
  & forall p: BPort do !bsnp[p].valid & bans[p].op = ANS_NONE & bup[p].op = UP_NONE endforall
==>
begin
end;

-- PROPERTIES

function ValidCopy(s: AgentState): boolean;
begin
  return s != AS_I;
end;

function UniqueCopy(s: AgentState): boolean;
begin
  return s = AS_E | s = AS_M;
end;

function DirtyEb(e: EbState): boolean;
begin
  return e = EB_M | e = EB_O;
end;

function DataUp(m: UpMsg): boolean;
begin
  return (m.op = UP_SNP_RESP_DATA | m.op = UP_EVICT_DATA | m.op = UP_WRITE_DATA) & m.has_data;
end;

function DirtyCopy(l: AgentLine): boolean;
begin
  return l.state = AS_M | l.state = AS_O | DirtyEb(l.eb);
end;

-- newer dirty data of the socket on its way to the remote home
function SocketNewer(): boolean;
begin
  return (exists a: LAgent do
            DirtyCopy(agent[a]) | DataUp(up_net[a]) | (ans_net[a].op = ANS_COMP_DATA & ans_net[a].state = AS_M)
          endexists)
         | (txn.phase != PH_IDLE & txn.dirty) | (lsnp.phase = LS_WAIT & lsnp.has_data);
end;

invariant "single writer or multiple readers"
  (forall a: LAgent do
     UniqueCopy(agent[a].state) ->
       (!ValidCopy(remote.state) & forall b: LAgent do b != a -> !ValidCopy(agent[b].state) endforall)
   endforall)
  & (UniqueCopy(remote.state) -> forall a: LAgent do !ValidCopy(agent[a].state) endforall);

invariant "at most one owner"
  forall a: LAgent do
    agent[a].state = AS_O -> forall b: LAgent do b != a -> agent[b].state != AS_O endforall
  endforall;

invariant "proxy inclusion"
  forall a: LAgent do
    (ValidCopy(agent[a].state) | DirtyEb(agent[a].eb)) ->
      (Named(a) | snp_net[a].valid | (agent[a].eb != EB_NONE & ans_net[a].op != ANS_NONE))
  endforall;

invariant "remote home covers the socket"
  forall a: LAgent do
    (ValidCopy(agent[a].state) -> bdir[BP_SOCKET] != SK_I)
    & ((UniqueCopy(agent[a].state) | agent[a].state = AS_O) -> bdir[BP_SOCKET] = SK_U)
  endforall;

invariant "socket state covers local copies"
  forall a: LAgent do
    (ValidCopy(agent[a].state) -> (socket != SK_I | snp_net[a].valid))
    & ((UniqueCopy(agent[a].state) | agent[a].state = AS_O) -> (socket = SK_U | snp_net[a].valid))
  endforall;

invariant "remote home covers its agent"
  (ValidCopy(remote.state) -> bdir[BP_REMOTE] != SK_I)
  & (UniqueCopy(remote.state) -> bdir[BP_REMOTE] = SK_U);

invariant "cached data is the latest"
  (forall a: LAgent do ValidCopy(agent[a].state) -> agent[a].fresh endforall)
  & (ValidCopy(remote.state) -> remote.fresh);

invariant "dirty eviction buffer is the latest"
  (forall a: LAgent do DirtyEb(agent[a].eb) -> agent[a].eb_fresh endforall)
  & (DirtyEb(remote.eb) -> remote.eb_fresh);

-- Write data, and the data of a SNP_CLEAN_SHARED answer, may be older than the copy its sender
-- kept and wrote again. ReadOnce data is a snapshot, and data for the socket that a passing link
-- snoop has made stale is never used.
invariant "data in flight is the latest"
  (forall a: LAgent do
     (ans_net[a].op = ANS_COMP_DATA -> ans_net[a].fresh)
     & ((up_net[a].op = UP_EVICT_DATA & up_net[a].has_data) -> up_net[a].fresh)
     & ((up_net[a].op = UP_WRITE_DATA & up_net[a].has_data) -> (up_net[a].fresh | DirtyCopy(agent[a])))
     & ((up_net[a].op = UP_SNP_RESP_DATA & !up_net[a].forwarded) -> (up_net[a].fresh | DirtyCopy(agent[a])))
   endforall)
  & ((bans[BP_REMOTE].op = ANS_COMP_DATA & bans[BP_REMOTE].state != AS_I) -> bans[BP_REMOTE].fresh)
  & ((bans[BP_SOCKET].op = ANS_COMP_DATA & bans[BP_SOCKET].state != AS_I) -> bans[BP_SOCKET].fresh)
  & (DataUp(bup[BP_REMOTE]) -> (bup[BP_REMOTE].fresh | DirtyCopy(remote)))
  & (DataUp(bup[BP_SOCKET]) -> (bup[BP_SOCKET].fresh | SocketNewer()));

invariant "remote memory is the latest when no dirty copy exists"
  (forall a: LAgent do
     agent[a].state != AS_M & agent[a].state != AS_O & !DirtyEb(agent[a].eb)
     & !DataUp(up_net[a])
     & !(ans_net[a].op = ANS_COMP_DATA & ans_net[a].state = AS_M)
   endforall
   & !(txn.phase != PH_IDLE & txn.dirty)
   & !(lsnp.phase = LS_WAIT & lsnp.has_data)
   & remote.state != AS_M & !DirtyEb(remote.eb)
   & forall p: BPort do !DataUp(bup[p]) endforall) -> bmem_fresh;

invariant "armed monitor saw no other write"
  forall a: LAgent do (monitor[a] & agent[a].pending != RQ_READ_EXCL) -> !monitor_broken[a] endforall;
