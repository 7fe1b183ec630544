-- Zofingen-LLC tag pipeline model

const
  -- rules that the run script turns off one at a time to show their fault
  REPLAY_ENTERS_READ: true;
  MSHR_VIEW_AT_WRITE: true;
  TABLE_VIEW_AT_WRITE: true;
  PENDING_VIEW_AT_WRITE: true;

  -- sizes
  BLOCKS: 3;
  SETS: 2;
  REQS: 2;
  MSHRS: 1;
  REQUEST_BUDGET: 4;

type
  -- blocks 0 and 1 share set 0 (one chained slot), block 2 owns set 1 (one way)
  Block: 0..BLOCKS-1;
  SetId: 0..SETS-1;
  Req: 0..REQS-1;
  Mshr: 0..MSHRS-1;

  OpKind: enum { OP_LOOKUP, OP_INSTALL, OP_EVICT, OP_START, OP_COMMIT };
  Op: record
    valid: boolean;
    kind: OpKind;
    set: SetId;
    blk: Block;
    req: Req;
    mshr: Mshr;
    walked: boolean;
    version: boolean;
    -- compare-stage view of the tables
    seenMshr: boolean;
    seenFreeMshr: boolean;
    seenTable: boolean;
    seenPending: boolean;
  end;

  Row: record
    valid: boolean;
    blk: Block;
    dirty: boolean;
    compressed: boolean;
    version: boolean;
  end;

  ReqState: enum { RQ_FREE, RQ_QUEUED, RQ_PIPE, RQ_WAIT_TABLE, RQ_WAIT_MSHR, RQ_PARKED, RQ_DATA };
  Request: record
    state: ReqState;
    blk: Block;
    write: boolean;
    older: boolean;
  end;

  MshrState: enum { MS_FREE, MS_FILL, MS_READY, MS_PIPE, MS_WAIT };
  MshrRec: record
    state: MshrState;
    blk: Block;
  end;

  RecompState: enum { RC_IDLE, RC_START_Q, RC_START_PIPE, RC_RUN, RC_COMMIT_Q, RC_COMMIT_PIPE };
  RecompRec: record
    state: RecompState;
    set: SetId;
    blk: Block;
    abort: boolean;
    data: boolean;
  end;

  PendingState: enum { PV_FREE, PV_QUEUED, PV_PIPE };
  PendingRec: record
    state: PendingState;
    set: SetId;
    blk: Block;
  end;

var
  row: array[SetId] of Row;
  inPool: array[SetId] of boolean;
  data: array[Block] of boolean;
  issue: Op;
  readStage: Op;
  compareStage: Op;
  writeStage: Op;
  walker: Op;
  req: array[Req] of Request;
  mshr: array[Mshr] of MshrRec;
  table: record valid: boolean; blk: Block; end;
  pending: PendingRec;
  recomp: RecompRec;
  budget: 0..REQUEST_BUDGET;

function SetOf(b: Block): SetId;
begin
  if b = 2 then return 1; else return 0; endif;
end;

------------------------------------------------------------------------
-- Clearing
------------------------------------------------------------------------

procedure ClearOp(var o: Op);
begin
  undefine o;
  o.valid := false;
end;

procedure ClearReq(r: Req);
begin
  undefine req[r];
  req[r].state := RQ_FREE;
  for s: Req do
    if req[s].state != RQ_FREE then req[s].older := false; endif;
  endfor;
end;

procedure ClearMshr(m: Mshr);
begin
  undefine mshr[m];
  mshr[m].state := MS_FREE;
end;

procedure ClearRecomp();
begin
  undefine recomp;
  recomp.state := RC_IDLE;
end;

procedure ClearPending();
begin
  undefine pending;
  pending.state := PV_FREE;
end;

------------------------------------------------------------------------
-- Queries
------------------------------------------------------------------------

function MshrFor(b: Block): boolean;
begin
  return exists m: Mshr do mshr[m].state != MS_FREE & mshr[m].blk = b endexists;
end;

function FreeMshr(): boolean;
begin
  return exists m: Mshr do mshr[m].state = MS_FREE endexists;
end;

function InTable(b: Block): boolean;
begin
  return table.valid & table.blk = b;
end;

function IsPending(s: SetId): boolean;
begin
  return pending.state != PV_FREE & pending.set = s
       & row[s].valid & row[s].blk = pending.blk;
end;

function HitBusy(b: Block): boolean;
begin
  return exists r: Req do req[r].state = RQ_DATA & req[r].blk = b endexists;
end;

function Busy(b: Block): boolean;
begin
  return MshrFor(b) | HitBusy(b);
end;

-- A set is busy from its set read to its write stage, walks included
function SetBusy(s: SetId): boolean;
begin
  return (readStage.valid & readStage.set = s)
       | (compareStage.valid & compareStage.set = s)
       | (writeStage.valid & writeStage.set = s)
       | (walker.valid & walker.set = s);
end;

------------------------------------------------------------------------
-- Wake-ups
------------------------------------------------------------------------

procedure WakeMshrWaiters();
begin
  for r: Req do
    if req[r].state = RQ_WAIT_MSHR then req[r].state := RQ_QUEUED; endif;
  endfor;
end;

procedure WakeTableWaiters(b: Block);
begin
  for r: Req do
    if req[r].state = RQ_WAIT_TABLE & req[r].blk = b then req[r].state := RQ_QUEUED; endif;
  endfor;
end;

procedure WakeInstalls();
begin
  for m: Mshr do
    if mshr[m].state = MS_WAIT then mshr[m].state := MS_READY; endif;
  endfor;
end;

------------------------------------------------------------------------
-- Write stage
------------------------------------------------------------------------

procedure AbortRecomp(b: Block);
begin
  if recomp.state = RC_RUN | recomp.state = RC_COMMIT_Q | recomp.state = RC_COMMIT_PIPE then
    if recomp.blk = b then recomp.abort := true; endif;
  endif;
end;

-- Table views: taken at the write stage, or kept from the compare stage
function SeesMshr(o: Op): boolean;
begin
  if MSHR_VIEW_AT_WRITE then return MshrFor(o.blk); else return o.seenMshr; endif;
end;

function SeesFreeMshr(o: Op): boolean;
begin
  if MSHR_VIEW_AT_WRITE then return FreeMshr(); else return o.seenFreeMshr; endif;
end;

function SeesTable(o: Op): boolean;
begin
  if TABLE_VIEW_AT_WRITE then return InTable(o.blk); else return o.seenTable; endif;
end;

function SeesPending(o: Op): boolean;
begin
  if PENDING_VIEW_AT_WRITE then return IsPending(o.set); else return o.seenPending; endif;
end;

procedure TakeMshr(b: Block);
var done: boolean;
begin
  done := false;
  for m: Mshr do
    if !done & mshr[m].state = MS_FREE then
      mshr[m].state := MS_FILL;
      mshr[m].blk := b;
      done := true;
    endif;
  endfor;
  assert done "miss takes an MSHR that is not free";
end;

-- Evict the block of set s, writing it back if dirty
procedure Evict(s: SetId);
begin
  AbortRecomp(row[s].blk);
  if row[s].dirty then
    assert !table.valid "write-back table overflow";
    table.valid := true;
    table.blk := row[s].blk;
  endif;
  undefine row[s].blk;
  row[s].valid := false;
  row[s].dirty := false;
  row[s].compressed := false;
end;

function CanEvict(s: SetId): boolean;
begin
  return !row[s].dirty | !table.valid;
end;

procedure WriteLookup(o: Op);
var r: Req;
begin
  r := o.req;
  assert req[r].state = RQ_PIPE "lookup for a request not in the pipeline";
  if SeesMshr(o) then
    -- merge whatever the tags say
    assert MshrFor(o.blk) "merge into an MSHR that has closed";
    req[r].state := RQ_PARKED;
  elsif row[o.set].valid & row[o.set].blk = o.blk then
    assert !MshrFor(o.blk) "hit on a block that an MSHR holds";
    AbortRecomp(o.blk);
    req[r].state := RQ_DATA;
    if req[r].write then
      row[o.set].dirty := true;
      row[o.set].compressed := false;
      data[o.blk] := !data[o.blk];
    endif;
  elsif SeesTable(o) then
    req[r].state := RQ_WAIT_TABLE;
  elsif SeesFreeMshr(o) then
    assert !InTable(o.blk) "miss reads DRAM behind a write-back";
    TakeMshr(o.blk);
    req[r].state := RQ_PARKED;
  else
    req[r].state := RQ_WAIT_MSHR;
  endif;
end;

procedure WriteInstall(o: Op);
var m: Mshr; s: SetId;
begin
  m := o.mshr;
  s := o.set;
  assert mshr[m].state = MS_PIPE "install for an MSHR not in the pipeline";
  if row[s].valid then
    -- set-local victim: not busy, not a pending global victim
    if Busy(row[s].blk) | SeesPending(o) | !CanEvict(s) then
      mshr[m].state := MS_WAIT;
      return;
    endif;
    assert inPool[s] "set-local eviction of a picked global victim";
    Evict(s);
  endif;
  row[s].valid := true;
  row[s].blk := o.blk;
  row[s].dirty := false;
  row[s].compressed := false;
  inPool[s] := true;

  -- close the MSHR and answer its targets
  for r: Req do
    if req[r].state = RQ_PARKED & req[r].blk = o.blk then
      if req[r].write then
        row[s].dirty := true;
        data[o.blk] := !data[o.blk];
      endif;
      ClearReq(r);
    endif;
  endfor;
  ClearMshr(m);
  WakeMshrWaiters();
end;

procedure WriteEvict(o: Op);
var s: SetId;
begin
  s := o.set;
  assert pending.state = PV_PIPE "eviction without a pending victim";
  if row[s].valid & row[s].blk = o.blk then
    if !Busy(o.blk) & CanEvict(s) then
      Evict(s);
    else
      inPool[s] := true;
    endif;
  endif;
  ClearPending();
  WakeInstalls();
end;

procedure WriteStart(o: Op);
var s: SetId;
begin
  s := o.set;
  assert recomp.state = RC_START_PIPE "start without a queued recompression";
  if row[s].valid & row[s].blk = o.blk & !row[s].compressed
     & !Busy(o.blk) & !SeesPending(o) then
    recomp.state := RC_RUN;
    recomp.abort := false;
    recomp.data := data[o.blk];
  else
    ClearRecomp();
  endif;
end;

procedure WriteCommit(o: Op);
var s: SetId;
begin
  s := o.set;
  assert recomp.state = RC_COMMIT_PIPE "commit without a running recompression";
  if !recomp.abort then
    assert row[s].valid & row[s].blk = o.blk "commit on an entry that changed";
    assert recomp.data = data[o.blk] "commit installs an image older than the block";
    row[s].compressed := true;
  endif;
  ClearRecomp();
end;

procedure WriteStage(o: Op);
begin
  -- the row must not have changed since this operation read it
  assert row[o.set].version = o.version "set row written twice between read and write";
  switch o.kind
  case OP_LOOKUP: WriteLookup(o);
  case OP_INSTALL: WriteInstall(o);
  case OP_EVICT: WriteEvict(o);
  case OP_START: WriteStart(o);
  case OP_COMMIT: WriteCommit(o);
  endswitch;
  row[o.set].version := !row[o.set].version;
end;

------------------------------------------------------------------------
-- Issue selection in source priority order
------------------------------------------------------------------------

function OlderSameBlock(r: Req): boolean;
begin
  return exists s: Req do
    s != r & req[s].state != RQ_FREE & req[s].state != RQ_PARKED
    & req[s].blk = req[r].blk & req[s].older
  endexists;
end;

procedure SelectIssue();
var done: boolean;
begin
  done := false;
  for m: Mshr do
    if !done & mshr[m].state = MS_READY then
      issue.valid := true;
      issue.kind := OP_INSTALL;
      issue.blk := mshr[m].blk;
      issue.mshr := m;
      mshr[m].state := MS_PIPE;
      done := true;
    endif;
  endfor;
  if !done & pending.state = PV_QUEUED then
    issue.valid := true;
    issue.kind := OP_EVICT;
    issue.blk := pending.blk;
    pending.state := PV_PIPE;
    done := true;
  endif;
  if !done & recomp.state = RC_COMMIT_Q then
    issue.valid := true;
    issue.kind := OP_COMMIT;
    issue.blk := recomp.blk;
    recomp.state := RC_COMMIT_PIPE;
    done := true;
  endif;
  if !done & recomp.state = RC_START_Q then
    issue.valid := true;
    issue.kind := OP_START;
    issue.blk := recomp.blk;
    recomp.state := RC_START_PIPE;
    done := true;
  endif;
  for r: Req do
    if !done & req[r].state = RQ_QUEUED & !OlderSameBlock(r) then
      issue.valid := true;
      issue.kind := OP_LOOKUP;
      issue.blk := req[r].blk;
      issue.req := r;
      req[r].state := RQ_PIPE;
      done := true;
    endif;
  endfor;
  if done then
    issue.set := SetOf(issue.blk);
    issue.walked := false;
  endif;
end;

------------------------------------------------------------------------
-- Initial state
------------------------------------------------------------------------

procedure Initialise();
begin
  for s: SetId do
    undefine row[s];
    row[s].valid := false;
    row[s].dirty := false;
    row[s].compressed := false;
    row[s].version := false;
    inPool[s] := false;
  endfor;
  for b: Block do data[b] := false; endfor;
  ClearOp(issue);
  ClearOp(readStage);
  ClearOp(compareStage);
  ClearOp(writeStage);
  ClearOp(walker);
  for r: Req do undefine req[r]; req[r].state := RQ_FREE; endfor;
  for m: Mshr do ClearMshr(m); endfor;
  undefine table;
  table.valid := false;
  ClearPending();
  ClearRecomp();
  budget := REQUEST_BUDGET;
end;

startstate
begin
  Initialise();
end;

------------------------------------------------------------------------
-- Clock
------------------------------------------------------------------------

rule "clock"
  issue.valid | readStage.valid | compareStage.valid | writeStage.valid | walker.valid
  | (exists m: Mshr do mshr[m].state = MS_READY endexists)
  | pending.state = PV_QUEUED
  | recomp.state = RC_START_Q | recomp.state = RC_COMMIT_Q
  | (exists r: Req do req[r].state = RQ_QUEUED endexists)
==>
var replay: Op; toWrite: Op; readBusy: boolean;
begin
  -- compare stage: a partial match on the chained slot goes to the walker.
  -- Its table view is taken before this cycle's write stage updates them.
  ClearOp(toWrite);
  ClearOp(replay);
  if walker.valid then
    replay := walker;
    ClearOp(walker);
  endif;
  if compareStage.valid then
    if compareStage.set = 0 & !compareStage.walked & row[0].valid
       & (compareStage.kind = OP_LOOKUP | compareStage.kind = OP_EVICT) then
      walker := compareStage;
      walker.walked := true;
    else
      toWrite := compareStage;
      toWrite.seenMshr := MshrFor(toWrite.blk);
      toWrite.seenFreeMshr := FreeMshr();
      toWrite.seenTable := InTable(toWrite.blk);
      toWrite.seenPending := IsPending(toWrite.set);
    endif;
  endif;

  -- write stage
  if writeStage.valid then
    WriteStage(writeStage);
  endif;
  writeStage := toWrite;

  -- set read stage
  compareStage := readStage;
  ClearOp(readStage);
  readBusy := false;
  if replay.valid then
    if REPLAY_ENTERS_READ then
      -- the walker's operation goes straight to the set read
      readStage := replay;
      readStage.version := row[replay.set].version;
      readBusy := true;
    else
      -- the walker's operation re-enters through the issue stage
      if !issue.valid then
        issue := replay;
      else
        walker := replay;
      endif;
    endif;
  endif;

  -- issue stage: a younger operation on a busy set waits here
  if issue.valid & !readBusy then
    if !SetBusy(issue.set) then
      readStage := issue;
      readStage.version := row[issue.set].version;
      ClearOp(issue);
    endif;
  endif;
  if !issue.valid then
    SelectIssue();
  endif;
endrule;

------------------------------------------------------------------------
-- Environment
------------------------------------------------------------------------

-- Block 2 is only read, so write-backs come from set 0
ruleset r: Req; b: Block; w: boolean do
  rule "upstream request accepted"
    req[r].state = RQ_FREE & budget > 0 & !(b = 2 & w)
  ==>
  begin
    budget := budget - 1;
    req[r].state := RQ_QUEUED;
    req[r].blk := b;
    req[r].write := w;
    req[r].older := false;
    for s: Req do
      if s != r & req[s].state != RQ_FREE then req[s].older := true; endif;
    endfor;
  endrule;
endruleset;

ruleset r: Req do
  rule "hit data commands complete"
    req[r].state = RQ_DATA
  ==>
  begin
    ClearReq(r);
    WakeInstalls();
  endrule;
endruleset;

ruleset m: Mshr do
  rule "fill data arrives"
    mshr[m].state = MS_FILL
  ==>
  begin
    mshr[m].state := MS_READY;
  endrule;
endruleset;

rule "write response"
  table.valid
==>
var b: Block;
begin
  b := table.blk;
  table.valid := false;
  undefine table.blk;
  WakeTableWaiters(b);
  WakeInstalls();
endrule;

ruleset s: SetId do
  rule "replacement engine picks a victim"
    pending.state = PV_FREE & row[s].valid & inPool[s] & !Busy(row[s].blk)
  ==>
  begin
    pending.state := PV_QUEUED;
    pending.set := s;
    pending.blk := row[s].blk;
    inPool[s] := false;
  endrule;

  rule "block offered for recompression"
    recomp.state = RC_IDLE & row[s].valid & !row[s].compressed
  ==>
  begin
    recomp.state := RC_START_Q;
    recomp.set := s;
    recomp.blk := row[s].blk;
  endrule;
endruleset;

rule "compressor finishes"
  recomp.state = RC_RUN
==>
begin
  recomp.state := RC_COMMIT_Q;
endrule;

-- Once the budget is spent and everything has drained the run starts
-- over, so a state with work left and no way forward shows as a deadlock.
rule "drained, start over"
  budget = 0
  & !issue.valid & !readStage.valid & !compareStage.valid & !writeStage.valid & !walker.valid
  & (forall r: Req do req[r].state = RQ_FREE endforall)
  & (forall m: Mshr do mshr[m].state = MS_FREE endforall)
  & pending.state = PV_FREE & recomp.state = RC_IDLE & !table.valid
==>
begin
  Initialise();
endrule;

------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------

invariant "at most one operation per set between set read and write stage"
  forall s: SetId do
    ((readStage.valid & readStage.set = s ? 1 : 0)
     + (compareStage.valid & compareStage.set = s ? 1 : 0)
     + (writeStage.valid & writeStage.set = s ? 1 : 0)
     + (walker.valid & walker.set = s ? 1 : 0)) <= 1
  endforall;

invariant "a block held by an MSHR is not resident"
  forall m: Mshr do forall s: SetId do
    mshr[m].state != MS_FREE -> !(row[s].valid & row[s].blk = mshr[m].blk)
  endforall endforall;

invariant "a busy block is resident"
  forall r: Req do
    req[r].state = RQ_DATA -> (row[SetOf(req[r].blk)].valid & row[SetOf(req[r].blk)].blk = req[r].blk)
  endforall;

invariant "a pending victim is out of its pool"
  pending.state != PV_FREE & row[pending.set].valid & row[pending.set].blk = pending.blk
  -> !inPool[pending.set];

