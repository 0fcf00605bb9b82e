-- Rosella-DCOH tag pipeline model

const
  LINE_COUNT: 3;
  PORT_COUNT: 2;
  MSHR_COUNT: 2;
  SNOOP_SLOTS: 1;
  WRITE_LIMIT: 1;
  RECORD_DELAY: 2;
  PARTIAL_WRITES: false;
  HOST_WRITEBACKS: false;

  -- Weakened rules, selected by FAULT (0 checks the rules as specified)
  FAULT: 0;
  F_NO_EPOCH_CHECK: 1;
  F_NO_MSHR_BYPASS: 2;
  F_SNOOP_BEFORE_GO: 3;
  F_EVICT_WAIT_PULSE: 4;
  F_VICTIM_AT_C4: 5;
  F_CLEAN_EVICT_IN_SLICE: 6;
  F_PARK_WITHOUT_RECHECK: 7;
  F_SNOOP_KEEPS_LATE_UPGRADE: 8;

type
  LineId: scalarset(LINE_COUNT);
  PortId: scalarset(PORT_COUNT);
  MshrId: scalarset(MSHR_COUNT);
  Way: 0..1;
  SnoopSlot: 0..SNOOP_SLOTS-1;
  Version: 0..WRITE_LIMIT;
  Attempt: 0..1;

  TagState: enum { TAG_I, TAG_S, TAG_E, TAG_M };
  ReadOp: enum { RD_SHARED, RD_OWN, RD_OWN_NO_DATA };
  GoKind: enum { GO_NONE, GO_S, GO_E, GO_M };
  SnoopOp: enum { SNP_INV, SNP_DATA };
  RspOp: enum { RSP_I, RSP_S, RSP_FWD_M };

  -- A pend way is reserved by a pending fill for its line
  TagEntry: record
    state: TagState;
    line: LineId;
    data: Version;
    pend: boolean;
  end;

  WbbEntry: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
    data: Version;
    presented: boolean;
  end;

  MshrPhase: enum {
    M_FREE, M_READY, M_PRESENTED, M_SENT, M_NEED_WBB, M_FILL_READY, M_FILLING, M_DRAIN
  };
  Mshr: record
    phase: MshrPhase;
    line: LineId;
    way: Way;
    op: ReadOp;
    write: boolean;
    upgrade: boolean;
    go: GoKind;
    data_in: boolean;
    data: Version;
    poisoned: boolean;
    attempt: Attempt;
    final: Version;
  end;

  MshrTable: array[MshrId] of Mshr;

  WaitKind: enum { WAIT_MSHR, WAIT_ANY_MSHR, WAIT_WBB };
  PortState: enum {
    P_IDLE, P_READY, P_PIPE, P_PARKED, P_MERGED, P_WRITE_WAIT, P_FLIGHT, P_RECORDED
  };
  Port: record
    state: PortState;
    line: LineId;
    write: boolean;
    full: boolean;
    wait: WaitKind;
    mshr: MshrId;
    attempt: Attempt;
    data: Version;
    age: 0..RECORD_DELAY;
  end;

  SnoopPhase: enum { SN_WAIT_FILL, SN_QUEUED, SN_PIPE, SN_WAIT_EVICT, SN_DONE };
  SnoopEntry: record
    line: LineId;
    op: SnoopOp;
    phase: SnoopPhase;
    out: boolean;
    upgrade: boolean;
    rsp: RspOp;
    data: Version;
  end;

  -- Tag pipeline stage, which in C3 also holds what the op saw in C2
  OpKind: enum { OP_PORT, OP_SNOOP, OP_FILL };
  StageOp: record
    valid: boolean;
    kind: OpKind;
    port: PortId;
    line: LineId;
    mshr: MshrId;
    cam_mshr: boolean;
    hit_mshr: MshrId;
    mshr_open: boolean;
    deliverable: boolean;
    epoch: Attempt;
    value: Version;
    mshr_free: boolean;
    wbb_hit: boolean;
    wbb_presented: boolean;
    wbb_free: boolean;
  end;

  -- C4: tag write in progress and the victim leaving for the writeback buffer
  WriteStage: record
    writes: boolean;
    victim: boolean;
    line: LineId;
    dirty: boolean;
    data: Version;
  end;

  HostCopy: enum { H_I, H_M };
  DirState: enum { D_I, D_S, D_O };
  HostSnoop: enum { HS_NONE, HS_INV, HS_DATA };
  DevRequest: record
    active: boolean;
    op: ReadOp;
    tag: MshrId;
    data_sent: boolean;
    go_sent: boolean;
  end;
  Home: record
    mem: Version;
    copy: HostCopy;
    dir: DirState;
    snoop: HostSnoop;
    req: DevRequest;
    latest: Version;
  end;

  HostEvent: enum {
    EV_NONE, EV_ACCEPT, EV_SNP_INV, EV_SNP_DATA, EV_GO, EV_DATA, EV_GO_DATA,
    EV_GO_SNP_INV, EV_HOST_WRITE, EV_HOST_WRITEBACK
  };

var
  tags: array[Way] of TagEntry;
  lru: Way;
  wbb: WbbEntry;
  mshrs: MshrTable;
  ports: array[PortId] of Port;
  snoops: array[SnoopSlot] of SnoopEntry;
  snoop_count: 0..SNOOP_SLOTS;
  c1: StageOp;
  c2: StageOp;
  c3: StageOp;
  c4: WriteStage;
  homes: array[LineId] of Home;
  budget: 0..WRITE_LIMIT;

  -- Wake pulses and parks of the current cycle, false between cycles
  mshr_freed: array[MshrId] of boolean;
  wbb_freed: boolean;
  parked_now: array[PortId] of boolean;

-- Queries

function GoGrant(g: GoKind): boolean;
begin
  return g = GO_S | g = GO_E | g = GO_M;
end;

function MshrOn(m: MshrId; l: LineId): boolean;
begin
  return mshrs[m].phase != M_FREE & mshrs[m].line = l;
end;

function LineHasMshr(l: LineId): boolean;
begin
  return exists m: MshrId do MshrOn(m, l) endexists;
end;

function InFlight(m: MshrId): boolean;
begin
  return exists p: PortId do ports[p].state = P_FLIGHT & ports[p].mshr = m endexists;
end;

-- Host data with the write bytes of a partial write merged over it
function MergedValue(write: boolean; value: Version): Version;
begin
  if write then
    return value + 1;
  endif;
  return value;
end;

function RequestOut(m: MshrId): boolean;
begin
  return (mshrs[m].phase = M_PRESENTED | mshrs[m].phase = M_SENT) & mshrs[m].go = GO_NONE;
end;

function AwaitingFill(m: MshrId): boolean;
begin
  return (mshrs[m].phase = M_SENT & GoGrant(mshrs[m].go))
    | mshrs[m].phase = M_FILL_READY | mshrs[m].phase = M_FILLING
    | mshrs[m].phase = M_NEED_WBB;
end;

function LineAwaitingFill(l: LineId): boolean;
begin
  return exists m: MshrId do MshrOn(m, l) & AwaitingFill(m) endexists;
end;

function SnoopPending(l: LineId): boolean;
begin
  return exists i: SnoopSlot do i < snoop_count & snoops[i].line = l endexists;
end;

function SnoopSlotOf(l: LineId): SnoopSlot;
begin
  for i: SnoopSlot do
    if i < snoop_count then
      if snoops[i].line = l then
        return i;
      endif;
    endif;
  endfor;
  error "snoop op without a tracker entry";
end;

function ReadLaneBusy(): boolean;
begin
  return exists m: MshrId do mshrs[m].phase = M_PRESENTED endexists;
end;

function HostMaySnoop(l: LineId): boolean;
begin
  return homes[l].snoop = HS_NONE & homes[l].copy = H_I & snoop_count < SNOOP_SLOTS;
end;

function Quiet(): boolean;
begin
  return (forall p: PortId do ports[p].state = P_IDLE endforall)
    & (forall m: MshrId do mshrs[m].phase = M_FREE endforall)
    & (forall l: LineId do !homes[l].req.active & homes[l].snoop = HS_NONE endforall)
    & !wbb.valid & snoop_count = 0 & !c1.valid & !c2.valid & !c3.valid & !c4.writes;
end;

-- Port side

procedure ClearPort(p: PortId);
begin
  undefine ports[p];
  ports[p].state := P_IDLE;
end;

procedure Replay(p: PortId);
begin
  ports[p].state := P_READY;
  undefine ports[p].wait;
  undefine ports[p].mshr;
  undefine ports[p].attempt;
  undefine ports[p].data;
  undefine ports[p].age;
end;

-- Park at C3, or redispatch at once if the condition already holds
procedure Park(p: PortId; wait: WaitKind);
var
  met: boolean;
begin
  switch wait
  case WAIT_ANY_MSHR:
    met := exists m: MshrId do mshrs[m].phase = M_FREE endexists;
  case WAIT_WBB:
    met := !wbb.valid;
  case WAIT_MSHR:
    met := false;
  endswitch;
  if met & FAULT != F_PARK_WITHOUT_RECHECK then
    Replay(p);
  else
    ports[p].state := P_PARKED;
    ports[p].wait := wait;
    undefine ports[p].mshr;
    parked_now[p] := true;
  endif;
end;

procedure ParkOnMshr(p: PortId; m: MshrId);
begin
  if !MshrOn(m, ports[p].line) & FAULT != F_PARK_WITHOUT_RECHECK then
    Replay(p);
  else
    ports[p].state := P_PARKED;
    ports[p].wait := WAIT_MSHR;
    ports[p].mshr := m;
    parked_now[p] := true;
  endif;
end;

procedure Deliver(p: PortId; m: MshrId; epoch: Attempt; value: Version);
begin
  ports[p].state := P_FLIGHT;
  ports[p].mshr := m;
  ports[p].attempt := epoch;
  ports[p].data := value;
  ports[p].age := 0;
end;

procedure Resolve(p: PortId; commit: boolean);
begin
  assert ports[p].state = P_RECORDED | ports[p].state = P_FLIGHT "spec ID resolved twice";
  if commit then
    assert ports[p].data = mshrs[ports[p].mshr].final "committed a stale speculative delivery";
    ClearPort(p);
  else
    Replay(p);
  endif;
end;

procedure ResolveRecorded(m: MshrId; commit: boolean);
begin
  for p: PortId do
    if ports[p].state = P_RECORDED & ports[p].mshr = m then
      Resolve(p, commit);
    endif;
  endfor;
end;

-- MSHR slice

procedure ClearMshr(m: MshrId);
begin
  undefine mshrs[m];
  mshrs[m].phase := M_FREE;
  mshr_freed[m] := true;
  for p: PortId do
    if ports[p].state = P_MERGED & ports[p].mshr = m then
      Replay(p);
    endif;
  endfor;
end;

procedure ResetAttempt(m: MshrId);
begin
  mshrs[m].go := GO_NONE;
  mshrs[m].data_in := false;
  undefine mshrs[m].data;
  mshrs[m].poisoned := false;
end;

procedure Poison(m: MshrId);
begin
  if mshrs[m].poisoned then
    return;
  endif;
  mshrs[m].poisoned := true;
  undefine mshrs[m].data;
  mshrs[m].attempt := 1 - mshrs[m].attempt;
  ResolveRecorded(m, false);
end;

-- Place a CleanEvict for a poisoned GO-E or GO-M, then resend
procedure CleanEvictOrWait(m: MshrId; free: boolean);
begin
  if !free then
    mshrs[m].phase := M_NEED_WBB;
  else
    assert !wbb.valid "writeback entry overwritten";
    wbb.valid := true;
    wbb.line := mshrs[m].line;
    wbb.dirty := false;
    undefine wbb.data;
    wbb.presented := false;
    ResetAttempt(m);
    mshrs[m].phase := M_READY;
  endif;
end;

procedure TryEnd(m: MshrId);
var
  l: LineId;
begin
  l := mshrs[m].line;
  if GoGrant(mshrs[m].go) & (mshrs[m].op = RD_OWN_NO_DATA | mshrs[m].data_in) then
    if mshrs[m].poisoned then
      if mshrs[m].go != GO_S & FAULT = F_CLEAN_EVICT_IN_SLICE then
        CleanEvictOrWait(m, !wbb.valid);
      elsif mshrs[m].go != GO_S then
        -- A fill op that installs nothing takes the writeback entry in C3
        mshrs[m].phase := M_FILL_READY;
      else
        ResetAttempt(m);
        mshrs[m].phase := M_READY;
      endif;
    else
      if mshrs[m].op = RD_OWN_NO_DATA then
        mshrs[m].final := homes[l].latest;
      else
        assert mshrs[m].data = homes[l].latest "attempt ended with stale host data";
        mshrs[m].final := mshrs[m].data;
      endif;
      if mshrs[m].write then
        mshrs[m].final := mshrs[m].final + 1;
      endif;
      ResolveRecorded(m, true);
      mshrs[m].phase := M_FILL_READY;
    endif;
  endif;
end;

procedure DeviceGo(m: MshrId; kind: GoKind);
begin
  if !(mshrs[m].phase = M_SENT & mshrs[m].go = GO_NONE) then
    error "GO for a tag with no request waiting";
  endif;
  mshrs[m].go := kind;
  TryEnd(m);
end;

procedure DeviceData(m: MshrId; value: Version);
begin
  if !(mshrs[m].phase = M_SENT & !mshrs[m].data_in & mshrs[m].op != RD_OWN_NO_DATA) then
    error "host data for a tag that expects none";
  endif;
  mshrs[m].data_in := true;
  if !mshrs[m].poisoned then
    mshrs[m].data := value;
    if mshrs[m].go = GO_NONE then
      for p: PortId do
        if ports[p].state = P_MERGED & ports[p].mshr = m then
          Deliver(p, m, mshrs[m].attempt, MergedValue(mshrs[m].write, value));
        endif;
      endfor;
    endif;
  endif;
  TryEnd(m);
end;

-- Snoop arrives: check the MSHRs now, run the tag op later
procedure DeviceSnoop(l: LineId; op: SnoopOp);
var
  i: SnoopSlot;
begin
  assert snoop_count < SNOOP_SLOTS "snoop tracker overflow";
  i := snoop_count;
  snoop_count := snoop_count + 1;
  snoops[i].line := l;
  snoops[i].op := op;
  snoops[i].phase := SN_QUEUED;
  snoops[i].out := false;
  undefine snoops[i].upgrade;
  undefine snoops[i].rsp;
  undefine snoops[i].data;
  for m: MshrId do
    if MshrOn(m, l) then
      if RequestOut(m) then
        snoops[i].out := true;
        snoops[i].upgrade := mshrs[m].upgrade;
        if op = SNP_INV then
          Poison(m);
          mshrs[m].upgrade := false;
        endif;
      elsif AwaitingFill(m) then
        snoops[i].phase := SN_WAIT_FILL;
      endif;
    endif;
  endfor;
end;

-- Home agent

procedure FreeRequest(l: LineId);
begin
  undefine homes[l].req;
  homes[l].req.active := false;
end;

procedure SendSnoop(l: LineId; op: SnoopOp);
begin
  if op = SNP_INV then
    homes[l].snoop := HS_INV;
  else
    homes[l].snoop := HS_DATA;
  endif;
  DeviceSnoop(l, op);
end;

procedure SendGo(l: LineId; kind: GoKind);
var
  m: MshrId;
begin
  if homes[l].copy = H_M then
    homes[l].mem := homes[l].latest;
    homes[l].copy := H_I;
  endif;
  if kind != GO_S then
    homes[l].dir := D_O;
  elsif homes[l].dir = D_I then
    homes[l].dir := D_S;
  endif;
  m := homes[l].req.tag;
  homes[l].req.go_sent := true;
  if homes[l].req.op = RD_OWN_NO_DATA | homes[l].req.data_sent then
    FreeRequest(l);
  endif;
  DeviceGo(m, kind);
end;

procedure SendData(l: LineId);
var
  m: MshrId;
begin
  m := homes[l].req.tag;
  homes[l].req.data_sent := true;
  if homes[l].req.go_sent then
    FreeRequest(l);
  endif;
  DeviceData(m, homes[l].mem);
end;

procedure HostWrites(l: LineId);
begin
  assert homes[l].mem = homes[l].latest "host took ownership of stale data";
  homes[l].copy := H_M;
  if budget > 0 then
    budget := budget - 1;
    homes[l].latest := homes[l].latest + 1;
  endif;
end;

procedure HostWritesBack(l: LineId);
begin
  homes[l].mem := homes[l].latest;
  homes[l].copy := H_I;
end;

procedure HostAccepts();
var
  l: LineId;
begin
  -- Read lane
  for m: MshrId do
    if mshrs[m].phase = M_PRESENTED then
      l := mshrs[m].line;
      if homes[l].req.active then
        error "second read-type request for a line";
      endif;
      if homes[l].dir = D_O then
        error "read-type request for a line the device owns";
      endif;
      homes[l].req.active := true;
      homes[l].req.op := mshrs[m].op;
      homes[l].req.tag := m;
      homes[l].req.data_sent := false;
      homes[l].req.go_sent := false;
      mshrs[m].phase := M_SENT;
    endif;
  endfor;

  -- Evict lane
  if wbb.valid & wbb.presented then
    l := wbb.line;
    if homes[l].dir != D_O then
      error "evict from a device that does not own the line";
    endif;
    if wbb.dirty then
      assert wbb.data = homes[l].latest "DirtyEvict carries stale data";
      homes[l].mem := wbb.data;
    else
      assert homes[l].mem = homes[l].latest "CleanEvict of a line memory does not hold";
    endif;
    homes[l].dir := D_I;
    if FAULT = F_EVICT_WAIT_PULSE then
      for i: SnoopSlot do
        if i < snoop_count then
          if snoops[i].phase = SN_WAIT_EVICT & snoops[i].line = l then
            snoops[i].phase := SN_DONE;
          endif;
        endif;
      endfor;
    endif;
    undefine wbb;
    wbb.valid := false;
    wbb_freed := true;
  endif;
end;

procedure HomeSnoopResponse();
var
  l: LineId;
  rsp: RspOp;
begin
  l := snoops[0].line;
  rsp := snoops[0].rsp;
  if rsp = RSP_FWD_M then
    if homes[l].dir != D_O then
      error "RspFwdM from a device that does not own the line";
    endif;
    homes[l].mem := snoops[0].data;
  endif;
  if homes[l].snoop = HS_INV then
    if rsp = RSP_S then
      error "RspS to SnpInv";
    endif;
    homes[l].dir := D_I;
    HostWrites(l);
  else
    if rsp = RSP_I then
      homes[l].dir := D_I;
    else
      homes[l].dir := D_S;
    endif;
    assert homes[l].mem = homes[l].latest "host read stale data";
  endif;
  homes[l].snoop := HS_NONE;
  for i: SnoopSlot do
    if i + 1 < snoop_count then
      snoops[i] := snoops[i + 1];
    endif;
  endfor;
  snoop_count := snoop_count - 1;
  undefine snoops[snoop_count];
end;

procedure ApplyHostEvent(ev: HostEvent; l: LineId; kind: GoKind);
begin
  switch ev
  case EV_NONE:
  case EV_ACCEPT:
    HostAccepts();
  case EV_SNP_INV:
    SendSnoop(l, SNP_INV);
  case EV_SNP_DATA:
    SendSnoop(l, SNP_DATA);
  case EV_GO:
    SendGo(l, kind);
  case EV_DATA:
    SendData(l);
  case EV_GO_DATA:
    SendGo(l, kind);
    SendData(l);
  case EV_GO_SNP_INV:
    if FAULT = F_SNOOP_BEFORE_GO then
      SendSnoop(l, SNP_INV);
      SendGo(l, kind);
    else
      SendGo(l, kind);
      SendSnoop(l, SNP_INV);
    endif;
  case EV_HOST_WRITE:
    HostWrites(l);
  case EV_HOST_WRITEBACK:
    HostWritesBack(l);
  endswitch;
end;

function EventAllowed(ev: HostEvent; l: LineId; kind: GoKind): boolean;
var
  go_ok: boolean;
begin
  go_ok := homes[l].req.active & !homes[l].req.go_sent & homes[l].snoop = HS_NONE
    & ((homes[l].req.op = RD_SHARED & (kind = GO_S | kind = GO_E))
       | (homes[l].req.op != RD_SHARED & kind = GO_M));
  switch ev
  case EV_NONE:
    return kind = GO_S;
  case EV_ACCEPT:
    return kind = GO_S
      & ((exists m: MshrId do mshrs[m].phase = M_PRESENTED endexists)
         | (wbb.valid & wbb.presented));
  case EV_SNP_INV:
    return kind = GO_S & HostMaySnoop(l) & (budget > 0 | HOST_WRITEBACKS)
      & (homes[l].dir != D_I | homes[l].req.active);
  case EV_SNP_DATA:
    return kind = GO_S & HostMaySnoop(l) & (homes[l].dir = D_O | homes[l].req.active);
  case EV_GO:
    return go_ok;
  case EV_DATA:
    return kind = GO_S & homes[l].req.active & !homes[l].req.data_sent
      & homes[l].req.op != RD_OWN_NO_DATA & homes[l].copy = H_I;
  case EV_GO_DATA:
    return go_ok & !homes[l].req.data_sent & homes[l].req.op != RD_OWN_NO_DATA;
  case EV_GO_SNP_INV:
    return go_ok & (budget > 0 | HOST_WRITEBACKS) & snoop_count < SNOOP_SLOTS;
  case EV_HOST_WRITE:
    return kind = GO_S & homes[l].copy = H_I & homes[l].snoop = HS_NONE & budget > 0
      & homes[l].dir = D_I & !homes[l].req.active;
  case EV_HOST_WRITEBACK:
    return kind = GO_S & HOST_WRITEBACKS & homes[l].copy = H_M & homes[l].snoop = HS_NONE;
  endswitch;
  return false;
end;

-- Tag pipeline

-- Victim choice: a free way first, then the least recently used, never a reserved way
function VictimFound(): boolean;
begin
  return !tags[0].pend | !tags[1].pend;
end;

function VictimWay(): Way;
begin
  for k: Way do
    if !tags[k].pend & tags[k].state = TAG_I then
      return k;
    endif;
  endfor;
  if !tags[1 - lru].pend then
    return 1 - lru;
  endif;
  return lru;
end;

-- Allocate an MSHR and reserve a way for the miss
procedure AllocateMiss(p: PortId; op: ReadOp; var next4: WriteStage);
var
  w: Way;
  m: MshrId;
  found: boolean;
begin
  if !VictimFound() then
    Park(p, WAIT_ANY_MSHR);
    return;
  endif;
  w := VictimWay();
  if (tags[w].state = TAG_E | tags[w].state = TAG_M) & !c3.wbb_free then
    Park(p, WAIT_WBB);
    return;
  endif;
  found := false;
  for k: MshrId do
    if !found & mshrs[k].phase = M_FREE then
      m := k;
      found := true;
    endif;
  endfor;
  assert found "MSHR taken between C2 and C3";

  -- Take the victim's writeback entry now, its data follows in C4
  if tags[w].state = TAG_E | tags[w].state = TAG_M then
    if FAULT = F_VICTIM_AT_C4 then
      next4.victim := true;
      next4.line := tags[w].line;
      next4.dirty := tags[w].state = TAG_M;
      if tags[w].state = TAG_M then
        next4.data := tags[w].data;
      endif;
    else
      assert !wbb.valid "writeback entry overwritten";
      wbb.valid := true;
      wbb.line := tags[w].line;
      wbb.dirty := tags[w].state = TAG_M;
      if tags[w].state = TAG_M then
        wbb.data := tags[w].data;
      else
        undefine wbb.data;
      endif;
      wbb.presented := false;
    endif;
  endif;
  tags[w].state := TAG_I;
  tags[w].line := ports[p].line;
  undefine tags[w].data;
  tags[w].pend := true;
  next4.writes := true;

  mshrs[m].phase := M_READY;
  mshrs[m].line := ports[p].line;
  mshrs[m].way := w;
  mshrs[m].op := op;
  mshrs[m].write := ports[p].write;
  mshrs[m].upgrade := false;
  mshrs[m].go := GO_NONE;
  mshrs[m].data_in := false;
  undefine mshrs[m].data;
  mshrs[m].poisoned := false;
  mshrs[m].attempt := 0;
  undefine mshrs[m].final;
  ports[p].mshr := m;
  if ports[p].write then
    ports[p].state := P_WRITE_WAIT;
  else
    ports[p].state := P_MERGED;
  endif;
end;

function WriteOp(p: PortId): ReadOp;
begin
  if ports[p].full then
    return RD_OWN_NO_DATA;
  endif;
  return RD_OWN;
end;

procedure PortDecide(var next4: WriteStage);
var
  p: PortId;
  l: LineId;
  w: Way;
  hit: boolean;
  m: MshrId;
begin
  p := c3.port;
  l := ports[p].line;
  hit := false;
  for k: Way do
    if tags[k].state != TAG_I & tags[k].line = l then
      hit := true;
      w := k;
    endif;
  endfor;

  if !ports[p].write then
    if hit then
      assert tags[w].data = homes[l].latest "read hit returned stale data";
      lru := w;
      ClearPort(p);
    elsif c3.cam_mshr then
      m := c3.hit_mshr;
      if !MshrOn(m, l) then
        error "read merged into an MSHR that has freed";
      endif;
      if !c3.mshr_open then
        ParkOnMshr(p, m);
      elsif c3.deliverable then
        Deliver(p, m, c3.epoch, c3.value);
      else
        ports[p].state := P_MERGED;
        ports[p].mshr := m;
      endif;
    elsif c3.wbb_hit then
      Park(p, WAIT_WBB);
    elsif !c3.mshr_free then
      Park(p, WAIT_ANY_MSHR);
    else
      AllocateMiss(p, RD_SHARED, next4);
    endif;
  else
    if c3.cam_mshr then
      ParkOnMshr(p, c3.hit_mshr);
    elsif hit & (tags[w].state = TAG_E | tags[w].state = TAG_M) then
      homes[l].latest := homes[l].latest + 1;
      if tags[w].state = TAG_E then
        next4.writes := true;
      endif;
      tags[w].state := TAG_M;
      tags[w].data := homes[l].latest;
      lru := w;
      ClearPort(p);
    elsif hit then
      -- Upgrade from S: the S copy stays readable until the fill
      if !c3.mshr_free then
        Park(p, WAIT_ANY_MSHR);
      else
        for k: MshrId do
          if mshrs[k].phase = M_FREE & !LineHasMshr(l) then
            mshrs[k].phase := M_READY;
            mshrs[k].line := l;
            mshrs[k].way := w;
            mshrs[k].op := WriteOp(p);
            mshrs[k].write := true;
            mshrs[k].upgrade := true;
            mshrs[k].go := GO_NONE;
            mshrs[k].data_in := false;
            undefine mshrs[k].data;
            mshrs[k].poisoned := false;
            mshrs[k].attempt := 0;
            undefine mshrs[k].final;
            ports[p].state := P_WRITE_WAIT;
            ports[p].mshr := k;
          endif;
        endfor;
        tags[w].pend := true;
        next4.writes := true;
      endif;
    elsif c3.wbb_hit then
      Park(p, WAIT_WBB);
    elsif !c3.mshr_free then
      Park(p, WAIT_ANY_MSHR);
    else
      AllocateMiss(p, WriteOp(p), next4);
    endif;
  endif;
end;

-- Snoop against the writeback buffer as seen in C2
procedure WbbSnoop(i: SnoopSlot);
begin
  if c3.wbb_presented then
    snoops[i].rsp := RSP_I;
    snoops[i].phase := SN_WAIT_EVICT;
    return;
  endif;
  assert wbb.valid & wbb.line = snoops[i].line & !wbb.presented
    "writeback entry changed between C2 and C3";
  if wbb.dirty then
    snoops[i].rsp := RSP_FWD_M;
    snoops[i].data := wbb.data;
    undefine wbb;
    wbb.valid := false;
    wbb_freed := true;
  else
    if snoops[i].op = SNP_INV then
      snoops[i].rsp := RSP_I;
    else
      snoops[i].rsp := RSP_S;
    endif;
    undefine wbb;
    wbb.valid := false;
    wbb_freed := true;
  endif;
end;

procedure SnoopDecide(var next4: WriteStage);
var
  i: SnoopSlot;
  l: LineId;
  w: Way;
  hit: boolean;
begin
  l := c3.line;
  i := SnoopSlotOf(l);
  snoops[i].phase := SN_DONE;
  hit := false;
  for k: Way do
    if tags[k].state != TAG_I & tags[k].line = l then
      hit := true;
      w := k;
    endif;
  endfor;

  if snoops[i].out then
    -- Request out at the MSHR check: answer from the upgrade flag it saw
    if snoops[i].op = SNP_INV then
      snoops[i].rsp := RSP_I;
      if hit & tags[w].state = TAG_S then
        tags[w].state := TAG_I;
        undefine tags[w].data;
        next4.writes := true;
      endif;
    elsif snoops[i].upgrade then
      assert hit & tags[w].state = TAG_S "RspS for a line the device does not hold";
      snoops[i].rsp := RSP_S;
    else
      snoops[i].rsp := RSP_I;
    endif;
  elsif hit then
    switch tags[w].state
    case TAG_S:
      if snoops[i].op = SNP_INV then
        snoops[i].rsp := RSP_I;
        tags[w].state := TAG_I;
        next4.writes := true;
        -- The upgrade may have been allocated after the MSHR check
        if c3.cam_mshr & FAULT != F_SNOOP_KEEPS_LATE_UPGRADE then
          if MshrOn(c3.hit_mshr, l) then
            mshrs[c3.hit_mshr].upgrade := false;
          endif;
        endif;
      else
        snoops[i].rsp := RSP_S;
      endif;
    case TAG_E:
      snoops[i].rsp := RSP_S;
      if snoops[i].op = SNP_INV then
        snoops[i].rsp := RSP_I;
        tags[w].state := TAG_I;
      else
        tags[w].state := TAG_S;
      endif;
      next4.writes := true;
    case TAG_M:
      snoops[i].rsp := RSP_FWD_M;
      snoops[i].data := tags[w].data;
      if snoops[i].op = SNP_INV then
        tags[w].state := TAG_I;
      else
        tags[w].state := TAG_S;
      endif;
      next4.writes := true;
    endswitch;
    if tags[w].state = TAG_I & !tags[w].pend then
      undefine tags[w].line;
      undefine tags[w].data;
    elsif tags[w].state = TAG_I then
      undefine tags[w].data;
    endif;
  elsif c3.wbb_hit then
    WbbSnoop(i);
  else
    snoops[i].rsp := RSP_I;
  endif;
end;

procedure FillDecide(var next4: WriteStage);
var
  m: MshrId;
  w: Way;
begin
  m := c3.mshr;
  w := mshrs[m].way;
  if mshrs[m].poisoned then
    CleanEvictOrWait(m, c3.wbb_free);
    return;
  endif;
  assert tags[w].pend & tags[w].line = mshrs[m].line "fill into a way it did not reserve";
  if mshrs[m].op = RD_SHARED then
    if mshrs[m].go = GO_S then
      tags[w].state := TAG_S;
    else
      tags[w].state := TAG_E;
    endif;
  else
    tags[w].state := TAG_M;
    homes[mshrs[m].line].latest := mshrs[m].final;
  endif;
  tags[w].data := mshrs[m].final;
  tags[w].pend := false;
  lru := w;
  next4.writes := true;
  for p: PortId do
    if ports[p].state = P_WRITE_WAIT & ports[p].mshr = m then
      ClearPort(p);
    endif;
  endfor;
  if InFlight(m) then
    mshrs[m].phase := M_DRAIN;
  else
    ClearMshr(m);
  endif;
end;

-- C2: tag compare on the bypassed row, MSHR and writeback-buffer CAM
procedure Capture(var op: StageOp; l: LineId; seen_wbb: WbbEntry; seen_mshrs: MshrTable);
begin
  op.cam_mshr := false;
  undefine op.hit_mshr;
  undefine op.mshr_open;
  undefine op.deliverable;
  undefine op.epoch;
  undefine op.value;
  for m: MshrId do
    if seen_mshrs[m].phase != M_FREE & seen_mshrs[m].line = l then
      op.cam_mshr := true;
      op.hit_mshr := m;
      op.mshr_open := seen_mshrs[m].phase != M_DRAIN;
      op.deliverable := seen_mshrs[m].phase = M_SENT & seen_mshrs[m].data_in
        & !seen_mshrs[m].poisoned & seen_mshrs[m].go = GO_NONE;
      op.epoch := seen_mshrs[m].attempt;
      if op.deliverable then
        op.value := MergedValue(seen_mshrs[m].write, seen_mshrs[m].data);
      endif;
    endif;
  endfor;
  op.mshr_free := exists m: MshrId do seen_mshrs[m].phase = M_FREE endexists;
  op.wbb_hit := seen_wbb.valid & seen_wbb.line = l;
  if op.wbb_hit then
    op.wbb_presented := seen_wbb.presented;
  else
    undefine op.wbb_presented;
  endif;
  op.wbb_free := !seen_wbb.valid;
end;

procedure ClearStage(var op: StageOp);
begin
  undefine op;
  op.valid := false;
end;

-- One clock cycle
procedure Cycle(ev: HostEvent; el: LineId; kind: GoKind);
var
  seen_wbb: WbbEntry;
  seen_mshrs: MshrTable;
  next4: WriteStage;
  issued: boolean;
begin
  seen_wbb := wbb;
  seen_mshrs := mshrs;

  -- MSHR slice: host messages handshaken last cycle
  ApplyHostEvent(ev, el, kind);

  -- Record spec IDs with the epoch check
  for p: PortId do
    if ports[p].state = P_FLIGHT then
      if ports[p].age + 1 < RECORD_DELAY then
        ports[p].age := ports[p].age + 1;
      else
        undefine ports[p].age;
        if FAULT != F_NO_EPOCH_CHECK & ports[p].attempt != mshrs[ports[p].mshr].attempt then
          Resolve(p, false);
        elsif FAULT != F_NO_EPOCH_CHECK & GoGrant(mshrs[ports[p].mshr].go) then
          Resolve(p, true);
        else
          ports[p].state := P_RECORDED;
        endif;
      endif;
    endif;
  endfor;

  -- Send the oldest snoop response
  if snoop_count > 0 then
    if snoops[0].phase = SN_DONE then
      HomeSnoopResponse();
    endif;
  endif;

  -- Free drained MSHRs, place waiting CleanEvicts
  for m: MshrId do
    if mshrs[m].phase = M_DRAIN & !InFlight(m) then
      ClearMshr(m);
    elsif mshrs[m].phase = M_NEED_WBB & !wbb.valid then
      if FAULT = F_CLEAN_EVICT_IN_SLICE then
        CleanEvictOrWait(m, true);
      else
        mshrs[m].phase := M_FILL_READY;
      endif;
    endif;
  endfor;

  -- Present on the read lane and the evict lane
  for m: MshrId do
    if mshrs[m].phase = M_READY & !ReadLaneBusy() & !InFlight(m)
       & !(wbb.valid & wbb.line = mshrs[m].line) & !SnoopPending(mshrs[m].line) then
      mshrs[m].phase := M_PRESENTED;
    endif;
  endfor;
  if wbb.valid then
    if !wbb.presented & !SnoopPending(wbb.line) then
      wbb.presented := true;
    endif;
  endif;

  -- Release snoops whose fill has been decided or whose evict has been accepted
  for i: SnoopSlot do
    if i < snoop_count then
      if snoops[i].phase = SN_WAIT_FILL & !LineAwaitingFill(snoops[i].line) then
        snoops[i].phase := SN_QUEUED;
      elsif snoops[i].phase = SN_WAIT_EVICT & FAULT != F_EVICT_WAIT_PULSE
            & !(wbb.valid & wbb.line = snoops[i].line) then
        snoops[i].phase := SN_DONE;
      endif;
    endif;
  endfor;

  -- C4: late victim entry, weakened rule only
  if c4.victim then
    assert !wbb.valid "writeback entry overwritten";
    wbb.valid := true;
    wbb.line := c4.line;
    wbb.dirty := c4.dirty;
    if c4.dirty then
      wbb.data := c4.data;
    else
      undefine wbb.data;
    endif;
    wbb.presented := false;
  endif;

  -- C3: decide on the bypassed tag row
  undefine next4;
  next4.writes := false;
  next4.victim := false;
  if c3.valid then
    switch c3.kind
    case OP_PORT:
      PortDecide(next4);
    case OP_SNOOP:
      SnoopDecide(next4);
    case OP_FILL:
      FillDecide(next4);
    endswitch;
  endif;

  -- C2: CAM against MSHRs and the writeback buffer, with this cycle's C3 changes
  if FAULT != F_VICTIM_AT_C4 then
    seen_wbb := wbb;
  endif;
  if c2.valid then
    if FAULT != F_NO_MSHR_BYPASS then
      for m: MshrId do
        if seen_mshrs[m].phase = M_FREE & mshrs[m].phase = M_READY then
          seen_mshrs[m] := mshrs[m];
        endif;
      endfor;
    endif;
    Capture(c2, c2.line, seen_wbb, seen_mshrs);
  endif;

  -- Wake requests parked in earlier cycles
  for p: PortId do
    if ports[p].state = P_PARKED & !parked_now[p] then
      if (ports[p].wait = WAIT_MSHR & mshr_freed[ports[p].mshr])
         | (ports[p].wait = WAIT_ANY_MSHR & exists m: MshrId do mshr_freed[m] endexists)
         | (ports[p].wait = WAIT_WBB & wbb_freed) then
        Replay(p);
      endif;
    endif;
  endfor;
  for m: MshrId do
    mshr_freed[m] := false;
  endfor;
  wbb_freed := false;
  for p: PortId do
    parked_now[p] := false;
  endfor;

  -- Shift
  c4 := next4;
  c3 := c2;
  c2 := c1;
  ClearStage(c1);

  -- C1: fill > snoop > port, nothing while C4 writes the tag row
  if !c4.writes then
    issued := false;
    for m: MshrId do
      if !issued & mshrs[m].phase = M_FILL_READY then
        mshrs[m].phase := M_FILLING;
        c1.valid := true;
        c1.kind := OP_FILL;
        c1.mshr := m;
        c1.line := mshrs[m].line;
        issued := true;
      endif;
    endfor;
    for i: SnoopSlot do
      if !issued & i < snoop_count then
        if snoops[i].phase = SN_QUEUED then
          snoops[i].phase := SN_PIPE;
          c1.valid := true;
          c1.kind := OP_SNOOP;
          c1.line := snoops[i].line;
          issued := true;
        endif;
      endif;
    endfor;
    for p: PortId do
      if !issued & ports[p].state = P_READY then
        ports[p].state := P_PIPE;
        c1.valid := true;
        c1.kind := OP_PORT;
        c1.port := p;
        c1.line := ports[p].line;
        issued := true;
      endif;
    endfor;
  endif;
end;

-- Initial state

startstate "reset"
begin
  for w: Way do
    undefine tags[w];
    tags[w].state := TAG_I;
    tags[w].pend := false;
  endfor;
  lru := 0;
  undefine wbb;
  wbb.valid := false;
  for m: MshrId do
    undefine mshrs[m];
    mshrs[m].phase := M_FREE;
    mshr_freed[m] := false;
  endfor;
  wbb_freed := false;
  for p: PortId do
    ClearPort(p);
    parked_now[p] := false;
  endfor;
  undefine snoops;
  snoop_count := 0;
  ClearStage(c1);
  ClearStage(c2);
  ClearStage(c3);
  undefine c4;
  c4.writes := false;
  c4.victim := false;
  for l: LineId do
    homes[l].mem := 0;
    homes[l].copy := H_I;
    homes[l].dir := D_I;
    homes[l].snoop := HS_NONE;
    FreeRequest(l);
    homes[l].latest := 0;
  endfor;
  budget := WRITE_LIMIT;
endstartstate;

-- Clock: one host event per cycle
ruleset ev: HostEvent; l: LineId; kind: GoKind do
  rule "cycle"
    kind != GO_NONE & EventAllowed(ev, l, kind)
  ==>
  begin
    Cycle(ev, l, kind);
  endrule;
endruleset;

-- Clock: a port takes a new request this cycle
ruleset p: PortId; l: LineId; write: boolean; full: boolean do
  rule "cycle with a new request"
    ports[p].state = P_IDLE & (!write | budget > 0) & (write | !full)
    & (full | !write | PARTIAL_WRITES)
  ==>
  begin
    ports[p].state := P_READY;
    ports[p].line := l;
    ports[p].write := write;
    if write then
      budget := budget - 1;
      ports[p].full := full;
    endif;
    Cycle(EV_NONE, l, GO_S);
  endrule;
endruleset;

-- Properties

invariant "device holds E or M only under the host's grant"
  forall w: Way do
    (tags[w].state = TAG_E | tags[w].state = TAG_M) -> homes[tags[w].line].dir = D_O
  endforall;

invariant "single writer across device and host"
  forall w: Way do
    tags[w].state != TAG_I -> homes[tags[w].line].copy = H_I
  endforall
  & (wbb.valid & wbb.dirty -> homes[wbb.line].copy = H_I);

invariant "every valid device copy holds the latest data"
  forall w: Way do
    tags[w].state != TAG_I -> tags[w].data = homes[tags[w].line].latest
  endforall;

invariant "a line is in one way and not also in the writeback buffer"
  forall w: Way do
    (tags[w].state != TAG_I | tags[w].pend)
    -> (!(tags[1 - w].state != TAG_I | tags[1 - w].pend) | tags[1 - w].line != tags[w].line)
       & !(tags[w].state != TAG_I & wbb.valid & wbb.line = tags[w].line)
  endforall;

invariant "one MSHR per line, holding its reserved way"
  forall m: MshrId do
    mshrs[m].phase != M_FREE
    -> (tags[mshrs[m].way].pend & tags[mshrs[m].way].line = mshrs[m].line
        & forall k: MshrId do
            k = m | mshrs[k].phase = M_FREE | mshrs[k].line != mshrs[m].line
          endforall)
  endforall;

invariant "the latest data is never lost"
  forall l: LineId do
    homes[l].mem = homes[l].latest | homes[l].copy = H_M
    | (exists w: Way do tags[w].state = TAG_M & tags[w].line = l endexists)
    | (wbb.valid & wbb.line = l & wbb.dirty)
    | (c4.victim & c4.line = l & c4.dirty)
    | (exists i: SnoopSlot do
         i < snoop_count & snoops[i].line = l & snoops[i].phase = SN_DONE
         & snoops[i].rsp = RSP_FWD_M
       endexists)
  endforall;

invariant "spec IDs and waiters stay attached to their MSHR"
  forall p: PortId do
    ((ports[p].state = P_FLIGHT | ports[p].state = P_RECORDED
      | ports[p].state = P_MERGED | ports[p].state = P_WRITE_WAIT)
     -> MshrOn(ports[p].mshr, ports[p].line))
    & (ports[p].state = P_RECORDED
       -> (mshrs[ports[p].mshr].phase = M_SENT
           & mshrs[ports[p].mshr].attempt = ports[p].attempt
           & !GoGrant(mshrs[ports[p].mshr].go)))
  endforall;

liveness "every request completes and the bank drains"
  Quiet();

invariant "an upgrade flag is set only while its line is in S"
  forall m: MshrId do
    mshrs[m].phase != M_FREE & mshrs[m].upgrade
    -> tags[mshrs[m].way].state = TAG_S & tags[mshrs[m].way].line = mshrs[m].line
  endforall;

-- Reachability of the upgrade and fill-wait cases
cover "a write upgrades an S line"
  exists m: MshrId do mshrs[m].phase != M_FREE & mshrs[m].upgrade endexists;

-- The regular run cannot reach this one: its host sends SnpInv only to write,
-- and the port's write has taken the one write of the run
cover "a SnpInv waits for the fill of an upgrade"
  !HOST_WRITEBACKS
  | exists i: SnoopSlot do
    i < snoop_count & snoops[i].phase = SN_WAIT_FILL & snoops[i].op = SNP_INV
    & exists m: MshrId do MshrOn(m, snoops[i].line) & mshrs[m].upgrade endexists
  endexists;

cover "a SnpInv waits for a fill with a write parked on it"
  exists i: SnoopSlot do
    i < snoop_count & snoops[i].phase = SN_WAIT_FILL & snoops[i].op = SNP_INV
    & exists p: PortId do
        ports[p].state = P_PARKED & ports[p].write & ports[p].line = snoops[i].line
      endexists
  endexists;

cover "a SnpInv tag op meets an upgrade allocated after its MSHR check"
  exists i: SnoopSlot do
    i < snoop_count & snoops[i].op = SNP_INV & !snoops[i].out
    & (snoops[i].phase = SN_QUEUED | snoops[i].phase = SN_PIPE)
    & exists m: MshrId do MshrOn(m, snoops[i].line) & mshrs[m].upgrade endexists
  endexists;
