-- Rosella-DCOH host message model

const
  LINE_COUNT: 2;
  PORT_COUNT: 2;
  MSHR_COUNT: 3;
  WRITE_LIMIT: 2;
  FLIP_LIMIT: 0;
  REQUEST_LIMIT: 0;
  DEVICE_START: false;

  -- Weakened rules, selected by FAULT (0 checks the rules as specified)
  FAULT: 0;
  F_NO_EPOCH_CHECK: 1;
  F_RSP_OVERTAKES_EVICT: 2;
  F_RETRY_DATA_LATE: 3;
  F_POISON_DROPS_WRITE: 4;
  F_INSTALL_POISONED: 5;
  F_NO_CLEAN_EVICT: 6;
  F_FREE_BEFORE_RECORD: 7;
  F_HOST_LATE_GO: 8;
  F_CANCEL_PRESENTED_EVICT: 9;
  F_RESEND_AT_GO: 10;
  F_SNOOP_SKIPS_FILL: 11;
  F_REQUEST_OVERTAKES_RSP: 12;
  F_RESEND_WITH_FLIGHT: 13;
  F_MERGE_INTO_DRAIN: 14;
  F_REPOISON_MOVES_EPOCH: 15;
  F_WALK_UNDER_SNOOP: 16;
  F_SERVE_OVER_DEVICE_COPY: 17;
  F_READ_BEFORE_FLUSH_WRITE: 18;
  F_END_BEFORE_FLUSH_WRITE: 19;
  F_WALK_TAKES_HOST_LINE: 20;

type
  LineId: scalarset(LINE_COUNT);
  PortId: scalarset(PORT_COUNT);
  MshrId: scalarset(MSHR_COUNT);
  SnoopSlot: 0..LINE_COUNT-1;
  Version: 0..WRITE_LIMIT;
  Attempt: 0..1;

  TagState: enum { TAG_I, TAG_S, TAG_E, TAG_M };
  ReadOp: enum { RD_SHARED, RD_OWN, RD_OWN_NO_DATA };
  GoKind: enum { GO_NONE, GO_S, GO_E, GO_M, GO_RETRY };
  SnoopOp: enum { SNP_INV, SNP_DATA, SNP_CUR };
  RspOp: enum { RSP_I, RSP_S, RSP_FWD_M };

  -- dev marks a device-bias line
  TagEntry: record
    state: TagState;
    dev: boolean;
    data: Version;
  end;

  -- memory marks a device-memory write, which never goes to the host
  WbbEntry: record
    valid: boolean;
    memory: boolean;
    dirty: boolean;
    data: Version;
    presented: boolean;
  end;

  MshrPhase: enum { M_FREE, M_READY, M_PRESENTED, M_SENT, M_DRAIN };
  Mshr: record
    phase: MshrPhase;
    line: LineId;
    op: ReadOp;
    write: boolean;
    walk: boolean;
    to_device: boolean;
    snap: boolean;
    go: GoKind;
    data_in: boolean;
    data: Version;
    poisoned: boolean;
    attempt: Attempt;
    final: Version;
  end;

  PortState: enum { P_IDLE, P_LOOKUP, P_MERGED, P_WRITE_WAIT, P_FLIGHT, P_RECORDED };
  Port: record
    state: PortState;
    line: LineId;
    write: boolean;
    full: boolean;
    mshr: MshrId;
    attempt: Attempt;
    data: Version;
  end;

  SnoopWait: enum { W_NONE, W_FILL, W_EVICT };
  SnoopEntry: record
    line: LineId;
    op: SnoopOp;
    wait: SnoopWait;
    rsp: RspOp;
    data: Version;
  end;

  HostCopy: enum { H_I, H_M };
  DirState: enum { D_I, D_S, D_O };
  HostSnoop: enum { HS_NONE, HS_INV, HS_DATA, HS_CUR };
  DevRequest: record
    active: boolean;
    op: ReadOp;
    tag: MshrId;
    data_sent: boolean;
    ordered: GoKind;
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

  DataMsg: record
    valid: boolean;
    data: Version;
  end;

  -- Both lines lie in one region
  RegionState: enum { R_HOST, R_DEVICE, R_TO_HOST, R_TO_DEVICE };
  FlipPhase: enum { F_IDLE, F_DRAIN, F_WALK, F_FINAL_DRAIN };

var
  tags: array[LineId] of TagEntry;
  wbb: array[LineId] of WbbEntry;
  mshrs: array[MshrId] of Mshr;
  ports: array[PortId] of Port;
  snoops: array[SnoopSlot] of SnoopEntry;
  snoop_count: 0..LINE_COUNT;
  homes: array[LineId] of Home;
  host_data: array[MshrId] of DataMsg;
  budget: 0..WRITE_LIMIT;
  region: RegionState;
  phase: FlipPhase;
  walked: array[LineId] of boolean;
  flips: 0..FLIP_LIMIT;
  requests: 0..REQUEST_LIMIT;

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

function FreeMshr(): boolean;
begin
  return exists m: MshrId do mshrs[m].phase = M_FREE endexists;
end;

function FirstFreeMshr(): MshrId;
begin
  for m: MshrId do
    if mshrs[m].phase = M_FREE then
      return m;
    endif;
  endfor;
  error "no free MSHR";
end;

function InFlight(m: MshrId): boolean;
begin
  return exists p: PortId do ports[p].state = P_FLIGHT & ports[p].mshr = m endexists;
end;

-- Read-type request presented or accepted, no GO yet
function RequestOut(m: MshrId): boolean;
begin
  return (mshrs[m].phase = M_PRESENTED | mshrs[m].phase = M_SENT) & mshrs[m].go = GO_NONE;
end;

-- GO received, fill not yet written
function AwaitingFill(m: MshrId): boolean;
begin
  return mshrs[m].phase = M_SENT & GoGrant(mshrs[m].go);
end;

function LineAwaitingFill(l: LineId): boolean;
begin
  return exists m: MshrId do MshrOn(m, l) & AwaitingFill(m) endexists;
end;

function SnoopPending(l: LineId): boolean;
begin
  return exists i: SnoopSlot do i < snoop_count & snoops[i].line = l endexists;
end;

function ReadLaneBusy(): boolean;
begin
  return exists m: MshrId do mshrs[m].phase = M_PRESENTED endexists;
end;

function WalkMissOn(l: LineId): boolean;
begin
  return exists m: MshrId do MshrOn(m, l) & mshrs[m].walk endexists;
end;

function DeviceCopy(l: LineId): boolean;
begin
  return tags[l].state != TAG_I & tags[l].dev;
end;

function DeviceWrite(l: LineId): boolean;
begin
  return wbb[l].valid & wbb[l].memory;
end;

-- Port requests that a host-to-device flip holds, hits included
function Held(l: LineId): boolean;
begin
  return region = R_TO_DEVICE & phase != F_WALK;
end;

-- A device-to-host request waits for an MSHR of its line and for the demand
-- flush of a device-bias copy, and is then decided again as host-bias
function WaitsForOwnLine(l: LineId): boolean;
begin
  if region != R_TO_HOST then
    return false;
  endif;
  return LineHasMshr(l) | (DeviceCopy(l) & FAULT != F_SERVE_OVER_DEVICE_COPY);
end;

function EvictLaneBusy(): boolean;
begin
  return exists l: LineId do wbb[l].valid & !wbb[l].memory & wbb[l].presented endexists;
end;

-- A miss of a line waits while the line is in the writeback buffer
function WbbHolds(l: LineId): boolean;
begin
  return wbb[l].valid & !(FAULT = F_READ_BEFORE_FLUSH_WRITE & wbb[l].memory);
end;

function MergedValue(m: MshrId): Version;
begin
  if mshrs[m].write then
    return mshrs[m].data + 1;
  endif;
  return mshrs[m].data;
end;

-- A lookup that cannot hit, merge or allocate stays parked
function LookupReady(p: PortId): boolean;
var
  l: LineId;
begin
  l := ports[p].line;
  if Held(l) | WaitsForOwnLine(l) then
    return false;
  endif;
  if region = R_TO_HOST & DeviceCopy(l) then
    return FreeMshr();
  endif;
  if region = R_DEVICE then
    return tags[l].state != TAG_I | !wbb[l].valid;
  endif;
  if ports[p].write then
    if LineHasMshr(l) then
      return false;
    endif;
    if tags[l].state = TAG_E | tags[l].state = TAG_M then
      return true;
    endif;
    return (tags[l].state = TAG_S | !WbbHolds(l)) & FreeMshr();
  endif;
  if tags[l].state != TAG_I then
    return true;
  endif;
  if LineHasMshr(l) then
    return exists m: MshrId do
      MshrOn(m, l) & !mshrs[m].walk
      & (mshrs[m].phase != M_DRAIN | FAULT = F_MERGE_INTO_DRAIN)
    endexists;
  endif;
  return !WbbHolds(l) & FreeMshr();
end;

-- Outside HOST the host snoops a line only for a device request not yet ordered
function HostMaySnoop(l: LineId): boolean;
begin
  if homes[l].snoop != HS_NONE | homes[l].copy = H_M then
    return false;
  endif;
  return region = R_HOST | (homes[l].req.active & homes[l].req.ordered = GO_NONE);
end;

function Quiet(): boolean;
begin
  return (forall p: PortId do ports[p].state = P_IDLE endforall)
    & (forall m: MshrId do mshrs[m].phase = M_FREE & !host_data[m].valid endforall)
    & (forall l: LineId do
         !wbb[l].valid & !homes[l].req.active & homes[l].snoop = HS_NONE
       endforall)
    & snoop_count = 0 & phase = F_IDLE;
end;

-- Port side

procedure ClearPort(p: PortId);
begin
  ports[p].state := P_IDLE;
  undefine ports[p].line;
  undefine ports[p].write;
  undefine ports[p].full;
  undefine ports[p].mshr;
  undefine ports[p].attempt;
  undefine ports[p].data;
end;

procedure Replay(p: PortId);
begin
  ports[p].state := P_LOOKUP;
  undefine ports[p].mshr;
  undefine ports[p].attempt;
  undefine ports[p].data;
end;

-- Return a non-speculative read
procedure Complete(p: PortId; value: Version);
begin
  assert value = homes[ports[p].line].latest "read returned stale data";
  ClearPort(p);
end;

-- Start a speculative delivery, recorded later with its epoch
procedure Deliver(p: PortId; m: MshrId);
begin
  ports[p].state := P_FLIGHT;
  ports[p].mshr := m;
  ports[p].attempt := mshrs[m].attempt;
  ports[p].data := MergedValue(m);
end;

-- Emit commit or squash for a recorded or in-flight ID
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

-- Tags

-- Undefine the bias and data of an invalid line, or equal states split
procedure Invalidate(l: LineId);
begin
  tags[l].state := TAG_I;
  undefine tags[l].dev;
  undefine tags[l].data;
end;

-- MSHR side

procedure NewMshr(m: MshrId; l: LineId; op: ReadOp; write: boolean; walk: boolean);
begin
  mshrs[m].phase := M_READY;
  mshrs[m].line := l;
  mshrs[m].op := op;
  mshrs[m].write := write;
  mshrs[m].walk := walk;
  mshrs[m].to_device := region = R_TO_DEVICE;
  mshrs[m].snap := false;
  mshrs[m].go := GO_NONE;
  mshrs[m].data_in := false;
  undefine mshrs[m].data;
  mshrs[m].poisoned := false;
  mshrs[m].attempt := 0;
  undefine mshrs[m].final;
end;

procedure Allocate(p: PortId; op: ReadOp);
var
  m: MshrId;
begin
  m := FirstFreeMshr();
  NewMshr(m, ports[p].line, op, ports[p].write, false);
  ports[p].mshr := m;
  if ports[p].write then
    ports[p].state := P_WRITE_WAIT;
  else
    ports[p].state := P_MERGED;
  endif;
end;

procedure ClearMshr(m: MshrId);
begin
  undefine mshrs[m];
  mshrs[m].phase := M_FREE;
end;

procedure ResetAttempt(m: MshrId);
begin
  mshrs[m].phase := M_READY;
  mshrs[m].go := GO_NONE;
  mshrs[m].data_in := false;
  undefine mshrs[m].data;
  mshrs[m].poisoned := false;
end;

-- Discard host data, move the epoch, squash recorded IDs
procedure Poison(m: MshrId);
begin
  if mshrs[m].poisoned & FAULT != F_REPOISON_MOVES_EPOCH then
    return;
  endif;
  mshrs[m].poisoned := true;
  if FAULT != F_INSTALL_POISONED then
    undefine mshrs[m].data;
  endif;
  mshrs[m].attempt := 1 - mshrs[m].attempt;
  if FAULT = F_POISON_DROPS_WRITE then
    mshrs[m].write := false;
  endif;
  ResolveRecorded(m, false);
end;

-- Install the line, answer the writer and wake the waiters
procedure Fill(m: MshrId);
var
  l: LineId;
begin
  l := mshrs[m].line;
  if mshrs[m].op = RD_SHARED then
    if mshrs[m].go = GO_S then
      tags[l].state := TAG_S;
    else
      tags[l].state := TAG_E;
    endif;
  else
    tags[l].state := TAG_M;
    homes[l].latest := mshrs[m].final;
  endif;
  tags[l].dev := mshrs[m].to_device;
  tags[l].data := mshrs[m].final;
  for p: PortId do
    if ports[p].state = P_WRITE_WAIT & ports[p].mshr = m then
      if !mshrs[m].write then
        error "B returned for a write whose bytes were lost";
      endif;
      ClearPort(p);
    elsif ports[p].state = P_MERGED & ports[p].mshr = m then
      Replay(p);
    endif;
  endfor;
  if InFlight(m) & FAULT != F_FREE_BEFORE_RECORD then
    mshrs[m].phase := M_DRAIN;
  else
    ClearMshr(m);
  endif;
end;

-- End the attempt once GO and the expected data are both in
procedure TryEnd(m: MshrId);
var
  l: LineId;
begin
  l := mshrs[m].line;
  if GoGrant(mshrs[m].go)
     & (mshrs[m].op = RD_OWN_NO_DATA | mshrs[m].data_in
        | (FAULT = F_RESEND_AT_GO & mshrs[m].poisoned)) then
    if mshrs[m].poisoned & FAULT != F_INSTALL_POISONED then
      if mshrs[m].go != GO_S & FAULT != F_NO_CLEAN_EVICT then
        assert !wbb[l].valid "writeback entry already taken";
        wbb[l].valid := true;
        wbb[l].memory := false;
        wbb[l].dirty := false;
        wbb[l].presented := false;
      endif;
      ResetAttempt(m);
    elsif mshrs[m].walk then
      -- An S line still held was upgraded, a line not held installs nothing
      if tags[l].state = TAG_S then
        tags[l].state := TAG_E;
        tags[l].dev := true;
      endif;
      ClearMshr(m);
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
      Fill(m);
    endif;
  endif;
end;

-- GO arrives at the MSHR
procedure DeviceGo(m: MshrId; kind: GoKind);
begin
  if !(mshrs[m].phase = M_SENT & mshrs[m].go = GO_NONE) then
    error "GO for a tag with no request waiting";
  endif;
  if mshrs[m].op = RD_SHARED & kind = GO_M then
    error "GO-M for RdShared";
  endif;
  if mshrs[m].op != RD_SHARED & kind = GO_S then
    error "GO-S for an ownership request";
  endif;
  if kind = GO_RETRY then
    if !mshrs[m].poisoned then
      mshrs[m].attempt := 1 - mshrs[m].attempt;
      ResolveRecorded(m, false);
    endif;
    ResetAttempt(m);
  else
    mshrs[m].go := kind;
    TryEnd(m);
  endif;
end;

-- Snoop engine

-- Snoop against a writeback entry whose evict is not yet presented
procedure WbbSnoop(i: SnoopSlot);
var
  l: LineId;
  keep: boolean;
begin
  l := snoops[i].line;
  keep := snoops[i].op = SNP_CUR;
  if wbb[l].dirty then
    snoops[i].rsp := RSP_FWD_M;
    snoops[i].data := wbb[l].data;
    wbb[l].dirty := false;
    undefine wbb[l].data;
  elsif snoops[i].op = SNP_INV then
    snoops[i].rsp := RSP_I;
  else
    snoops[i].rsp := RSP_S;
  endif;
  if !keep then
    undefine wbb[l];
    wbb[l].valid := false;
  endif;
end;

procedure TagSnoop(i: SnoopSlot);
var
  l: LineId;
  op: SnoopOp;
begin
  l := snoops[i].line;
  op := snoops[i].op;
  switch tags[l].state
  case TAG_I:
    if !wbb[l].valid then
      snoops[i].rsp := RSP_I;
    elsif wbb[l].memory then
      snoops[i].rsp := RSP_I;
      snoops[i].wait := W_EVICT;
    elsif !wbb[l].presented then
      WbbSnoop(i);
    elsif FAULT = F_CANCEL_PRESENTED_EVICT then
      -- Answer as if the evict could still be cancelled, although valid cannot drop
      if wbb[l].dirty then
        snoops[i].rsp := RSP_FWD_M;
        snoops[i].data := wbb[l].data;
      elsif op = SNP_INV then
        snoops[i].rsp := RSP_I;
      else
        snoops[i].rsp := RSP_S;
      endif;
    else
      snoops[i].rsp := RSP_I;
      if FAULT != F_RSP_OVERTAKES_EVICT then
        snoops[i].wait := W_EVICT;
      endif;
    endif;
  case TAG_S:
    if op = SNP_INV then
      snoops[i].rsp := RSP_I;
      Invalidate(l);
    else
      snoops[i].rsp := RSP_S;
    endif;
  case TAG_E:
    if op = SNP_INV then
      snoops[i].rsp := RSP_I;
      Invalidate(l);
    else
      snoops[i].rsp := RSP_S;
      if op = SNP_DATA then
        tags[l].state := TAG_S;
      endif;
    endif;
  case TAG_M:
    snoops[i].rsp := RSP_FWD_M;
    snoops[i].data := tags[l].data;
    switch op
    case SNP_INV:
      Invalidate(l);
    case SNP_DATA:
      tags[l].state := TAG_S;
    case SNP_CUR:
      tags[l].state := TAG_E;
    endswitch;
  endswitch;
end;

-- Check the MSHRs, then the tags and the writeback buffer
procedure SnoopLookup(i: SnoopSlot);
var
  l: LineId;
  handled: boolean;
begin
  l := snoops[i].line;
  snoops[i].wait := W_NONE;
  handled := false;
  for m: MshrId do
    if MshrOn(m, l) then
      if RequestOut(m) then
        handled := true;
        if snoops[i].op = SNP_INV then
          snoops[i].rsp := RSP_I;
          Poison(m);
          if tags[l].state = TAG_S then
            Invalidate(l);
          endif;
        elsif tags[l].state = TAG_S then
          snoops[i].rsp := RSP_S;
        else
          snoops[i].rsp := RSP_I;
        endif;
      elsif AwaitingFill(m) & FAULT != F_SNOOP_SKIPS_FILL then
        handled := true;
        snoops[i].wait := W_FILL;
      endif;
    endif;
  endfor;
  if !handled then
    TagSnoop(i);
  endif;
end;

procedure DeviceSnoop(l: LineId; op: SnoopOp);
var
  i: SnoopSlot;
begin
  assert snoop_count < LINE_COUNT "snoop tracker overflow";
  i := snoop_count;
  snoops[i].line := l;
  snoops[i].op := op;
  undefine snoops[i].rsp;
  undefine snoops[i].data;
  snoop_count := snoop_count + 1;
  SnoopLookup(i);
end;

-- Home agent

procedure SendSnoop(l: LineId; op: SnoopOp; purpose: HostSnoop);
begin
  homes[l].snoop := purpose;
  DeviceSnoop(l, op);
end;

procedure FreeRequest(l: LineId);
begin
  undefine homes[l].req;
  homes[l].req.active := false;
end;

-- Order the device request, taking the line from the host's own cache
procedure Order(l: LineId; kind: GoKind);
begin
  if kind != GO_RETRY then
    if homes[l].copy = H_M then
      homes[l].mem := homes[l].latest;
      homes[l].copy := H_I;
    endif;
    if kind != GO_S then
      homes[l].dir := D_O;
    elsif homes[l].dir = D_I then
      homes[l].dir := D_S;
    endif;
  endif;
  homes[l].req.ordered := kind;
end;

procedure SendGo(l: LineId);
var
  m: MshrId;
  kind: GoKind;
begin
  m := homes[l].req.tag;
  kind := homes[l].req.ordered;
  homes[l].req.go_sent := true;
  if kind = GO_RETRY | homes[l].req.op = RD_OWN_NO_DATA | homes[l].req.data_sent then
    FreeRequest(l);
  endif;
  DeviceGo(m, kind);
end;

-- The host cache takes ownership and writes the line once
procedure HostWrites(l: LineId);
begin
  assert homes[l].mem = homes[l].latest "host took ownership of stale data";
  homes[l].copy := H_M;
  if budget > 0 then
    budget := budget - 1;
    homes[l].latest := homes[l].latest + 1;
  endif;
end;

procedure HomeEvict(l: LineId);
begin
  if wbb[l].memory | region = R_DEVICE then
    error "device-bias evict on the host request channel";
  endif;
  if homes[l].dir != D_O then
    error "evict from a device that does not own the line";
  endif;
  if wbb[l].dirty then
    assert wbb[l].data = homes[l].latest "DirtyEvict carries stale data";
    homes[l].mem := wbb[l].data;
  else
    assert homes[l].mem = homes[l].latest "CleanEvict of a line memory does not hold";
  endif;
  homes[l].dir := D_I;
end;

procedure HomeSnoopResponse();
var
  l: LineId;
  rsp: RspOp;
begin
  l := snoops[0].line;
  rsp := snoops[0].rsp;
  if homes[l].snoop = HS_NONE then
    error "snoop response with no snoop outstanding";
  endif;
  if rsp = RSP_FWD_M then
    if homes[l].dir != D_O then
      error "RspFwdM from a device that does not own the line";
    endif;
    assert snoops[0].data >= homes[l].mem "RspFwdM older than memory";
    homes[l].mem := snoops[0].data;
  endif;
  switch homes[l].snoop
  case HS_INV:
    if rsp = RSP_S then
      error "RspS to SnpInv";
    endif;
    homes[l].dir := D_I;
    HostWrites(l);
  case HS_DATA:
    if rsp = RSP_I then
      homes[l].dir := D_I;
    else
      homes[l].dir := D_S;
    endif;
    assert homes[l].mem = homes[l].latest "host read stale data";
  case HS_CUR:
    if rsp = RSP_I then
      homes[l].dir := D_I;
    endif;
    if rsp != RSP_FWD_M & homes[l].dir != D_O then
      assert homes[l].mem = homes[l].latest "host uncached read returned stale data";
    endif;
  endswitch;
  homes[l].snoop := HS_NONE;

  -- Pop the tracker
  for i: SnoopSlot do
    if i + 1 < snoop_count then
      snoops[i] := snoops[i + 1];
    endif;
  endfor;
  snoop_count := snoop_count - 1;
  undefine snoops[snoop_count];
end;

-- Device-bias miss, filled from device memory at once
procedure DeviceMemoryMiss(p: PortId);
var
  l: LineId;
begin
  l := ports[p].line;
  tags[l].dev := true;
  if ports[p].write then
    homes[l].latest := homes[l].latest + 1;
    tags[l].state := TAG_M;
    tags[l].data := homes[l].latest;
    ClearPort(p);
  else
    tags[l].state := TAG_E;
    tags[l].data := homes[l].mem;
    Complete(p, homes[l].mem);
  endif;
end;

-- Tag pipeline lookup, atomic in this model
procedure Lookup(p: PortId);
var
  l: LineId;
begin
  l := ports[p].line;
  if region = R_TO_HOST & DeviceCopy(l) then
    -- Weakened rule only: a miss to the host over the device-bias copy
    assert FAULT = F_SERVE_OVER_DEVICE_COPY "device-bias hit during a device-to-host flip";
    if !ports[p].write then
      Allocate(p, RD_SHARED);
    elsif ports[p].full then
      Allocate(p, RD_OWN_NO_DATA);
    else
      Allocate(p, RD_OWN);
    endif;
  elsif region = R_DEVICE & tags[l].state = TAG_I then
    DeviceMemoryMiss(p);
  elsif ports[p].write then
    if tags[l].state = TAG_E | tags[l].state = TAG_M then
      homes[l].latest := homes[l].latest + 1;
      tags[l].state := TAG_M;
      tags[l].data := homes[l].latest;
      ClearPort(p);
    elsif ports[p].full then
      Allocate(p, RD_OWN_NO_DATA);
    else
      Allocate(p, RD_OWN);
    endif;
  elsif tags[l].state != TAG_I then
    Complete(p, tags[l].data);
  elsif LineHasMshr(l) then
    for m: MshrId do
      if MshrOn(m, l) then
        if mshrs[m].phase = M_SENT & mshrs[m].data_in & !mshrs[m].poisoned
           & mshrs[m].go = GO_NONE then
          Deliver(p, m);
        else
          ports[p].state := P_MERGED;
          ports[p].mshr := m;
        endif;
      endif;
    endfor;
  elsif region = R_TO_DEVICE then
    Allocate(p, RD_OWN);
  else
    Allocate(p, RD_SHARED);
  endif;
end;

-- A line leaves by its own bias
procedure Evict(l: LineId);
begin
  if tags[l].dev then
    if tags[l].state = TAG_M then
      wbb[l].valid := true;
      wbb[l].memory := true;
      wbb[l].dirty := true;
      wbb[l].data := tags[l].data;
      wbb[l].presented := false;
    endif;
  elsif tags[l].state != TAG_S then
    wbb[l].valid := true;
    wbb[l].memory := false;
    wbb[l].dirty := tags[l].state = TAG_M;
    if tags[l].state = TAG_M then
      wbb[l].data := tags[l].data;
    endif;
    wbb[l].presented := false;
  endif;
  Invalidate(l);
end;

-- Walker miss of a host-to-device flip
procedure WalkMiss(l: LineId);
begin
  NewMshr(FirstFreeMshr(), l, RD_OWN_NO_DATA, false, true);
end;

procedure StartFlip(target: RegionState);
begin
  flips := flips - 1;
  region := target;
  phase := F_DRAIN;
  for l: LineId do
    walked[l] := false;
  endfor;
  for m: MshrId do
    if mshrs[m].phase != M_FREE then
      mshrs[m].snap := true;
    endif;
  endfor;
end;

-- Initial state

procedure Reset();
begin
  for l: LineId do
    undefine tags[l];
    tags[l].state := TAG_I;
    undefine wbb[l];
    wbb[l].valid := false;
    homes[l].mem := 0;
    homes[l].copy := H_I;
    homes[l].dir := D_I;
    homes[l].snoop := HS_NONE;
    FreeRequest(l);
    homes[l].latest := 0;
  endfor;
  budget := WRITE_LIMIT;
  if DEVICE_START then
    region := R_DEVICE;
  else
    region := R_HOST;
  endif;
  phase := F_IDLE;
  undefine walked;
  flips := FLIP_LIMIT;
  requests := REQUEST_LIMIT;
  for m: MshrId do
    ClearMshr(m);
    undefine host_data[m];
    host_data[m].valid := false;
  endfor;
  for p: PortId do
    ClearPort(p);
  endfor;
  undefine snoops;
  snoop_count := 0;
end;

startstate "reset"
begin
  Reset();
endstartstate;

-- A bounded run that has finished starts again from reset
rule "run ends"
  REQUEST_LIMIT > 0 & requests = 0 & flips = 0 & Quiet()
==>
begin
  Reset();
endrule;

-- Lookup ports

ruleset p: PortId; l: LineId; write: boolean; full: boolean do
  rule "port issues request"
    ports[p].state = P_IDLE & (write | !full) & (!write | budget > 0)
    & (REQUEST_LIMIT = 0 | requests > 0)
  ==>
  begin
    if REQUEST_LIMIT > 0 then
      requests := requests - 1;
    endif;
    ports[p].state := P_LOOKUP;
    ports[p].line := l;
    ports[p].write := write;
    if write then
      budget := budget - 1;
      ports[p].full := full;
    endif;
    if LookupReady(p) then
      Lookup(p);
    endif;
  endrule;
endruleset;

ruleset p: PortId do
  rule "parked request redispatched"
    ports[p].state = P_LOOKUP & LookupReady(p)
  ==>
  begin
    Lookup(p);
  endrule;

  -- Record the spec ID with the epoch check
  rule "spec ID recorded"
    ports[p].state = P_FLIGHT
  ==>
  var
    m: MshrId;
  begin
    m := ports[p].mshr;
    if mshrs[m].phase = M_FREE then
      error "delivery recorded against a free MSHR";
    endif;
    if mshrs[m].line != ports[p].line then
      error "delivery recorded against a reused MSHR";
    endif;
    if FAULT != F_NO_EPOCH_CHECK & ports[p].attempt != mshrs[m].attempt then
      Resolve(p, false);
    elsif FAULT != F_NO_EPOCH_CHECK & GoGrant(mshrs[m].go) then
      Resolve(p, true);
    else
      ports[p].state := P_RECORDED;
    endif;
  endrule;
endruleset;

-- Tags, victims and the writeback buffer

ruleset l: LineId do
  rule "victim leaves"
    tags[l].state != TAG_I & !LineHasMshr(l)
  ==>
  begin
    Evict(l);
  endrule;

  rule "evict lane presents"
    wbb[l].valid & !wbb[l].memory & !wbb[l].presented & !EvictLaneBusy()
    & (!SnoopPending(l) | FAULT = F_REQUEST_OVERTAKES_RSP)
  ==>
  begin
    wbb[l].presented := true;
  endrule;

  rule "device memory write completes"
    wbb[l].valid & wbb[l].memory
  ==>
  begin
    assert wbb[l].data = homes[l].latest "device-memory write carries stale data";
    homes[l].mem := wbb[l].data;
    undefine wbb[l];
    wbb[l].valid := false;
    for i: SnoopSlot do
      if i < snoop_count then
        if snoops[i].line = l & snoops[i].wait = W_EVICT then
          snoops[i].wait := W_NONE;
        endif;
      endif;
    endfor;
  endrule;

  rule "host accepts evict"
    wbb[l].valid & !wbb[l].memory & wbb[l].presented
  ==>
  begin
    HomeEvict(l);
    undefine wbb[l];
    wbb[l].valid := false;
    for i: SnoopSlot do
      if i < snoop_count then
        if snoops[i].line = l & snoops[i].wait = W_EVICT then
          snoops[i].wait := W_NONE;
        endif;
      endif;
    endfor;
  endrule;
endruleset;

-- MSHRs

ruleset m: MshrId do
  rule "read lane presents"
    mshrs[m].phase = M_READY & !ReadLaneBusy() & !WbbHolds(mshrs[m].line)
    & (!SnoopPending(mshrs[m].line) | FAULT = F_REQUEST_OVERTAKES_RSP)
    & (!InFlight(m) | FAULT = F_RESEND_WITH_FLIGHT)
  ==>
  begin
    mshrs[m].phase := M_PRESENTED;
  endrule;

  rule "host data arrives"
    host_data[m].valid
  ==>
  begin
    if !(mshrs[m].phase = M_SENT & !mshrs[m].data_in & mshrs[m].op != RD_OWN_NO_DATA) then
      error "host data for a tag that expects none";
    endif;
    mshrs[m].data_in := true;
    if !mshrs[m].poisoned | FAULT = F_INSTALL_POISONED then
      mshrs[m].data := host_data[m].data;
      if mshrs[m].go = GO_NONE then
        for p: PortId do
          if ports[p].state = P_MERGED & ports[p].mshr = m then
            Deliver(p, m);
          endif;
        endfor;
      endif;
    endif;
    undefine host_data[m];
    host_data[m].valid := false;
    TryEnd(m);
  endrule;

  rule "MSHR frees after its deliveries are recorded"
    mshrs[m].phase = M_DRAIN & !InFlight(m)
  ==>
  begin
    ClearMshr(m);
  endrule;
endruleset;

ruleset i: SnoopSlot do
  rule "snoop looks up after fill"
    i < snoop_count & snoops[i].wait = W_FILL & !LineAwaitingFill(snoops[i].line)
  ==>
  begin
    SnoopLookup(i);
  endrule;
endruleset;

rule "snoop response sent"
  snoop_count > 0 & snoops[0].wait = W_NONE
==>
begin
  HomeSnoopResponse();
endrule;

-- Home agent

ruleset m: MshrId do
  rule "host accepts read"
    mshrs[m].phase = M_PRESENTED
  ==>
  var
    l: LineId;
  begin
    l := mshrs[m].line;
    if homes[l].req.active then
      error "second read-type request for a line";
    endif;
    if region = R_DEVICE | DeviceCopy(l) | DeviceWrite(l) then
      error "device-bias request on the host request channel";
    endif;
    -- A device-bias line that the flip marked from E or M can be dropped silently
    if homes[l].dir = D_O & !(region = R_TO_DEVICE & mshrs[m].op != RD_SHARED) then
      error "read-type request for a line the device owns";
    endif;
    homes[l].req.active := true;
    homes[l].req.op := mshrs[m].op;
    homes[l].req.tag := m;
    homes[l].req.data_sent := false;
    homes[l].req.ordered := GO_NONE;
    homes[l].req.go_sent := false;
    mshrs[m].phase := M_SENT;
  endrule;
endruleset;

ruleset l: LineId do
  rule "host sends data"
    homes[l].req.active & !homes[l].req.data_sent
    & homes[l].req.op != RD_OWN_NO_DATA
    & homes[l].copy != H_M & !host_data[homes[l].req.tag].valid
  ==>
  begin
    host_data[homes[l].req.tag].valid := true;
    host_data[homes[l].req.tag].data := homes[l].mem;
    homes[l].req.data_sent := true;
    if homes[l].req.go_sent then
      FreeRequest(l);
    endif;
  endrule;

  rule "host sends GO-Retry"
    homes[l].req.active & homes[l].req.ordered = GO_NONE & homes[l].snoop = HS_NONE
    & (!host_data[homes[l].req.tag].valid | FAULT = F_RETRY_DATA_LATE)
  ==>
  begin
    Order(l, GO_RETRY);
    SendGo(l);
  endrule;
endruleset;

ruleset l: LineId; kind: GoKind do
  rule "host orders read and sends GO"
    homes[l].req.active & homes[l].req.ordered = GO_NONE & homes[l].snoop = HS_NONE
    & ((homes[l].req.op = RD_SHARED & (kind = GO_S | kind = GO_E))
       | (homes[l].req.op != RD_SHARED & kind = GO_M))
  ==>
  begin
    Order(l, kind);
    if FAULT != F_HOST_LATE_GO then
      SendGo(l);
    endif;
  endrule;
endruleset;

ruleset l: LineId do
  rule "host sends ordered GO"
    homes[l].req.active & homes[l].req.ordered != GO_NONE & !homes[l].req.go_sent
  ==>
  begin
    SendGo(l);
  endrule;

  rule "host read snoops device"
    HostMaySnoop(l) & (homes[l].dir = D_O | homes[l].req.active)
  ==>
  begin
    SendSnoop(l, SNP_DATA, HS_DATA);
  endrule;

  rule "host uncached read snoops device"
    HostMaySnoop(l) & homes[l].dir = D_O
  ==>
  begin
    SendSnoop(l, SNP_CUR, HS_CUR);
  endrule;

  rule "host write snoops device"
    HostMaySnoop(l) & budget > 0 & (homes[l].dir != D_I | homes[l].req.active)
  ==>
  begin
    SendSnoop(l, SNP_INV, HS_INV);
  endrule;

  rule "host cache writes back"
    homes[l].copy = H_M
  ==>
  begin
    homes[l].mem := homes[l].latest;
    homes[l].copy := H_I;
  endrule;

  rule "host writes from memory"
    homes[l].copy = H_I & homes[l].snoop = HS_NONE & budget > 0 & region = R_HOST
    & homes[l].dir = D_I & !(homes[l].req.active & homes[l].req.data_sent)
  ==>
  begin
    HostWrites(l);
  endrule;

endruleset;

-- Flips

rule "host-to-device flip committed"
  region = R_HOST & flips > 0
==>
begin
  StartFlip(R_TO_DEVICE);
endrule;

-- The host treats the device as holding no line of the region from here on
rule "device-to-host flip committed"
  region = R_DEVICE & flips > 0
==>
begin
  StartFlip(R_TO_HOST);
  for l: LineId do
    homes[l].dir := D_I;
  endfor;
endrule;

rule "misses from before the commit drained"
  phase = F_DRAIN & !exists m: MshrId do mshrs[m].phase != M_FREE & mshrs[m].snap endexists
==>
begin
  phase := F_WALK;
endrule;

ruleset l: LineId do
  rule "walk takes ownership of a line"
    region = R_TO_DEVICE & phase = F_WALK & !walked[l] & !wbb[l].valid
    & (!SnoopPending(l) | FAULT = F_WALK_UNDER_SNOOP)
    & (LineHasMshr(l) | tags[l].state = TAG_E | tags[l].state = TAG_M | FreeMshr())
  ==>
  begin
    walked[l] := true;
    if LineHasMshr(l) then
      -- Its miss already asks for ownership
    elsif tags[l].state = TAG_E | tags[l].state = TAG_M then
      tags[l].dev := true;
    else
      WalkMiss(l);
    endif;
  endrule;

  -- Host-bias lines and misses brought in during the flip are left alone
  rule "walk gives up a line"
    region = R_TO_HOST & phase = F_WALK & !walked[l]
  ==>
  begin
    walked[l] := true;
    if DeviceCopy(l) then
      Evict(l);
    elsif tags[l].state != TAG_I & FAULT = F_WALK_TAKES_HOST_LINE then
      tags[l].dev := true;
      Evict(l);
    endif;
  endrule;

  -- A request that found a device-bias copy has it flushed ahead of the walk
  rule "demand flush"
    region = R_TO_HOST & DeviceCopy(l)
    & exists p: PortId do ports[p].state = P_LOOKUP & ports[p].line = l endexists
  ==>
  begin
    Evict(l);
  endrule;
endruleset;

rule "walk finished"
  phase = F_WALK & forall l: LineId do walked[l] endforall
==>
begin
  phase := F_FINAL_DRAIN;
endrule;

-- Host-bias misses and evicts do not hold back a device-to-host flip
rule "flip ends"
  phase = F_FINAL_DRAIN
  & forall l: LineId do
      (region = R_TO_HOST & (!DeviceWrite(l) | FAULT = F_END_BEFORE_FLUSH_WRITE))
      | (region = R_TO_DEVICE & !wbb[l].valid & !LineHasMshr(l))
    endforall
==>
begin
  if region = R_TO_DEVICE then
    region := R_DEVICE;
  else
    region := R_HOST;
  endif;
  phase := F_IDLE;
  undefine walked;
endrule;

-- Properties

invariant "device holds E or M of a host-bias line only under the host's grant"
  forall l: LineId do
    (tags[l].state = TAG_E | tags[l].state = TAG_M) & !tags[l].dev -> homes[l].dir = D_O
  endforall;

invariant "no device-bias line in a HOST region and no host copy in a DEVICE region"
  forall l: LineId do
    (tags[l].state != TAG_I & tags[l].dev -> region != R_HOST)
    & (wbb[l].valid & wbb[l].memory -> region != R_HOST)
    & (region = R_DEVICE -> homes[l].copy = H_I & !homes[l].req.active)
  endforall;

invariant "single writer across device and host"
  forall l: LineId do
    homes[l].copy = H_M
    -> (tags[l].state = TAG_I & !(wbb[l].valid & wbb[l].dirty)
        & !exists m: MshrId do MshrOn(m, l) & AwaitingFill(m) & !mshrs[m].poisoned endexists)
  endforall;

invariant "every valid device copy holds the latest data"
  forall l: LineId do
    tags[l].state != TAG_I -> tags[l].data = homes[l].latest
  endforall;

invariant "the latest data is never lost"
  forall l: LineId do
    homes[l].mem = homes[l].latest | homes[l].copy = H_M | tags[l].state = TAG_M
    | (wbb[l].valid & wbb[l].dirty & wbb[l].data = homes[l].latest)
    | (wbb[l].valid & wbb[l].memory & wbb[l].data = homes[l].latest)
    | (exists i: SnoopSlot do
         i < snoop_count & snoops[i].line = l & snoops[i].wait = W_NONE
         & snoops[i].rsp = RSP_FWD_M & snoops[i].data = homes[l].latest
       endexists)
  endforall;

invariant "spec IDs stay attached to their attempt"
  forall p: PortId do
    ((ports[p].state = P_FLIGHT | ports[p].state = P_RECORDED)
     -> MshrOn(ports[p].mshr, ports[p].line))
    & (ports[p].state = P_RECORDED
       -> (mshrs[ports[p].mshr].phase = M_SENT
           & mshrs[ports[p].mshr].attempt = ports[p].attempt
           & !GoGrant(mshrs[ports[p].mshr].go)))
    & (ports[p].state = P_MERGED -> MshrOn(ports[p].mshr, ports[p].line))
  endforall;

liveness "every request completes and the block drains"
  Quiet();

-- Reachability of the device-to-host request rule, in the run that starts in
-- DEVICE only
cover "a host-bias miss of a line that the walk has not reached"
  !DEVICE_START
  | (region = R_TO_HOST
     & exists m: MshrId do
         mshrs[m].phase != M_FREE & !mshrs[m].walk & !walked[mshrs[m].line]
       endexists);

cover "the walk reaches a host-bias line of the flip"
  !DEVICE_START
  | (region = R_TO_HOST & phase = F_WALK
     & exists l: LineId do !walked[l] & tags[l].state != TAG_I & !tags[l].dev endexists);

cover "a request waits for the demand flush of a device-bias copy"
  !DEVICE_START
  | (region = R_TO_HOST
     & exists p: PortId do
         ports[p].state = P_LOOKUP & DeviceCopy(ports[p].line)
       endexists);

cover "a request waits for the device-memory write of its line"
  !DEVICE_START
  | (region = R_TO_HOST
     & exists p: PortId do
         ports[p].state = P_LOOKUP & DeviceWrite(ports[p].line)
       endexists);

cover "a snoop of a host-bias miss during the flip"
  !DEVICE_START | (region = R_TO_HOST & snoop_count > 0);

cover "a host-bias line of the flip is evicted to the host"
  !DEVICE_START
  | (region = R_TO_HOST & exists l: LineId do wbb[l].valid & !wbb[l].memory endexists);

cover "a speculative delivery during the flip"
  !DEVICE_START
  | (region = R_TO_HOST & exists p: PortId do ports[p].state = P_FLIGHT endexists);

cover "the flip ends with a host-bias miss outstanding"
  !DEVICE_START
  | (region = R_HOST & flips = 0 & exists m: MshrId do mshrs[m].phase != M_FREE endexists);
