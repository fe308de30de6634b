const
  LINES:      2;
  ENTRIES:    2;
  FULL_LINES: 1;      -- the other line serves one requester of its own, ReadShared and Evict only

  -- the full state space is out of reach, so each run checks one scenario
  SCENARIO_COLLIDE: 1;  -- both lines, filter eviction races, no isolation or exit
  SCENARIO_ISOLATE: 2;  -- one line, isolation, domain exit
  SCENARIO_ATOMIC:  3;  -- one line, far atomics against every other request
  SCENARIO_EXCL:    4;  -- one line, exclusive pairs against stores and atomics
  SCENARIO_STASH:   5;  -- one line, stash requests, write-backs
  SCENARIO_REBUILD: 6;  -- one line, its filter vector word lost and rebuilt
  SCENARIO_STASH_ISOLATE: 7;  -- one line, fewer stash requests, isolation
  SCENARIO_EXIT:    8;  -- one line, orderly domain exit and re-entry, silent drops
  SCENARIO_REBUILD_ATOMIC: 9;   -- one line, atomics against a lost vector word
  SCENARIO_REBUILD_STASH:  10;  -- one line, stash requests against a lost vector word
  SCENARIO_REBUILD_ISOLATE: 11; -- one line, isolation against a lost vector word
  SCENARIO: SCENARIO_COLLIDE;
  REQUESTERS:    (SCENARIO = SCENARIO_EXCL) ? 2 : 3;
  USED_LINES:    (SCENARIO = SCENARIO_COLLIDE) ? 2 : 1;
  SILENT_DROP:   SCENARIO = SCENARIO_ISOLATE | SCENARIO = SCENARIO_EXIT;
  DOMAIN_EXIT:   SCENARIO = SCENARIO_EXIT;
  ISOLATION:     SCENARIO = SCENARIO_ISOLATE | SCENARIO = SCENARIO_STASH_ISOLATE |
                 SCENARIO = SCENARIO_REBUILD_ISOLATE;
  ATOMICS:       SCENARIO = SCENARIO_ATOMIC | SCENARIO = SCENARIO_EXCL |
                 SCENARIO = SCENARIO_REBUILD_ATOMIC;
  EXCLUSIVES:    SCENARIO = SCENARIO_EXCL;
  STASHING:      SCENARIO = SCENARIO_STASH | SCENARIO = SCENARIO_STASH_ISOLATE |
                 SCENARIO = SCENARIO_REBUILD_STASH;
  VECTOR_ERRORS: SCENARIO = SCENARIO_REBUILD | SCENARIO = SCENARIO_REBUILD_ATOMIC |
                 SCENARIO = SCENARIO_REBUILD_STASH | SCENARIO = SCENARIO_REBUILD_ISOLATE;

  -- requests each scenario leaves out to stay within the time limit
  READ_UNIQUE_ON:  SCENARIO != SCENARIO_EXCL & !VECTOR_ERRORS;
  CLEAN_UNIQUE_ON: SCENARIO = SCENARIO_COLLIDE | SCENARIO = SCENARIO_EXIT | SCENARIO = SCENARIO_REBUILD;
  WRITE_EVICT_ON:  SCENARIO = SCENARIO_COLLIDE | SCENARIO = SCENARIO_EXIT | SCENARIO = SCENARIO_STASH;
  WRITE_BACK_ON:   !EXCLUSIVES & SCENARIO != SCENARIO_STASH_ISOLATE & SCENARIO != SCENARIO_REBUILD_STASH &
                   SCENARIO != SCENARIO_REBUILD_ATOMIC & SCENARIO != SCENARIO_REBUILD_ISOLATE;
  WU_FULL_ON:      SCENARIO = SCENARIO_STASH;
  COMPARE_ON:      SCENARIO = SCENARIO_ATOMIC;
  ATOMIC_LOAD_ON:  SCENARIO != SCENARIO_REBUILD_ATOMIC;
  STASH_ONCE_ON:   SCENARIO != SCENARIO_REBUILD_STASH;
  SELF_STASH_ON:   SCENARIO != SCENARIO_REBUILD_STASH;   -- a stash naming its own requester
  COMPARE_VALUES:  1;   -- AtomicCompare compares with 0 only, to keep the state count down

  -- writes per line (stores, atomics, write-uniques) before the counter stops
  MAX_VALUE: (SCENARIO = SCENARIO_ATOMIC | SCENARIO = SCENARIO_REBUILD_ATOMIC) ? 2 : 1;
  LPIDS:     (SCENARIO = SCENARIO_EXCL) ? 2 : 1;

  -- set to false to bring back a fault that the model found
  FIX_UNIQUE_AFTER_INVALIDATE: true;
  FIX_FWD_AFTER_OTHERS:        true;
  FIX_COPYBACK_PRESENCE:       true;
  FIX_ISOLATED_OWNER_POISON:   true;
  FIX_PROXY_FWD_BEATS:         true;
  FIX_REBUILD_SNOOPS_REQUESTER: true;  -- a CleanUnique on a rebuild-pending way snoops its requester too
  FIX_REBUILD_WRITES_SNOOP:     true;  -- an atomic or write-unique on a rebuild-pending way snoops every holder it may have
  FIX_REBUILD_ISOLATED_POISON:  true;  -- a rebuild with no dirty answer poisons while an isolated cluster is unpurged
  FIX_PURGE_WAITS_FOR_REBUILD:  true;  -- a request's own rebuild broadcast also holds off the end of a purge
  FIX_STASH_WRITEBACK_ANSWER:   true;  -- a StashOnce keeps the dirty data and clears the holder of an I answer

type
  Requester: scalarset(REQUESTERS);
  Line:      0..LINES-1;
  Entry:     scalarset(ENTRIES);
  Value:     0..MAX_VALUE;
  Count:     0..REQUESTERS;
  Lpid:      0..LPIDS-1;

  CacheState: enum { I, UC, UD, SC, SD };
  Domain:     enum { IN_DOMAIN, OUT_OF_DOMAIN, ISOLATED };

  ReqOp: enum { READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE,
                WRITE_BACK_FULL, WRITE_EVICT_FULL, EVICT,
                ATOMIC_STORE, ATOMIC_LOAD, ATOMIC_COMPARE,
                WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL,
                STASH_ONCE_UNIQUE };
  Pending: enum { NONE, SENT, RETRIED };

  RspOp: enum { RETRY_ACK, COMP_DATA, COMP, COMP_DBID_RESP, DBID_RESP };
  SnpOp: enum { SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE, SNP_CLEAN_INVALID,
                SNP_MAKE_INVALID, SNP_UNIQUE_STASH, SNP_MAKE_INVALID_STASH,
                SNP_STASH_UNIQUE };
  SnpRspOp: enum { SNP_RESP, SNP_RESP_DATA, SNP_RESP_FWDED };

  FilterState: enum { F_SHARED, F_UNIQUE, F_DIRTY_SHARED };
  EntryState: enum { E_FREE, E_RESERVED, E_SLEEP, E_ACTIVE };
  FwdState: enum { FWD_NONE, FWD_AFTER_OTHERS, FWD_SENT };

  -- REQUESTER
  CacheLine: record
    state: CacheState;
    value: Value;
    poison: boolean;
    pend: Pending;
    op: ReqOp;
    excl: boolean;        -- the request in flight is exclusive
    lpid: Lpid;
    stash_to: Requester;  -- stash target of the request in flight
    compare: Value;       -- compare value of an AtomicCompare in flight
  end;

  LocalMonitor: record    -- exclusive read done by one LPID
    armed: boolean;
    kept: boolean;        -- the cluster kept its copy since the read
    foreign: boolean;     -- ghost: another cluster or LPID wrote the line since the read
  end;

  FwdOwed: record         -- Fwd snoop answered, second beat still owed
    valid: boolean;
    target: Requester;
    home_state: CacheState;
  end;

  RequesterState: record
    domain: Domain;
    line: array [Line] of CacheLine;
    fwd: array [Line] of FwdOwed;
    credits: Count;       -- PCrdGrants delivered and not used
    monitor: array [Line] of array [Lpid] of LocalMonitor;
  end;

  -- MESSAGES
  ReqMsg: record
    valid: boolean;
    op: ReqOp;
    allow_retry: boolean;
    excl: boolean;
    lpid: Lpid;
    stash_to: Requester;
    compare: Value;
  end;

  RspMsg: record          -- home or forwarding owner to requester
    valid: boolean;
    op: RspOp;
    grant: CacheState;
    value: Value;
    poison: boolean;
    beats: 0..2;
    comp_ack: boolean;
    exok: boolean;
    copy_back: boolean;   -- CompDBIDResp of a CopyBack
  end;

  SnpMsg: record
    valid: boolean;
    op: SnpOp;
    fwd_to: Requester;
  end;

  SnpRspMsg: record
    valid: boolean;
    op: SnpRspOp;
    state: CacheState;    -- snooped cache state after the snoop
    value: Value;
    poison: boolean;
    isolated: boolean;
  end;

  WbDataMsg: record
    valid: boolean;
    copy_back: boolean;   -- CopyBackWrData, otherwise NonCopyBackWrData
    state: CacheState;    -- state when the data left; I carries no data
    value: Value;
    poison: boolean;
  end;

  -- HOME
  Filter: record
    valid: boolean;
    tag: Line;
    present: array [Requester] of boolean;
    state: FilterState;
    owner: Requester;
    rebuild: boolean;     -- vector word lost, holders unknown
  end;

  HomeCopy: record
    valid: boolean;
    dirty: boolean;
    value: Value;
    poison: boolean;
  end;

  TrackerEntry: record
    state: EntryState;
    req: Requester;
    line: Line;
    op: ReqOp;
    behind: boolean;      -- allocated behind another sleeper on its line
    snoop_wait: array [Requester] of boolean;
    fwd: FwdState;
    fwd_owner: Requester;
    grant: CacheState;
    lost_owner: boolean;  -- an isolated unique or dirty owner answered
    comp_sent: boolean;
    ack_wait: boolean;
    data_wait: boolean;
    has_victim: boolean;
    victim: Line;
    victim_wait: array [Requester] of boolean;
    victim_owned: boolean;
    victim_owner: Requester;
    excl: boolean;
    lpid: Lpid;
    stash: boolean;       -- a stash snoop goes to stash_to
    stash_to: Requester;
    compare: Value;
    exec_wait: boolean;   -- an atomic or write-unique still has to write the line
    operand_poison: boolean;
    rebuilds: boolean;    -- found its way rebuild-pending and snooped every other cluster
    rebuild_dirty: boolean;  -- a cluster answered that broadcast with dirty data
  end;

  MonitorEntry: record
    valid: boolean;
    line: Line;
  end;

  Maintenance: record     -- the reserved entry rebuilding a vector word
    active: boolean;
    line: Line;
    wait: array [Requester] of boolean;
    dirty: boolean;       -- a cluster answered with dirty data
  end;

var
  rq: array [Requester] of RequesterState;

  req_net: array [Requester] of array [Line] of ReqMsg;
  rsp_net: array [Requester] of array [Line] of RspMsg;
  snp_net: array [Requester] of array [Line] of SnpMsg;
  snp_rsp_net: array [Requester] of array [Line] of SnpRspMsg;
  wb_net: array [Requester] of array [Line] of WbDataMsg;

  filter: Filter;
  cache: array [Line] of HomeCopy;
  memory: array [Line] of HomeCopy;
  entry: array [Entry] of TrackerEntry;
  grant_queue: array [0..REQUESTERS-1] of Requester;
  grant_queue_len: 0..REQUESTERS;
  grants_owed: array [Requester] of Count;
  monitor: array [Requester] of array [Lpid] of MonitorEntry;
  maint: Maintenance;

  -- GHOST STATE
  last_value: array [Line] of Value;
  writes_issued: array [Line] of Value;   -- writes done or in flight
  vector_errors: 0..1;
  lost: array [Line] of boolean;     -- a unique or dirty copy went with an isolated cluster
  isolations: 0..1;
  purge_done: boolean;   -- the isolated cluster's purge has ended
  line_user: array [Line] of Requester;   -- the one requester of a restricted line

-- HELPERS

-- the requester of a restricted line uses no other line
function LineUser(r: Requester; l: Line): boolean;
begin
  if l >= FULL_LINES then
    if isundefined(line_user[l]) then
      return forall m: Line do rq[r].line[m].state = I & rq[r].line[m].pend = NONE endforall;
    endif;
    return line_user[l] = r;
  endif;
  return forall m: Line do m < FULL_LINES | isundefined(line_user[m]) | line_user[m] != r endforall;
end;

procedure ClearReq(var m: ReqMsg);
begin
  undefine m; m.valid := false;
end;

procedure ClearRsp(var m: RspMsg);
begin
  undefine m; m.valid := false;
end;

procedure ClearSnp(var m: SnpMsg);
begin
  undefine m; m.valid := false;
end;

procedure ClearSnpRsp(var m: SnpRspMsg);
begin
  undefine m; m.valid := false;
end;

procedure ClearWb(var m: WbDataMsg);
begin
  undefine m; m.valid := false;
end;

procedure ClearFwd(var f: FwdOwed);
begin
  undefine f; f.valid := false;
end;

procedure ClearLine(var c: CacheLine);
begin
  undefine c; c.state := I; c.poison := false; c.pend := NONE;
end;

procedure ClearFilter();
begin
  undefine filter;
  filter.valid := false;
  filter.rebuild := false;
  for r: Requester do filter.present[r] := false; end;
end;

procedure ClearEntry(e: Entry);
begin
  undefine entry[e];
  entry[e].state := E_FREE;
end;

procedure ClearCopy(var c: HomeCopy);
begin
  undefine c; c.valid := false; c.dirty := false; c.poison := false;
end;

function IsAtomic(op: ReqOp): boolean;
begin
  return op = ATOMIC_STORE | op = ATOMIC_LOAD | op = ATOMIC_COMPARE;
end;

function IsStash(op: ReqOp): boolean;
begin
  return op = STASH_ONCE_UNIQUE | op = WRITE_UNIQUE_FULL | op = WRITE_UNIQUE_PTL;
end;

-- requests that write the line at the home
function WritesAtHome(op: ReqOp): boolean;
begin
  return IsAtomic(op) | op = WRITE_UNIQUE_FULL | op = WRITE_UNIQUE_PTL;
end;

procedure Issue(r: Requester; l: Line; op: ReqOp);
begin
  rq[r].line[l].pend := SENT;
  rq[r].line[l].op := op;
  rq[r].line[l].excl := false;
  rq[r].line[l].lpid := 0;
  assert !req_net[r][l].valid;
  req_net[r][l].valid := true;
  req_net[r][l].op := op;
  req_net[r][l].allow_retry := true;
  req_net[r][l].excl := false;
  req_net[r][l].lpid := 0;
end;

procedure EndRequest(r: Requester; l: Line);
begin
  rq[r].line[l].pend := NONE;
  undefine rq[r].line[l].op;
  undefine rq[r].line[l].excl;
  undefine rq[r].line[l].lpid;
  undefine rq[r].line[l].stash_to;
  undefine rq[r].line[l].compare;
end;

procedure IssueStash(r: Requester; l: Line; op: ReqOp; t: Requester);
begin
  Issue(r, l, op);
  rq[r].line[l].stash_to := t;
  req_net[r][l].stash_to := t;
end;

-- NonCopyBackWrData: an operand or a write-unique's line
procedure SendWriteData(r: Requester; l: Line);
begin
  assert !wb_net[r][l].valid;
  wb_net[r][l].valid := true;
  wb_net[r][l].copy_back := false;
  wb_net[r][l].poison := false;
end;

-- EXCLUSIVE MONITORS

procedure DisarmLocal(r: Requester; l: Line; p: Lpid);
begin
  undefine rq[r].monitor[l][p];
  rq[r].monitor[l][p].armed := false;
end;

procedure LoseCopy(r: Requester; l: Line);
begin
  for p: Lpid do
    if rq[r].monitor[l][p].armed then rq[r].monitor[l][p].kept := false; endif;
  endfor;
end;

-- every armed pair except the writer's own sees a foreign write
procedure NoteWrite(l: Line; r: Requester; p: Lpid);
begin
  for q: Requester do
    for k: Lpid do
      if rq[q].monitor[l][k].armed & (q != r | k != p) then
        rq[q].monitor[l][k].foreign := true;
      endif;
    endfor;
  endfor;
end;

-- a store in the cluster ends every exclusive pair of its LPIDs on the line
procedure LocalStore(r: Requester; l: Line);
begin
  NoteWrite(l, r, 0);
  last_value[l] := last_value[l] + 1;
  rq[r].line[l].state := UD;
  rq[r].line[l].value := last_value[l];
  rq[r].line[l].poison := false;
  for p: Lpid do DisarmLocal(r, l, p); endfor;
end;

-- once the write counter has stopped, the store writes the value it read
procedure ExclusiveStore(r: Requester; l: Line; p: Lpid);
begin
  assert !rq[r].monitor[l][p].foreign "exclusive store succeeds after an intervening write";
  if writes_issued[l] < MAX_VALUE then
    writes_issued[l] := writes_issued[l] + 1;
    LocalStore(r, l);
  else
    rq[r].line[l].state := UD;
    for q: Lpid do DisarmLocal(r, l, q); endfor;
  endif;
end;

function MonitorHolds(r: Requester; p: Lpid; l: Line): boolean;
begin
  return monitor[r][p].valid & monitor[r][p].line = l;
end;

procedure MonitorSet(r: Requester; p: Lpid; l: Line);
begin
  monitor[r][p].valid := true;
  monitor[r][p].line := l;
end;

procedure MonitorClear(r: Requester; p: Lpid);
begin
  undefine monitor[r][p];
  monitor[r][p].valid := false;
end;

-- clear every entry that holds the line, except the requester's own
procedure MonitorClearOthers(l: Line; r: Requester; p: Lpid);
begin
  for q: Requester do
    for k: Lpid do
      if (q != r | k != p) & MonitorHolds(q, k, l) then MonitorClear(q, k); endif;
    endfor;
  endfor;
end;

function ValueOk(l: Line; v: Value; p: boolean): boolean;
begin
  if p then return lost[l]; endif;
  return v = last_value[l];
end;

function HomeUpToDate(l: Line): boolean;
begin
  if cache[l].valid then return ValueOk(l, cache[l].value, cache[l].poison); endif;
  return ValueOk(l, memory[l].value, memory[l].poison);
end;

function FilterHolds(l: Line; r: Requester): boolean;
begin
  return filter.valid & filter.tag = l & (filter.present[r] | filter.rebuild);
end;

-- the line's way lost its vector word, so no pass may update it
function Rebuilding(l: Line): boolean;
begin
  return filter.valid & filter.tag = l & filter.rebuild;
end;

function FilterOwner(l: Line; r: Requester): boolean;
begin
  return FilterHolds(l, r) & !filter.rebuild & filter.state != F_SHARED & filter.owner = r;
end;

function PresentCount(): Count;
var n: Count;
begin
  n := 0;
  for r: Requester do
    if filter.present[r] then n := n + 1; endif;
  endfor;
  return n;
end;

procedure FilterDrop(r: Requester);
begin
  filter.present[r] := false;
  if filter.state != F_SHARED & filter.owner = r then
    filter.state := F_SHARED;
    undefine filter.owner;
  endif;
  if PresentCount() = 0 then ClearFilter(); endif;
end;

procedure FilterSet(l: Line; st: FilterState);
begin
  filter.valid := true;
  filter.tag := l;
  filter.state := st;
  undefine filter.owner;
end;

-- an isolated cluster may still own lines the filter cannot name
function Unpurged(): boolean;
begin
  return ISOLATION & isolations = 1 & !purge_done;
end;

-- line is held in the CAM by an active entry, as its line or its victim
function LineBusy(l: Line; self: Entry): boolean;
begin
  if maint.active & maint.line = l then return true; endif;
  for e: Entry do
    if e != self & entry[e].state = E_ACTIVE &
       (entry[e].line = l | (entry[e].has_victim & entry[e].victim = l)) then
      return true;
    endif;
  endfor;
  return false;
end;

function LineActive(l: Line): boolean;
begin
  return exists e: Entry do entry[e].state = E_ACTIVE & entry[e].line = l endexists;
end;

function Waiting(e: Entry): boolean;
begin
  for r: Requester do
    if entry[e].snoop_wait[r] then return true; endif;
  endfor;
  return false;
end;

function VictimWaiting(e: Entry): boolean;
begin
  for r: Requester do
    if entry[e].victim_wait[r] then return true; endif;
  endfor;
  return false;
end;

-- system cache first, then memory; fills allocate clean
procedure HomeRead(l: Line; var v: Value; var p: boolean);
begin
  if !cache[l].valid then
    cache[l].valid := true;
    cache[l].dirty := false;
    cache[l].value := memory[l].value;
    cache[l].poison := memory[l].poison;
  endif;
  v := cache[l].value;
  p := cache[l].poison;
end;

procedure HomeWriteDirty(l: Line; v: Value; p: boolean);
begin
  cache[l].valid := true;
  cache[l].dirty := true;
  if p then undefine cache[l].value; cache[l].value := 0; else cache[l].value := v; endif;
  cache[l].poison := p;
end;

procedure HomePoison(l: Line);
begin
  assert isolations = 1 "line poisoned with no cluster isolated";
  lost[l] := true;
  HomeWriteDirty(l, 0, true);
end;

procedure SendRsp(r: Requester; l: Line; op: RspOp; grant: CacheState;
                  v: Value; p: boolean; ack: boolean);
begin
  assert !rsp_net[r][l].valid "second response to one request";
  rsp_net[r][l].valid := true;
  rsp_net[r][l].op := op;
  rsp_net[r][l].comp_ack := ack;
  rsp_net[r][l].exok := false;
  rsp_net[r][l].copy_back := false;
  if op = COMP_DATA then
    rsp_net[r][l].grant := grant;
    rsp_net[r][l].value := v;
    rsp_net[r][l].poison := p;
    rsp_net[r][l].beats := 2;
  elsif op = COMP then
    rsp_net[r][l].grant := grant;
    rsp_net[r][l].poison := false;
  else
    rsp_net[r][l].poison := false;
  endif;
end;

procedure SendCompDataFromHome(e: Entry);
var v: Value; p: boolean; l: Line;
begin
  l := entry[e].line;
  HomeRead(l, v, p);
  if entry[e].lost_owner & FIX_ISOLATED_OWNER_POISON then
    HomePoison(l);
    p := true;
  endif;
  if p then v := 0; endif;
  assert ValueOk(l, v, p) "home sends stale data";
  SendRsp(entry[e].req, l, COMP_DATA, entry[e].grant, v, p, true);
  entry[e].comp_sent := true;
end;

procedure SendSnoop(r: Requester; l: Line; op: SnpOp; fwd_to: Requester);
begin
  assert !snp_net[r][l].valid "second snoop to one holder";
  snp_net[r][l].valid := true;
  snp_net[r][l].op := op;
  if op = SNP_SHARED_FWD | op = SNP_UNIQUE_FWD then
    snp_net[r][l].fwd_to := fwd_to;
  endif;
end;

-- free an entry, or pass it to the oldest retried requester
procedure GrantNext(e: Entry);
var h: Requester; granted: boolean;
begin
  ClearEntry(e);
  granted := false;
  while !granted & grant_queue_len > 0 do
    h := grant_queue[0];
    for i: 0..REQUESTERS-2 do
      if isundefined(grant_queue[i+1]) then undefine grant_queue[i];
      else grant_queue[i] := grant_queue[i+1];
      endif;
    endfor;
    undefine grant_queue[REQUESTERS-1];
    grant_queue_len := grant_queue_len - 1;
    grants_owed[h] := grants_owed[h] - 1;
    if grants_owed[h] > 0 then
      grant_queue[grant_queue_len] := h;
      grant_queue_len := grant_queue_len + 1;
    endif;
    -- the port of an isolated cluster returns a grant at once
    if rq[h].domain != ISOLATED then
      granted := true;
      entry[e].state := E_RESERVED;
      entry[e].req := h;
      rq[h].credits := rq[h].credits + 1;
    endif;
  endwhile;
end;

function EntryDone(e: Entry): boolean;
begin
  return entry[e].state = E_ACTIVE & !entry[e].ack_wait & !entry[e].data_wait &
         !Waiting(e) & !entry[e].has_victim & entry[e].fwd = FWD_NONE & !entry[e].exec_wait;
end;

procedure RetireDone();
begin
  for e: Entry do
    if EntryDone(e) then GrantNext(e); endif;
  endfor;
end;

procedure TakeCompAck(r: Requester; l: Line);
var done: boolean;
begin
  done := false;
  for e: Entry do
    if entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].req = r & entry[e].ack_wait then
      entry[e].ack_wait := false;
      done := true;
    endif;
  endfor;
  if !done then error "CompAck with no transaction"; endif;
  RetireDone();
end;

procedure QueueRetried(r: Requester);
begin
  if grants_owed[r] = 0 then
    grant_queue[grant_queue_len] := r;
    grant_queue_len := grant_queue_len + 1;
  endif;
  grants_owed[r] := grants_owed[r] + 1;
end;

-- the atomic or write-unique writes the line once its data and every snoop
-- answer are in
procedure Execute(e: Entry);
var r: Requester; l: Line; v: Value; p: boolean; old: Value; old_poison: boolean;
    writes: boolean;
begin
  r := entry[e].req;
  l := entry[e].line;
  entry[e].exec_wait := false;

  if entry[e].op = WRITE_UNIQUE_FULL then
    NoteWrite(l, r, entry[e].lpid);
    last_value[l] := last_value[l] + 1;
    if entry[e].operand_poison then
      HomePoison(l);
    else
      HomeWriteDirty(l, last_value[l], false);
    endif;
    return;
  endif;

  -- partial writes and atomics work on the line as the home holds it
  HomeRead(l, v, p);
  if entry[e].lost_owner then HomePoison(l); p := true; v := 0; endif;
  assert ValueOk(l, v, p) "atomic or partial write works on a stale line";
  old := v;
  old_poison := p;
  writes := entry[e].op != ATOMIC_COMPARE | v = entry[e].compare | p;
  if writes then
    NoteWrite(l, r, entry[e].lpid);
    last_value[l] := last_value[l] + 1;
    if p | entry[e].operand_poison then
      HomePoison(l);
    else
      HomeWriteDirty(l, last_value[l], false);
    endif;
  endif;

  if entry[e].op = ATOMIC_LOAD | entry[e].op = ATOMIC_COMPARE then
    if old_poison | entry[e].operand_poison then
      SendRsp(r, l, COMP_DATA, I, 0, true, false);
    else
      SendRsp(r, l, COMP_DATA, I, old, false, false);
    endif;
    entry[e].comp_sent := true;
  endif;
end;

procedure TryExecute(e: Entry);
begin
  if entry[e].exec_wait & !entry[e].data_wait & !Waiting(e) then Execute(e); endif;
end;

-- unique grant or completion once every invalidating response is counted
procedure FinishSnoops(e: Entry);
var o: Requester; r: Requester; l: Line;
begin
  r := entry[e].req;
  l := entry[e].line;
  if entry[e].fwd = FWD_AFTER_OTHERS then
    o := entry[e].fwd_owner;
    entry[e].fwd := FWD_SENT;
    entry[e].snoop_wait[o] := true;
    SendSnoop(o, l, SNP_UNIQUE_FWD, r);
    return;
  endif;

  -- an owner that answered without forwarding leaves the data to home
  entry[e].fwd := FWD_NONE;

  -- a broadcast that found no dirty data cannot rule out an isolated owner
  if entry[e].rebuilds & !entry[e].rebuild_dirty & Unpurged() & FIX_REBUILD_ISOLATED_POISON then
    entry[e].lost_owner := true;
  endif;
  switch entry[e].op
  case READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE:
    if !entry[e].comp_sent then
      if entry[e].op = CLEAN_UNIQUE then
        SendRsp(r, l, COMP, UC, 0, false, true);
        rsp_net[r][l].exok := entry[e].excl;
      else
        SendCompDataFromHome(e);
        rsp_net[r][l].exok := entry[e].excl;
      endif;
      entry[e].comp_sent := true;
    endif;
    if entry[e].op != READ_SHARED & !Rebuilding(l) then
      ClearFilter(); FilterSet(l, F_UNIQUE); filter.present[r] := true; filter.owner := r;
    endif;

  case ATOMIC_STORE, ATOMIC_LOAD, ATOMIC_COMPARE, WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL:
    -- every copy is gone, so the way is freed
    if filter.valid & filter.tag = l & !filter.rebuild then
      assert PresentCount() = 0 "a copy survives an atomic or write-unique";
      ClearFilter();
    endif;
    if entry[e].op != ATOMIC_LOAD & entry[e].op != ATOMIC_COMPARE & !entry[e].comp_sent then
      SendRsp(r, l, COMP_DBID_RESP, I, 0, false, false);
      entry[e].comp_sent := true;
    endif;
    TryExecute(e);

  case STASH_ONCE_UNIQUE:
    if filter.valid & filter.tag = l & !filter.rebuild & PresentCount() = 0 then ClearFilter(); endif;
    if !entry[e].comp_sent then
      SendRsp(r, l, COMP, I, 0, false, false);
      entry[e].comp_sent := true;
    endif;
  else
    error "snoops finished for a request that sends none";
  endswitch;
end;

-- DECISION PASS

function NeedsWay(op: ReqOp): boolean;
begin
  return op = READ_SHARED | op = READ_UNIQUE | op = CLEAN_UNIQUE;
end;

function CanDecide(e: Entry): boolean;
begin
  -- a busy or rebuild-pending victim replays the pass
  return entry[e].state = E_SLEEP & !entry[e].behind & !LineBusy(entry[e].line, e) &
    !(filter.valid & filter.tag != entry[e].line & NeedsWay(entry[e].op) &
      (LineBusy(filter.tag, e) | filter.rebuild));
end;

procedure Decide(e: Entry);
var r: Requester; l: Line; others: Count; o: Requester; has_owner: boolean;
    t: Requester; op: ReqOp; lost_copy: boolean; snooped: array [Requester] of boolean;
begin
  r := entry[e].req;
  l := entry[e].line;
  entry[e].state := E_ACTIVE;
  entry[e].lost_owner := false;
  entry[e].has_victim := false;
  entry[e].fwd := FWD_NONE;
  entry[e].comp_sent := false;
  entry[e].ack_wait := false;
  entry[e].data_wait := false;
  entry[e].exec_wait := false;
  entry[e].operand_poison := false;
  entry[e].stash := false;
  entry[e].rebuilds := false;
  entry[e].rebuild_dirty := false;
  for q: Requester do
    entry[e].snoop_wait[q] := false;
    entry[e].victim_wait[q] := false;
  endfor;

  -- wake order on the line
  for f: Entry do
    if f != e & entry[f].state = E_SLEEP & entry[f].line = l then
      entry[f].behind := false;
    endif;
  endfor;

  -- writebacks and Evict never allocate a filter way
  if entry[e].op = WRITE_BACK_FULL | entry[e].op = WRITE_EVICT_FULL then
    SendRsp(r, l, COMP_DBID_RESP, I, 0, false, false);
    rsp_net[r][l].copy_back := true;
    entry[e].data_wait := true;
    return;
  endif;
  if entry[e].op = EVICT then
    if FilterHolds(l, r) & !filter.rebuild then FilterDrop(r); endif;
    SendRsp(r, l, COMP, I, 0, false, false);
    return;
  endif;

  -- an exclusive CleanUnique whose monitor entry is gone fails with no snoop
  if entry[e].op = CLEAN_UNIQUE & entry[e].excl & !MonitorHolds(r, entry[e].lpid, l) then
    SendRsp(r, l, COMP, I, 0, false, true);
    entry[e].comp_sent := true;
    entry[e].ack_wait := true;
    return;
  endif;

  -- atomics, write-uniques and StashOnce take no filter way
  op := entry[e].op;
  if IsAtomic(op) | IsStash(op) then
    if IsStash(op) then
      t := entry[e].stash_to;
      entry[e].stash := t != r & rq[t].domain != ISOLATED;
    endif;
    if op != STASH_ONCE_UNIQUE then
      MonitorClearOthers(l, r, entry[e].lpid);
    endif;
    if (op = WRITE_UNIQUE_FULL | op = WRITE_UNIQUE_PTL) & FilterHolds(l, r) & !filter.rebuild then
      FilterDrop(r);
    endif;
    -- a rebuild-pending way may hide any cluster: an atomic snoops every
    -- cluster, a write-unique every other one, and the way is freed
    for q: Requester do snooped[q] := false; endfor;
    if Rebuilding(l) & op != STASH_ONCE_UNIQUE then
      entry[e].rebuilds := true;
      for q: Requester do
        snooped[q] := FIX_REBUILD_WRITES_SNOOP & (IsAtomic(op) | q != r);
      endfor;
      ClearFilter();
    elsif filter.valid & filter.tag = l & op != STASH_ONCE_UNIQUE then
      for q: Requester do snooped[q] := filter.present[q]; endfor;
    endif;
    for q: Requester do
      if snooped[q] then
        entry[e].snoop_wait[q] := true;
        if IsAtomic(op) then
          SendSnoop(q, l, SNP_UNIQUE, q);
        elsif entry[e].stash & q = t then
          if op = WRITE_UNIQUE_FULL then SendSnoop(q, l, SNP_MAKE_INVALID_STASH, q);
          else SendSnoop(q, l, SNP_UNIQUE_STASH, q);
          endif;
        elsif op = WRITE_UNIQUE_FULL & !entry[e].rebuilds then
          SendSnoop(q, l, SNP_MAKE_INVALID, q);
        else
          SendSnoop(q, l, SNP_CLEAN_INVALID, q);
        endif;
      endif;
    endfor;
    -- the stash snoop goes to the target whether it holds the line or not
    if entry[e].stash & !entry[e].snoop_wait[t] then
      entry[e].snoop_wait[t] := true;
      switch op
      case STASH_ONCE_UNIQUE: SendSnoop(t, l, SNP_STASH_UNIQUE, t);
      case WRITE_UNIQUE_FULL: SendSnoop(t, l, SNP_MAKE_INVALID_STASH, t);
      case WRITE_UNIQUE_PTL:  SendSnoop(t, l, SNP_UNIQUE_STASH, t);
      endswitch;
    endif;
    entry[e].data_wait := WritesAtHome(op);
    entry[e].exec_wait := WritesAtHome(op);
    if op = ATOMIC_LOAD | op = ATOMIC_COMPARE then
      SendRsp(r, l, DBID_RESP, I, 0, false, false);
    endif;
    if !Waiting(e) then FinishSnoops(e); endif;
    return;
  endif;

  -- a rebuild-pending way of the line is treated as a LOST way: every other
  -- cluster is snooped and the request is served as for a line no cluster holds
  if Rebuilding(l) then
    entry[e].rebuilds := true;
    ClearFilter();
    FilterSet(l, F_SHARED);
    for q: Requester do
      if q != r | (entry[e].op = CLEAN_UNIQUE & FIX_REBUILD_SNOOPS_REQUESTER) then
        entry[e].snoop_wait[q] := true;
        SendSnoop(q, l, SNP_CLEAN_INVALID, q);
      endif;
    endfor;
    if entry[e].op = CLEAN_UNIQUE then entry[e].op := READ_UNIQUE; endif;
    entry[e].ack_wait := true;
    entry[e].grant := UC;
    filter.present[r] := true;
    if entry[e].op = READ_SHARED then FilterSet(l, F_UNIQUE); filter.owner := r; endif;
    return;
  endif;

  -- back-invalidate the other line of the set
  if filter.valid & filter.tag != l then
    entry[e].has_victim := true;
    entry[e].victim := filter.tag;
    entry[e].victim_owned := filter.state != F_SHARED;
    if filter.state != F_SHARED then
      entry[e].victim_owner := filter.owner;
    endif;
    for q: Requester do
      if filter.present[q] then
        entry[e].victim_wait[q] := true;
        SendSnoop(q, filter.tag, SNP_CLEAN_INVALID, q);
      endif;
    endfor;
    ClearFilter();
  endif;
  if !filter.valid then
    FilterSet(l, F_SHARED);
  endif;

  -- a requester's own stale bit (silent drop) is forgotten
  if entry[e].op != CLEAN_UNIQUE & filter.present[r] then
    FilterDrop(r);
    if !filter.valid then FilterSet(l, F_SHARED); endif;
  endif;
  -- the requester lost its copy while the request waited, so it is served
  -- as ReadUnique without a forward
  lost_copy := entry[e].op = CLEAN_UNIQUE & !filter.present[r];
  if lost_copy then entry[e].op := READ_UNIQUE; endif;

  others := 0;
  for q: Requester do
    if q != r & filter.present[q] then others := others + 1; endif;
  endfor;
  has_owner := filter.state != F_SHARED & !lost_copy;
  if has_owner then o := filter.owner; endif;
  entry[e].ack_wait := true;

  switch entry[e].op
  case READ_SHARED:
    if entry[e].excl then MonitorSet(r, entry[e].lpid, l); endif;
    if !has_owner & others = 0 then MonitorClearOthers(l, r, entry[e].lpid); endif;
    entry[e].grant := SC;
    if has_owner then
      entry[e].fwd := FWD_SENT;
      entry[e].fwd_owner := o;
      entry[e].snoop_wait[o] := true;
      SendSnoop(o, l, SNP_SHARED_FWD, r);
    else
      if others = 0 then entry[e].grant := UC; endif;
      SendCompDataFromHome(e);
      rsp_net[r][l].exok := entry[e].excl;
      if others = 0 then FilterSet(l, F_UNIQUE); filter.owner := r; endif;
    endif;
    filter.present[r] := true;

  case READ_UNIQUE:
    MonitorClearOthers(l, r, entry[e].lpid);
    entry[e].grant := UC;
    if others = 0 then
      SendCompDataFromHome(e);
      rsp_net[r][l].exok := entry[e].excl;
      ClearFilter(); FilterSet(l, F_UNIQUE); filter.owner := r;
    elsif has_owner & (others = 1 | !FIX_FWD_AFTER_OTHERS) then
      entry[e].fwd := FWD_SENT;
      entry[e].fwd_owner := o;
      entry[e].snoop_wait[o] := true;
      SendSnoop(o, l, SNP_UNIQUE_FWD, r);
      for q: Requester do
        if q != r & q != o & filter.present[q] then
          entry[e].snoop_wait[q] := true;
          SendSnoop(q, l, SNP_UNIQUE, q);
        endif;
      endfor;
    else
      if has_owner then
        entry[e].fwd := FWD_AFTER_OTHERS;
        entry[e].fwd_owner := o;
      endif;
      for q: Requester do
        if q != r & filter.present[q] & !(has_owner & q = o) then
          entry[e].snoop_wait[q] := true;
          SendSnoop(q, l, SNP_UNIQUE, q);
        endif;
      endfor;
      if !FIX_UNIQUE_AFTER_INVALIDATE & !has_owner then
        SendCompDataFromHome(e);
      endif;
    endif;
    filter.present[r] := true;

  case CLEAN_UNIQUE:
    MonitorClearOthers(l, r, entry[e].lpid);
    if others = 0 then
      SendRsp(r, l, COMP, UC, 0, false, true);
      rsp_net[r][l].exok := entry[e].excl;
      entry[e].comp_sent := true;
      ClearFilter(); FilterSet(l, F_UNIQUE); filter.owner := r;
    else
      for q: Requester do
        if q != r & filter.present[q] then
          entry[e].snoop_wait[q] := true;
          SendSnoop(q, l, SNP_CLEAN_INVALID, q);
        endif;
      endfor;
      if !FIX_UNIQUE_AFTER_INVALIDATE then
        SendRsp(r, l, COMP, UC, 0, false, true);
        entry[e].comp_sent := true;
      endif;
    endif;
    filter.present[r] := true;
  else
    error "decision on an unknown request";
  endswitch;
end;


-- START

startstate
begin
  for r: Requester do
    rq[r].domain := IN_DOMAIN;
    rq[r].credits := 0;
    for l: Line do
      ClearLine(rq[r].line[l]);
      ClearFwd(rq[r].fwd[l]);
      ClearReq(req_net[r][l]);
      ClearRsp(rsp_net[r][l]);
      ClearSnp(snp_net[r][l]);
      ClearSnpRsp(snp_rsp_net[r][l]);
      ClearWb(wb_net[r][l]);
    endfor;
    grants_owed[r] := 0;
  endfor;
  ClearFilter();
  for l: Line do
    ClearCopy(cache[l]);
    ClearCopy(memory[l]);
    memory[l].valid := true;
    memory[l].value := 0;
    last_value[l] := 0;
    writes_issued[l] := 0;
    lost[l] := false;
  endfor;
  for e: Entry do ClearEntry(e); endfor;
  for r: Requester do
    for p: Lpid do
      MonitorClear(r, p);
      for l: Line do DisarmLocal(r, l, p); endfor;
    endfor;
  endfor;
  undefine maint;
  maint.active := false;
  vector_errors := 0;
  undefine grant_queue;
  grant_queue_len := 0;
  isolations := 0;
  purge_done := false;
  undefine line_user;
end;

-- REQUESTER RULES

ruleset r: Requester; l: Line do

  rule "issue ReadShared"
    l < USED_LINES & LineUser(r, l) &
    rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE & rq[r].line[l].state = I
  ==>
  begin
    if l >= FULL_LINES & isundefined(line_user[l]) then
      line_user[l] := r;
    endif;
    Issue(r, l, READ_SHARED);
  end;

  rule "issue ReadUnique"
    READ_UNIQUE_ON & l < FULL_LINES & LineUser(r, l) & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = I | rq[r].line[l].state = SC)
  ==>
  begin
    Issue(r, l, READ_UNIQUE);
  end;

  rule "issue CleanUnique"
    CLEAN_UNIQUE_ON & l < FULL_LINES & LineUser(r, l) & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = SC | rq[r].line[l].state = SD)
  ==>
  begin
    Issue(r, l, CLEAN_UNIQUE);
  end;

  rule "issue WriteBackFull"
    WRITE_BACK_ON & l < FULL_LINES & LineUser(r, l) & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = UD | rq[r].line[l].state = SD)
  ==>
  begin
    Issue(r, l, WRITE_BACK_FULL);
  end;

  rule "issue WriteEvictFull"
    WRITE_EVICT_ON & l < FULL_LINES & LineUser(r, l) & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].line[l].state = UC
  ==>
  begin
    Issue(r, l, WRITE_EVICT_FULL);
  end;

  -- Evict drops the copy at once
  rule "issue Evict"
    rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = UC | rq[r].line[l].state = SC)
  ==>
  begin
    ClearLine(rq[r].line[l]);
    LoseCopy(r, l);
    Issue(r, l, EVICT);
  end;

  rule "store"
    l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = UC | rq[r].line[l].state = UD) & writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    LocalStore(r, l);
  end;

  rule "silent clean drop"
    SILENT_DROP & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    (rq[r].line[l].state = UC | rq[r].line[l].state = SC)
  ==>
  begin
    ClearLine(rq[r].line[l]);
  end;

  rule "resend with credit"
    rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = RETRIED & rq[r].credits > 0
  ==>
  begin
    rq[r].credits := rq[r].credits - 1;
    rq[r].line[l].pend := SENT;
    assert !req_net[r][l].valid;
    req_net[r][l].valid := true; req_net[r][l].op := rq[r].line[l].op; req_net[r][l].allow_retry := false;
    req_net[r][l].excl := rq[r].line[l].excl;
    req_net[r][l].lpid := rq[r].line[l].lpid;
    if IsStash(rq[r].line[l].op) & !isundefined(rq[r].line[l].stash_to) then
      req_net[r][l].stash_to := rq[r].line[l].stash_to;
    endif;
    if rq[r].line[l].op = ATOMIC_COMPARE then
      req_net[r][l].compare := rq[r].line[l].compare;
    endif;
  end;

  -- ATOMICS, EXCLUSIVES AND STASH

  -- the requester may hold the line in any state, the home snoops it too
  rule "issue AtomicStore"
    ATOMICS & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    Issue(r, l, ATOMIC_STORE);
  end;

  rule "issue AtomicLoad"
    ATOMICS & ATOMIC_LOAD_ON & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    Issue(r, l, ATOMIC_LOAD);
  end;

  rule "receive response"
    rq[r].domain = IN_DOMAIN & rsp_net[r][l].valid &
    !(rsp_net[r][l].op = COMP_DATA & rsp_net[r][l].beats < 2)
  ==>
  var c: CacheLine; m: RspMsg;
  begin
    c := rq[r].line[l];
    m := rsp_net[r][l];
    ClearRsp(rsp_net[r][l]);
    if c.pend != SENT then error "response with no request in flight"; endif;

    switch m.op
    case RETRY_ACK:
      rq[r].line[l].pend := RETRIED;

    case COMP_DATA:
      if c.op = ATOMIC_LOAD | c.op = ATOMIC_COMPARE then
        -- the old value, and no CompAck
        if c.state != I then error "atomic completes while its requester holds the line"; endif;
        if m.comp_ack | m.grant != I then error "atomic CompData grants a state"; endif;
        EndRequest(r, l);
        return;
      endif;
      if !(c.op = READ_SHARED | c.op = READ_UNIQUE | c.op = CLEAN_UNIQUE) then
        error "CompData for a write or Evict";
      endif;
      if c.op = CLEAN_UNIQUE & c.state != I then error "CompData for CleanUnique while the copy is held"; endif;
      rq[r].line[l].state := m.grant;
      rq[r].line[l].value := m.value;
      rq[r].line[l].poison := m.poison;
      if m.poison then undefine rq[r].line[l].value; rq[r].line[l].value := 0; endif;
      EndRequest(r, l);
      TakeCompAck(r, l);
      if c.excl & c.op = READ_SHARED then
        rq[r].monitor[l][c.lpid].armed := true;
        rq[r].monitor[l][c.lpid].kept := true;
        rq[r].monitor[l][c.lpid].foreign := false;
      elsif c.excl then
        -- an exclusive CleanUnique that lost its copy and still passed
        if !m.exok then error "CompData without EXOK for an exclusive CleanUnique"; endif;
        ExclusiveStore(r, l, c.lpid);
      endif;

    case COMP:
      if c.op = CLEAN_UNIQUE & c.excl & m.grant = I then
        -- exclusive failure, the copy stays as it is
        if m.exok then error "failed exclusive CleanUnique with EXOK"; endif;
        DisarmLocal(r, l, c.lpid);
        TakeCompAck(r, l);
      elsif c.op = CLEAN_UNIQUE then
        if c.state = SC then rq[r].line[l].state := UC;
        elsif c.state = SD then rq[r].line[l].state := UD;
        else error "Comp for CleanUnique after the copy was lost";
        endif;
        TakeCompAck(r, l);
        if c.excl then
          if !m.exok then error "Comp UC without EXOK for an exclusive CleanUnique"; endif;
          ExclusiveStore(r, l, c.lpid);
        endif;
      elsif c.op = STASH_ONCE_UNIQUE then
        if m.comp_ack then error "StashOnce completion asks for CompAck"; endif;
      elsif c.op != EVICT then
        error "Comp for a request that expects data";
      endif;
      EndRequest(r, l);

    case COMP_DBID_RESP:
      if c.op = WRITE_BACK_FULL | c.op = WRITE_EVICT_FULL then
        assert !wb_net[r][l].valid;
        wb_net[r][l].valid := true;
        wb_net[r][l].copy_back := true;
        wb_net[r][l].state := c.state;
        if c.state != I then
          wb_net[r][l].value := c.value;
          wb_net[r][l].poison := c.poison;
        else
          wb_net[r][l].poison := false;
        endif;
        ClearLine(rq[r].line[l]);
      elsif c.op = ATOMIC_STORE | c.op = WRITE_UNIQUE_FULL | c.op = WRITE_UNIQUE_PTL then
        -- NonCopyBackWrData, and the request is complete
        SendWriteData(r, l);
        EndRequest(r, l);
      else
        error "CompDBIDResp for a read";
      endif;

    case DBID_RESP:
      if !(c.op = ATOMIC_LOAD | c.op = ATOMIC_COMPARE) then error "DBIDResp for a request without one"; endif;
      SendWriteData(r, l);
      rq[r].line[l].pend := SENT;
    endswitch;
  end;

  rule "receive snoop"
    rq[r].domain = IN_DOMAIN & snp_net[r][l].valid
  ==>
  var c: CacheLine; s: SnpMsg; wb_pending: boolean; t: Requester; fwd_grant: CacheState;
  begin
    c := rq[r].line[l];
    s := snp_net[r][l];
    ClearSnp(snp_net[r][l]);
    assert !snp_rsp_net[r][l].valid "second snoop response in flight";
    snp_rsp_net[r][l].valid := true;
    snp_rsp_net[r][l].isolated := false;
    snp_rsp_net[r][l].poison := false;
    wb_pending := c.pend != NONE & (c.op = WRITE_BACK_FULL | c.op = WRITE_EVICT_FULL);

    if c.state = I | (s.op = SNP_STASH_UNIQUE & !wb_pending) then
      -- a stash hint leaves the state as it is
      snp_rsp_net[r][l].op := SNP_RESP;
      snp_rsp_net[r][l].state := c.state;

    elsif !wb_pending & (s.op = SNP_MAKE_INVALID | s.op = SNP_MAKE_INVALID_STASH) then
      -- the write replaces the whole line, so dirty data is dropped
      snp_rsp_net[r][l].op := SNP_RESP;
      snp_rsp_net[r][l].state := I;
      rq[r].line[l].state := I;
      undefine rq[r].line[l].value;
      rq[r].line[l].poison := false;
      LoseCopy(r, l);

    elsif wb_pending | s.op != SNP_SHARED_FWD & s.op != SNP_UNIQUE_FWD then
      -- invalidate, return dirty data to home, never forward
      snp_rsp_net[r][l].state := I;
      if c.state = UD | c.state = SD then
        snp_rsp_net[r][l].op := SNP_RESP_DATA;
        snp_rsp_net[r][l].value := c.value;
        snp_rsp_net[r][l].poison := c.poison;
      else
        snp_rsp_net[r][l].op := SNP_RESP;
      endif;
      rq[r].line[l].state := I;
      undefine rq[r].line[l].value;
      rq[r].line[l].poison := false;
      LoseCopy(r, l);

    else
      -- forward the first beat now, the second later
      t := s.fwd_to;
      ClearSnpRsp(snp_rsp_net[r][l]);
      if s.op = SNP_SHARED_FWD then
        fwd_grant := SC;
        if c.state = UD then rq[r].line[l].state := SD;
        elsif c.state = UC then rq[r].line[l].state := SC;
        endif;
      else
        if c.state = UD | c.state = SD then fwd_grant := UD; else fwd_grant := UC; endif;
        rq[r].line[l].state := I;
        undefine rq[r].line[l].value;
        rq[r].line[l].poison := false;
        LoseCopy(r, l);
      endif;
      assert !rsp_net[t][l].valid "forwarded data meets another response";
      rsp_net[t][l].valid := true;
      rsp_net[t][l].op := COMP_DATA;
      rsp_net[t][l].grant := fwd_grant;
      rsp_net[t][l].value := c.value;
      rsp_net[t][l].poison := c.poison;
      rsp_net[t][l].beats := 1;
      rsp_net[t][l].comp_ack := true;
      rsp_net[t][l].exok := false;
      rsp_net[t][l].copy_back := false;
      rq[r].fwd[l].valid := true;
      rq[r].fwd[l].target := t;
      rq[r].fwd[l].home_state := rq[r].line[l].state;
    endif;
  end;

  rule "second forwarded beat"
    rq[r].domain = IN_DOMAIN & rq[r].fwd[l].valid
  ==>
  var t: Requester;
  begin
    t := rq[r].fwd[l].target;
    assert rsp_net[t][l].valid & rsp_net[t][l].beats = 1;
    rsp_net[t][l].beats := 2;
    assert !snp_rsp_net[r][l].valid;
    snp_rsp_net[r][l].valid := true;
    snp_rsp_net[r][l].op := SNP_RESP_FWDED;
    snp_rsp_net[r][l].state := rq[r].fwd[l].home_state;
    snp_rsp_net[r][l].poison := false;
    snp_rsp_net[r][l].isolated := false;
    ClearFwd(rq[r].fwd[l]);
  end;

  -- PROXY FOR A CLUSTER OUTSIDE THE DOMAIN

  rule "proxy snoop"
    rq[r].domain != IN_DOMAIN & snp_net[r][l].valid
  ==>
  begin
    ClearSnp(snp_net[r][l]);
    assert !snp_rsp_net[r][l].valid;
    snp_rsp_net[r][l].valid := true;
    snp_rsp_net[r][l].op := SNP_RESP;
    snp_rsp_net[r][l].state := I;
    snp_rsp_net[r][l].poison := false;
    snp_rsp_net[r][l].isolated := rq[r].domain = ISOLATED;
  end;

  rule "proxy response"
    rq[r].domain = ISOLATED & rsp_net[r][l].valid &
    !(rsp_net[r][l].op = COMP_DATA & rsp_net[r][l].beats < 2)
  ==>
  var m: RspMsg;
  begin
    m := rsp_net[r][l];
    ClearRsp(rsp_net[r][l]);
    if m.op = COMP_DBID_RESP | m.op = DBID_RESP then
      assert !wb_net[r][l].valid;
      wb_net[r][l].valid := true;
      wb_net[r][l].copy_back := m.copy_back;
      wb_net[r][l].state := UD;
      wb_net[r][l].value := 0;
      wb_net[r][l].poison := true;
    elsif m.comp_ack then
      TakeCompAck(r, l);
    endif;
  end;

  -- the forward was cut after its first beat
  rule "proxy second forwarded beat"
    rq[r].domain = ISOLATED & rq[r].fwd[l].valid
  ==>
  var t: Requester;
  begin
    t := rq[r].fwd[l].target;
    if FIX_PROXY_FWD_BEATS then
      assert rsp_net[t][l].valid & rsp_net[t][l].beats = 1;
      rsp_net[t][l].beats := 2;
      rsp_net[t][l].poison := true;
      undefine rsp_net[t][l].value;
      rsp_net[t][l].value := 0;
      assert !snp_rsp_net[r][l].valid;
      snp_rsp_net[r][l].valid := true;
      snp_rsp_net[r][l].op := SNP_RESP_FWDED;
      snp_rsp_net[r][l].state := I;
    else
      assert !snp_rsp_net[r][l].valid;
      snp_rsp_net[r][l].valid := true;
      snp_rsp_net[r][l].op := SNP_RESP;
      snp_rsp_net[r][l].state := I;
    endif;
    snp_rsp_net[r][l].poison := false;
    snp_rsp_net[r][l].isolated := true;
    ClearFwd(rq[r].fwd[l]);
  end;

  -- HOME REQUEST INGRESS

  rule "home takes request"
    req_net[r][l].valid
  ==>
  var m: ReqMsg; found: boolean; chosen: Entry; behind: boolean;
  begin
    m := req_net[r][l];
    ClearReq(req_net[r][l]);
    found := false;
    for e: Entry do
      if !found & ((m.allow_retry & entry[e].state = E_FREE) |
                   (!m.allow_retry & entry[e].state = E_RESERVED & entry[e].req = r)) then
        found := true;
        chosen := e;
      endif;
    endfor;
    if !found then
      if !m.allow_retry then error "resent request finds no reserved entry"; endif;
      SendRsp(r, l, RETRY_ACK, I, 0, false, false);
      QueueRetried(r);
    else
      behind := false;
      for f: Entry do
        if entry[f].state = E_SLEEP & entry[f].line = l then behind := true; endif;
      endfor;
      ClearEntry(chosen);
      entry[chosen].state := E_SLEEP;
      entry[chosen].req := r;
      entry[chosen].line := l;
      entry[chosen].op := m.op;
      entry[chosen].behind := behind;
      entry[chosen].excl := m.excl;
      entry[chosen].lpid := m.lpid;
      if IsStash(m.op) then entry[chosen].stash_to := m.stash_to; endif;
      if m.op = ATOMIC_COMPARE then entry[chosen].compare := m.compare; endif;
      if CanDecide(chosen) then Decide(chosen); RetireDone(); endif;
    endif;
  end;

  rule "home takes write data"
    wb_net[r][l].valid
  ==>
  var m: WbDataMsg; done: boolean;
  begin
    m := wb_net[r][l];
    ClearWb(wb_net[r][l]);
    done := false;
    for e: Entry do
      if entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].req = r & entry[e].data_wait then
        entry[e].data_wait := false;
        done := true;
        if !m.copy_back then
          entry[e].operand_poison := m.poison;
          TryExecute(e);
        -- a CopyBack counts only while the filter still shows its sender
        elsif m.state != I & (FilterHolds(l, r) | !FIX_COPYBACK_PRESENCE) then
          assert ValueOk(l, m.value, m.poison) "CopyBack carries stale data";
          if m.state = UD | m.state = SD | m.poison then
            HomeWriteDirty(l, m.value, m.poison);
          elsif !cache[l].valid then
            cache[l].valid := true; cache[l].dirty := false;
            cache[l].value := m.value; cache[l].poison := false;
          endif;
        endif;
        if m.copy_back & FilterHolds(l, r) & !filter.rebuild then FilterDrop(r); endif;
      endif;
    endfor;
    if !done then error "write data with no transaction"; endif;
    RetireDone();
  end;

  rule "home takes snoop response"
    snp_rsp_net[r][l].valid
  ==>
  var m: SnpRspMsg; done: boolean;
  begin
    m := snp_rsp_net[r][l];
    ClearSnpRsp(snp_rsp_net[r][l]);
    done := false;
    if maint.active & maint.line = l & maint.wait[r] then
      -- rebuild broadcast: dirty data goes to the system cache
      done := true;
      maint.wait[r] := false;
      if m.op = SNP_RESP_DATA then HomeWriteDirty(l, m.value, m.poison); maint.dirty := true; endif;
      if !exists q: Requester do maint.wait[q] endexists then
        assert Rebuilding(l) "rebuilt way changed under the maintenance entry";
        if !maint.dirty & Unpurged() & FIX_REBUILD_ISOLATED_POISON then HomePoison(l); endif;
        ClearFilter();
        undefine maint;
        maint.active := false;
      endif;
    endif;
    for e: Entry do
      if !done & entry[e].state = E_ACTIVE & entry[e].has_victim & entry[e].victim = l &
         entry[e].victim_wait[r] then
        -- back-invalidation
        done := true;
        entry[e].victim_wait[r] := false;
        if m.op = SNP_RESP_DATA then HomeWriteDirty(l, m.value, m.poison); endif;
        if m.isolated & entry[e].victim_owned & entry[e].victim_owner = r then
          HomePoison(l);
        endif;
        if !VictimWaiting(e) then
          entry[e].has_victim := false;
          undefine entry[e].victim;
          undefine entry[e].victim_owner;
        endif;
      elsif !done & entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].snoop_wait[r] &
            entry[e].op = STASH_ONCE_UNIQUE & !FIX_STASH_WRITEBACK_ANSWER then
        -- the answer leaves the filter alone, and dirty data only drops the cache copy
        done := true;
        entry[e].snoop_wait[r] := false;
        if m.op = SNP_RESP_DATA then ClearCopy(cache[l]); endif;
        if !Waiting(e) then FinishSnoops(e); endif;
      elsif !done & entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].snoop_wait[r] then
        done := true;
        entry[e].snoop_wait[r] := false;
        if m.op = SNP_RESP_DATA then
          HomeWriteDirty(l, m.value, m.poison);
          if entry[e].rebuilds then entry[e].rebuild_dirty := true; endif;
        endif;
        -- once the way is rebuild pending, the owner it showed is unknown
        if m.isolated & (FilterOwner(l, r) | (Rebuilding(l) & FIX_REBUILD_ISOLATED_POISON)) then
          entry[e].lost_owner := true;
          if FIX_ISOLATED_OWNER_POISON then HomePoison(l); endif;
        endif;
        if FilterHolds(l, r) & !filter.rebuild then
          if m.state = I then
            FilterDrop(r);
            if !filter.valid then FilterSet(l, F_SHARED); endif;
          elsif m.state = SD then
            filter.state := F_DIRTY_SHARED; filter.owner := r;
          elsif m.state = SC & filter.state != F_SHARED & filter.owner = r then
            filter.state := F_SHARED; undefine filter.owner;
          endif;
        endif;
        if m.op = SNP_RESP_FWDED & r = entry[e].fwd_owner & entry[e].fwd = FWD_SENT then
          entry[e].fwd := FWD_NONE;
          entry[e].comp_sent := true;
          if entry[e].op = READ_UNIQUE & !Rebuilding(l) then
            ClearFilter(); FilterSet(l, F_UNIQUE);
            filter.present[entry[e].req] := true; filter.owner := entry[e].req;
          endif;
        endif;
        if !Waiting(e) then FinishSnoops(e); endif;
      endif;
    endfor;
    if !done then error "snoop response with no snoop"; endif;
    RetireDone();
  end;

endruleset;

ruleset r: Requester; l: Line; p: Lpid do
  rule "issue exclusive ReadShared"
    EXCLUSIVES & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].line[l].state = I & !rq[r].monitor[l][p].armed
  ==>
  begin
    Issue(r, l, READ_SHARED);
    rq[r].line[l].excl := true; rq[r].line[l].lpid := p;
    req_net[r][l].excl := true; req_net[r][l].lpid := p;
  end;

  -- a pair that cannot store ends as a failed store-exclusive
  rule "exclusive store"
    EXCLUSIVES & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].monitor[l][p].armed
  ==>
  begin
    switch rq[r].line[l].state
    case UC, UD:
      -- the cluster's own monitor decides while it kept the line
      if rq[r].monitor[l][p].kept then
        ExclusiveStore(r, l, p);
      else
        DisarmLocal(r, l, p);
      endif;
    case SC, SD:
      Issue(r, l, CLEAN_UNIQUE);
      rq[r].line[l].excl := true; rq[r].line[l].lpid := p;
      req_net[r][l].excl := true; req_net[r][l].lpid := p;
    else
      DisarmLocal(r, l, p);
    endswitch;
  end;
endruleset;

ruleset r: Requester; l: Line; v: 0..COMPARE_VALUES-1 do
  rule "issue AtomicCompare"
    ATOMICS & COMPARE_ON & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    Issue(r, l, ATOMIC_COMPARE);
    rq[r].line[l].compare := v;
    req_net[r][l].compare := v;
  end;
endruleset;

-- the target may be any cluster, the requester and isolated ones included
ruleset r: Requester; l: Line; t: Requester do
  rule "issue StashOnceUnique"
    STASHING & STASH_ONCE_ON & (SELF_STASH_ON | t != r) & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].line[l].state = I
  ==>
  begin
    IssueStash(r, l, STASH_ONCE_UNIQUE, t);
  end;

  rule "issue WriteUniqueFullStash"
    STASHING & WU_FULL_ON & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].line[l].state = I & writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    IssueStash(r, l, WRITE_UNIQUE_FULL, t);
  end;

  rule "issue WriteUniquePtlStash"
    STASHING & (SELF_STASH_ON | t != r) & l < FULL_LINES & rq[r].domain = IN_DOMAIN & rq[r].line[l].pend = NONE &
    rq[r].line[l].state = I & writes_issued[l] < MAX_VALUE
  ==>
  begin
    writes_issued[l] := writes_issued[l] + 1;
    IssueStash(r, l, WRITE_UNIQUE_PTL, t);
  end;
endruleset;

ruleset r: Requester do
  rule "orderly domain exit"
    DOMAIN_EXIT & rq[r].domain = IN_DOMAIN & rq[r].credits = 0 &
    forall l: Line do
      rq[r].line[l].state = I & rq[r].line[l].pend = NONE & !rq[r].fwd[l].valid &
      !snp_net[r][l].valid & !rsp_net[r][l].valid & !req_net[r][l].valid
    endforall
  ==>
  begin
    rq[r].domain := OUT_OF_DOMAIN;
  end;

  rule "domain entry"
    rq[r].domain = OUT_OF_DOMAIN
  ==>
  begin
    rq[r].domain := IN_DOMAIN;
  end;

  -- the cluster goes silent and its port takes over
  rule "isolate"
    ISOLATION & rq[r].domain = IN_DOMAIN & isolations = 0
  ==>
  var found: boolean;
  begin
    isolations := 1;
    rq[r].domain := ISOLATED;
    for p: Lpid do MonitorClear(r, p); endfor;
    for l: Line do
      if rq[r].line[l].state != I | rq[r].line[l].pend != NONE | rq[r].fwd[l].valid |
         FilterOwner(l, r) |
         exists e: Entry do
           entry[e].state = E_ACTIVE & entry[e].has_victim & entry[e].victim = l &
           entry[e].victim_owned & entry[e].victim_owner = r
         endexists then
        lost[l] := true;
      endif;
      ClearLine(rq[r].line[l]);
      for p: Lpid do DisarmLocal(r, l, p); endfor;
    endfor;
    -- unused grants go back with PCrdReturn
    while rq[r].credits > 0 do
      rq[r].credits := rq[r].credits - 1;
      found := false;
      for e: Entry do
        if !found & entry[e].state = E_RESERVED & entry[e].req = r then
          found := true;
          GrantNext(e);
        endif;
      endfor;
      assert found "PCrdReturn with no reserved entry";
    endwhile;
  end;
endruleset;

-- HOME PASSES

ruleset e: Entry do
  rule "home decision pass"
    CanDecide(e)
  ==>
  begin
    Decide(e);
    RetireDone();
  end;

endruleset;

-- FILTER VECTOR REBUILD

-- the line stays known, its holders do not
rule "filter vector word lost"
  VECTOR_ERRORS & vector_errors = 0 & filter.valid & !filter.rebuild
==>
begin
  vector_errors := 1;
  filter.rebuild := true;
  filter.state := F_SHARED;
  undefine filter.owner;
  for r: Requester do filter.present[r] := false; endfor;
end;

-- it queues behind every request on the line, active or asleep
rule "maintenance entry takes the line"
  VECTOR_ERRORS & !maint.active & filter.valid & filter.rebuild &
  !exists e: Entry do
    (entry[e].state = E_ACTIVE &
     (entry[e].line = filter.tag | (entry[e].has_victim & entry[e].victim = filter.tag))) |
    (entry[e].state = E_SLEEP & entry[e].line = filter.tag)
  endexists
==>
var l: Line;
begin
  l := filter.tag;
  maint.active := true;
  maint.line := l;
  maint.dirty := false;
  for q: Requester do
    -- clusters outside the domain are answered by their port
    maint.wait[q] := true;
    SendSnoop(q, l, SNP_CLEAN_INVALID, q);
  endfor;
  if !exists q: Requester do maint.wait[q] endexists then
    ClearFilter();
    undefine maint;
    maint.active := false;
  endif;
end;

-- filter purge after isolation, set by set while no entry maps to it
ruleset r: Requester do
  rule "filter purge"
    rq[r].domain = ISOLATED & filter.valid & filter.present[r] &
    forall e: Entry do entry[e].state != E_ACTIVE & entry[e].state != E_SLEEP endforall
  ==>
  var l: Line;
  begin
    l := filter.tag;
    if FilterOwner(l, r) then HomePoison(l); endif;
    FilterDrop(r);
  end;
endruleset;

-- the purge ends once no filter way can name the isolated cluster, and never
-- while a rebuild is waiting or running, by the maintenance entry or by a
-- request that reached the pending way first
rule "purge ends"
  VECTOR_ERRORS & ISOLATION & isolations = 1 & !purge_done & !maint.active &
  !(filter.valid & filter.rebuild) &
  (!FIX_PURGE_WAITS_FOR_REBUILD | !exists e: Entry do entry[e].state = E_ACTIVE & entry[e].rebuilds endexists) &
  forall r: Requester do rq[r].domain = ISOLATED -> !(filter.valid & filter.present[r]) endforall
==>
begin
  purge_done := true;
end;

-- PROPERTIES

invariant "one unique holder per line"
  forall l: Line do
    forall r: Requester do
      (rq[r].line[l].state = UC | rq[r].line[l].state = UD) ->
      forall q: Requester do q != r -> rq[q].line[l].state = I endforall
    endforall
  endforall;

invariant "one dirty owner per line"
  forall l: Line do
    forall r: Requester do
      (rq[r].line[l].state = SD | rq[r].line[l].state = UD) ->
      forall q: Requester do q != r -> (rq[q].line[l].state != SD & rq[q].line[l].state != UD) endforall
    endforall
  endforall;

invariant "filter presence covers every holder"
  forall l: Line do
    forall r: Requester do
      (rq[r].line[l].state != I |
       (rsp_net[r][l].valid & rsp_net[r][l].op = COMP_DATA & rsp_net[r][l].grant != I)) ->
      (FilterHolds(l, r) |
       (maint.active & maint.line = l & maint.wait[r]) |
       exists e: Entry do
         entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].rebuilds & entry[e].snoop_wait[r]
       endexists |
       exists e: Entry do
         entry[e].state = E_ACTIVE & entry[e].has_victim & entry[e].victim = l &
         entry[e].victim_wait[r]
       endexists)
    endforall
  endforall;

invariant "every copy holds the last written value or poison"
  forall l: Line do
    forall r: Requester do
      rq[r].line[l].state != I -> ValueOk(l, rq[r].line[l].value, rq[r].line[l].poison)
    endforall
  endforall;

invariant "filter unique state names one holder outside a transaction"
  filter.valid & filter.state = F_UNIQUE ->
    (filter.present[filter.owner] &
     (PresentCount() = 1 | LineActive(filter.tag)));

-- a line that no cluster or message holds dirty is up to date at the home
invariant "no dirty data lost"
  forall l: Line do
    lost[l] | HomeUpToDate(l) |
    exists r: Requester do
      rq[r].line[l].state = UD | rq[r].line[l].state = SD |
      (snp_rsp_net[r][l].valid & snp_rsp_net[r][l].op = SNP_RESP_DATA) |
      (wb_net[r][l].valid & wb_net[r][l].copy_back &
       (wb_net[r][l].state = UD | wb_net[r][l].state = SD)) |
      (rsp_net[r][l].valid & rsp_net[r][l].op = COMP_DATA & rsp_net[r][l].grant = UD)
    endexists |
    -- a WriteUniqueFull drops dirty copies before its own data arrives
    exists e: Entry do
      entry[e].state = E_ACTIVE & entry[e].line = l & entry[e].op = WRITE_UNIQUE_FULL &
      entry[e].exec_wait
    endexists
  endforall;

liveness "every request completes"
  forall r: Requester do
    forall l: Line do
      (rq[r].line[l].pend = NONE | rq[r].domain = ISOLATED) &
      !req_net[r][l].valid & !rsp_net[r][l].valid
    endforall
  endforall &
  forall e: Entry do entry[e].state = E_FREE endforall &
  !maint.active & !filter.rebuild;
