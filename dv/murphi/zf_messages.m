-- Zofingen-LLC message ordering model

const
  -- build variant
  VARIANT_U: false;

  -- rules that the run script turns off one at a time to show their fault
  SEAL_MSHR: true;
  PAUSE_WHEN_EMPTY: true;
  STORE_WRITE_ORDER: true;
  MSHR_FIRST: true;
  MISS_CHECKS_TABLE: true;
  REFUSE_IN_TABLE: true;

  -- features and stimulus of a run
  RECOMPRESSION: true;
  CLEAN: true;
  GLOBAL_VICTIMS: true;
  EVICT_ANY: false;
  META_EVICT_ANY: false;
  OTHER_READS: true;
  OTHER_WRITES: true;

  -- sizes
  BLOCKS: 2;
  ENTRIES: 1;
  REQS: 3;
  IDS: 2;
  MSHRS: 2;
  TARGETS: 4;
  SEGMENTS: 8;
  EXTENTS: 4;
  WB_TABLE: 2;
  LOW_WATERMARK: 4;
  RUNS: 3;
  STORE_OPS: 4;

type
  Block: 0..BLOCKS-1;
  Value: 0..2;
  Size: 0..4;
  Entry: 0..ENTRIES-1;
  Req: scalarset(REQS);
  Age: 0..REQS-1;
  AxiId: scalarset(IDS);
  Mshr: scalarset(MSHRS);
  TargetIndex: 0..TARGETS-1;
  TargetCount: 0..TARGETS;
  Extent: scalarset(EXTENTS);
  WbEntry: scalarset(WB_TABLE);
  Run: scalarset(RUNS);
  StoreIndex: 0..STORE_OPS-1;
  StoreCount: 0..STORE_OPS;

  -- upstream request table
  Op: enum { OP_READ, OP_WRITE, OP_CLEAN };
  ReqState: enum { REQ_FREE, REQ_ISSUE, REQ_DATA, REQ_PARKED, REQ_DONE };
  Request: record
    state: ReqState;
    op: Op;
    blk: Block;
    id: AxiId;
    age: Age;
    value: Value;
    result: Value;
    ext: Extent;
    hasPred: boolean;
    pred: Req;
  end;

  -- tag entries of the shared set
  TagEntry: record
    valid: boolean;
    blk: Block;
    dirty: boolean;
    size: Size;
    incompressible: boolean;
    ext: Extent;
  end;

  -- segment extents (the four pointers of one tag)
  ExtentState: enum { X_FREE, X_OWNED, X_FENCED };
  ExtentRec: record
    state: ExtentState;
    size: Size;
    value: Value;
  end;

  -- miss status holding registers
  MshrKind: enum { K_MISS, K_STOREBACK, K_GROWTH };
  MshrState: enum { M_FREE, M_FILL, M_WALK, M_INSTALL };
  MshrRec: record
    state: MshrState;
    kind: MshrKind;
    blk: Block;
    targets: array[TargetIndex] of Req;
    count: TargetCount;
    walked: TargetCount;
    fill: Value;
    dirty: boolean;
    oldSize: Size;
    oldExt: Extent;
    reserved: boolean;
    newExt: Extent;
  end;

  -- write-back data slot and address table
  SlotState: enum { SL_FREE, SL_READ };
  SlotRec: record
    state: SlotState;
    blk: Block;
    hasExt: boolean;
    ext: Extent;
    release: boolean;
    value: Value;
    entry: WbEntry;
  end;
  TableState: enum { T_FREE, T_SLOT, T_SENT };
  TableRec: record
    state: TableState;
    blk: Block;
    value: Value;
  end;

  -- pending global victim
  PendingRec: record
    valid: boolean;
    entry: Entry;
    blk: Block;
  end;

  -- recompression
  RecompState: enum { RC_IDLE, RC_READ };
  RecompRec: record
    state: RecompState;
    entry: Entry;
    blk: Block;
    oldExt: Extent;
    abort: boolean;
  end;

  -- variant U memory-side store
  SmtEntry: record
    size: Size;
    hasRun: boolean;
    run: Run;
    cap: Size;
  end;
  SmtWrite: record
    pending: boolean;
    entry: SmtEntry;
  end;
  MetaLine: record
    valid: boolean;
    blk: Block;
    dirty: boolean;
    entry: SmtEntry;
  end;
  RunState: enum { RUN_FREE, RUN_USED, RUN_FREEING };
  WriteSlot: 0..1;
  PendingWrite: record
    valid: boolean;
    value: Value;
  end;
  RunRec: record
    state: RunState;
    data: Value;
    writes: array[WriteSlot] of PendingWrite;
  end;
  StoreKind: enum { ST_READ, ST_WRITE };
  StoreState: enum { ST_META, ST_DATA };
  StoreOp: record
    kind: StoreKind;
    state: StoreState;
    blk: Block;
    value: Value;
    run: Run;
    mshr: Mshr;
    entry: WbEntry;
  end;

var
  reference: array[Block] of Value;
  dram: array[Block] of Value;
  req: array[Req] of Request;
  tag: array[Entry] of TagEntry;
  ext: array[Extent] of ExtentRec;
  mshr: array[Mshr] of MshrRec;
  slot: SlotRec;
  wbt: array[WbEntry] of TableRec;
  pending: PendingRec;
  recomp: RecompRec;
  paused: boolean;
  smt: array[Block] of SmtEntry;
  smtWrite: array[Block] of SmtWrite;
  meta: MetaLine;
  runs: array[Run] of RunRec;
  store: array[StoreIndex] of StoreOp;
  storeCount: StoreCount;

-- Compressed size of a block value
function SizeOf(v: Value): Size;
begin
  switch v
  case 0: return 0;
  case 1: return 1;
  else return 4;
  endswitch;
end;

------------------------------------------------------------------------
-- Record clearing
------------------------------------------------------------------------

procedure ClearReq(r: Req);
begin
  req[r].state := REQ_FREE;
  undefine req[r].op;
  undefine req[r].blk;
  undefine req[r].id;
  req[r].age := 0;
  undefine req[r].value;
  undefine req[r].result;
  undefine req[r].ext;
  req[r].hasPred := false;
  undefine req[r].pred;
end;

procedure ClearTag(i: Entry);
begin
  tag[i].valid := false;
  undefine tag[i].blk;
  tag[i].dirty := false;
  undefine tag[i].size;
  tag[i].incompressible := false;
  undefine tag[i].ext;
end;

procedure ClearExtent(e: Extent);
begin
  ext[e].state := X_FREE;
  undefine ext[e].size;
  undefine ext[e].value;
end;

procedure ClearMshr(m: Mshr);
begin
  mshr[m].state := M_FREE;
  undefine mshr[m].kind;
  undefine mshr[m].blk;
  for t: TargetIndex do
    undefine mshr[m].targets[t];
  endfor;
  mshr[m].count := 0;
  mshr[m].walked := 0;
  undefine mshr[m].fill;
  mshr[m].dirty := false;
  undefine mshr[m].oldSize;
  undefine mshr[m].oldExt;
  mshr[m].reserved := false;
  undefine mshr[m].newExt;
end;

procedure ClearSlot();
begin
  slot.state := SL_FREE;
  undefine slot.blk;
  slot.hasExt := false;
  undefine slot.ext;
  slot.release := false;
  undefine slot.value;
  undefine slot.entry;
end;

procedure ClearTable(w: WbEntry);
begin
  wbt[w].state := T_FREE;
  undefine wbt[w].blk;
  undefine wbt[w].value;
end;

procedure ClearPending();
begin
  pending.valid := false;
  undefine pending.entry;
  undefine pending.blk;
end;

procedure ClearRecomp();
begin
  recomp.state := RC_IDLE;
  undefine recomp.entry;
  undefine recomp.blk;
  undefine recomp.oldExt;
  recomp.abort := false;
end;

procedure ZeroSmt(var s: SmtEntry);
begin
  s.size := 0;
  s.hasRun := false;
  undefine s.run;
  undefine s.cap;
end;

procedure ClearMeta();
begin
  meta.valid := false;
  undefine meta.blk;
  meta.dirty := false;
  undefine meta.entry;
end;

procedure ClearRun(r: Run);
begin
  runs[r].state := RUN_FREE;
  undefine runs[r].data;
  for j: WriteSlot do
    runs[r].writes[j].valid := false;
    undefine runs[r].writes[j].value;
  endfor;
end;

procedure ClearStoreOp(k: StoreIndex);
begin
  undefine store[k];
end;

------------------------------------------------------------------------
-- Queries
------------------------------------------------------------------------

function ValidReq(r: Req): boolean;
begin
  return req[r].state != REQ_FREE;
end;

function ValidReqs(): 0..REQS;
var n: 0..REQS;
begin
  n := 0;
  for r: Req do
    if ValidReq(r) then n := n + 1; endif;
  endfor;
  return n;
end;

function MshrHolds(m: Mshr; b: Block): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].blk = b;
end;

function HasMshr(b: Block): boolean;
begin
  return exists m: Mshr do MshrHolds(m, b) endexists;
end;

function FreeMshr(): boolean;
begin
  return exists m: Mshr do mshr[m].state = M_FREE endexists;
end;

function Sealed(m: Mshr): boolean;
begin
  return SEAL_MSHR & mshr[m].state = M_INSTALL;
end;

function Resident(i: Entry; b: Block): boolean;
begin
  return tag[i].valid & tag[i].blk = b;
end;

function InTable(b: Block): boolean;
begin
  return exists w: WbEntry do wbt[w].state != T_FREE & wbt[w].blk = b endexists;
end;

function FreeTable(): boolean;
begin
  return exists w: WbEntry do wbt[w].state = T_FREE endexists;
end;

-- A block is busy while a request that hit it has data commands
-- outstanding or while an MSHR holds it.
function Busy(b: Block): boolean;
begin
  return HasMshr(b)
       | exists r: Req do req[r].state = REQ_DATA & req[r].blk = b endexists;
end;

function PendingVictim(i: Entry): boolean;
begin
  return pending.valid & pending.entry = i & tag[i].valid & pending.blk = tag[i].blk;
end;

function Readers(e: Extent): 0..8;
var n: 0..8;
begin
  n := 0;
  for r: Req do
    if req[r].state = REQ_DATA & req[r].op = OP_READ & !isundefined(req[r].ext) then
      if req[r].ext = e then n := n + 1; endif;
    endif;
  endfor;
  if slot.state = SL_READ & slot.hasExt then
    if slot.ext = e then n := n + 1; endif;
  endif;
  if recomp.state = RC_READ then
    if recomp.oldExt = e then n := n + 1; endif;
  endif;
  return n;
end;

function UsedSegments(): 0..32;
var n: 0..32;
begin
  n := 0;
  for e: Extent do
    if ext[e].state != X_FREE then n := n + ext[e].size; endif;
  endfor;
  return n;
end;

function CanAllocate(s: Size): boolean;
begin
  return UsedSegments() + s <= SEGMENTS
       & exists e: Extent do ext[e].state = X_FREE endexists;
end;

function ReservationWaiting(): boolean;
begin
  return exists m: Mshr do
    mshr[m].state != M_FREE & !mshr[m].reserved
  endexists;
end;

function CanWriteBack(b: Block): boolean;
begin
  return slot.state = SL_FREE & FreeTable() & (!REFUSE_IN_TABLE | !InTable(b));
end;

-- Set-local victim: valid, not busy, not a pending global victim
function VictimOk(i: Entry): boolean;
begin
  return tag[i].valid & !Busy(tag[i].blk) & !PendingVictim(i)
       & (!tag[i].dirty | CanWriteBack(tag[i].blk));
end;

------------------------------------------------------------------------
-- Segment allocator
------------------------------------------------------------------------

procedure Allocate(s: Size; v: Value; var e: Extent);
var found: boolean;
begin
  assert UsedSegments() + s <= SEGMENTS "segment pool overdrawn";
  found := false;
  for x: Extent do
    if !found & ext[x].state = X_FREE then
      found := true;
      e := x;
    endif;
  endfor;
  assert found "no extent record left";
  ext[e].state := X_OWNED;
  ext[e].size := s;
  ext[e].value := v;
end;

-- Released segments wait behind the fence until earlier reads finish
procedure Release(e: Extent);
begin
  assert ext[e].state = X_OWNED "release of an extent that is not owned";
  if Readers(e) > 0 then
    ext[e].state := X_FENCED;
  else
    ClearExtent(e);
  endif;
end;

procedure DrainFence();
begin
  for e: Extent do
    if ext[e].state = X_FENCED & Readers(e) = 0 then
      ClearExtent(e);
    endif;
  endfor;
end;

------------------------------------------------------------------------
-- Upstream port
------------------------------------------------------------------------

procedure FreeReq(r: Req);
var a: Age;
begin
  a := req[r].age;
  for s: Req do
    if ValidReq(s) & s != r then
      if req[s].age > a then req[s].age := req[s].age - 1; endif;
      if req[s].hasPred then
        if req[s].pred = r then
          req[s].hasPred := false;
          undefine req[s].pred;
        endif;
      endif;
    endif;
  endfor;
  ClearReq(r);
end;

procedure Accept(r: Req; o: Op; b: Block);
begin
  req[r].state := REQ_ISSUE;
  req[r].op := o;
  req[r].blk := b;
  req[r].age := ValidReqs() - 1;
  -- only block 0 carries changing data, block 1 keeps value 1
  if o = OP_WRITE & b = 0 then
    reference[b] := (reference[b] + 1) % 3;
  endif;
  req[r].value := reference[b];
  paused := false;
end;

-- Link the youngest older request of this ID and direction
procedure LinkId(r: Req; i: AxiId);
var bestAge: Age; found: boolean;
begin
  req[r].id := i;
  found := false;
  for s: Req do
    if ValidReq(s) & s != r & req[s].op = req[r].op then
      if req[s].id = i & (!found | req[s].age > bestAge) then
        found := true;
        bestAge := req[s].age;
        req[r].pred := s;
      endif;
    endif;
  endfor;
  req[r].hasPred := found;
end;

-- Younger requests to a block wait until older ones are done or parked
function Held(r: Req): boolean;
begin
  return exists s: Req do
    s != r & ValidReq(s) & req[s].blk = req[r].blk & req[s].age < req[r].age
    & (req[s].state = REQ_ISSUE | req[s].state = REQ_DATA)
  endexists;
end;

-- Responses leave as soon as the older ones of their ID have left
procedure Respond(r: Req);
begin
  for s: Req do
    if ValidReq(s) & s != r & req[s].op = req[r].op then
      if req[s].id = req[r].id then
        assert req[s].age > req[r].age "response overtakes an older one of its ID";
      endif;
    endif;
  endfor;
  if req[r].op = OP_READ then
    assert req[r].result = req[r].value "read returns other data than the last write before it";
  endif;
  FreeReq(r);
end;

procedure RespondReady();
begin
  for n: Age do
    for r: Req do
      if req[r].state = REQ_DONE & !req[r].hasPred then
        assert req[r].op != OP_CLEAN "clean waiting for a response";
        Respond(r);
      endif;
    endfor;
  endfor;
end;

------------------------------------------------------------------------
-- Response handlers (receiving side)
------------------------------------------------------------------------

procedure TargetDone(r: Req; v: Value; var fill: Value; var dirty: boolean);
begin
  switch req[r].state
  case REQ_PARKED:
    switch req[r].op
    case OP_READ:
      req[r].result := v;
    case OP_WRITE:
      fill := req[r].value;
      dirty := true;
    else
      error "clean parked in an MSHR";
    endswitch;
    req[r].state := REQ_DONE;
  else
    error "target answered in an unexpected state";
  endswitch;
end;

-- Walk targets in acceptance order, each read before any younger write
procedure WalkTargets(m: Mshr);
var f: Value; d: boolean;
begin
  f := mshr[m].fill;
  d := mshr[m].dirty;
  while mshr[m].walked < mshr[m].count do
    TargetDone(mshr[m].targets[mshr[m].walked], f, f, d);
    mshr[m].walked := mshr[m].walked + 1;
  endwhile;
  mshr[m].fill := f;
  mshr[m].dirty := d;
end;

procedure FillData(m: Mshr; v: Value);
begin
  switch mshr[m].state
  case M_FILL:
    assert mshr[m].kind = K_MISS "fill data for a store-back or growth";
    mshr[m].fill := v;
    mshr[m].state := M_WALK;
    WalkTargets(m);
  else
    error "fill data in an unexpected MSHR state";
  endswitch;
end;

procedure WriteResponse(w: WbEntry);
begin
  switch wbt[w].state
  case T_SENT:
    ClearTable(w);
  else
    error "write response in an unexpected table state";
  endswitch;
end;

------------------------------------------------------------------------
-- Memory-side store (variant U)
------------------------------------------------------------------------

procedure StoreEnqueue(k: StoreKind; b: Block; v: Value);
begin
  assert storeCount < STORE_OPS "store queue full";
  store[storeCount].kind := k;
  store[storeCount].state := ST_META;
  store[storeCount].blk := b;
  if k = ST_WRITE then store[storeCount].value := v; endif;
  storeCount := storeCount + 1;
end;

procedure StoreRemove(k: StoreIndex);
begin
  for j: StoreIndex do
    if j >= k & j + 1 < storeCount then
      store[j] := store[j + 1];
    endif;
  endfor;
  ClearStoreOp(storeCount - 1);
  storeCount := storeCount - 1;
end;

-- The store performs operations on one block in order
function StoreOlder(k: StoreIndex): boolean;
begin
  return exists j: StoreIndex do
    j < k & store[j].blk = store[k].blk
  endexists;
end;

function RunReaders(r: Run): 0..STORE_OPS;
var n: 0..STORE_OPS;
begin
  n := 0;
  for k: StoreIndex do
    if k < storeCount then
      if store[k].state = ST_DATA then
        if store[k].run = r then n := n + 1; endif;
      endif;
    endif;
  endfor;
  return n;
end;

-- DRAM may complete two writes to one address in either order
function RunWriting(r: Run): boolean;
begin
  return exists j: WriteSlot do runs[r].writes[j].valid endexists;
end;

procedure IssueRunWrite(r: Run; v: Value);
var done: boolean;
begin
  done := false;
  for j: WriteSlot do
    if !done & !runs[r].writes[j].valid then
      runs[r].writes[j].valid := true;
      runs[r].writes[j].value := v;
      done := true;
    endif;
  endfor;
  assert done "more than two writes to one run in flight";
end;

function RunIdle(r: Run): boolean;
begin
  return RunReaders(r) = 0 & (!STORE_WRITE_ORDER | !RunWriting(r));
end;

procedure DrainRuns();
begin
  for r: Run do
    if runs[r].state = RUN_FREEING & RunIdle(r) then
      ClearRun(r);
    endif;
  endfor;
end;

procedure FreeRun(r: Run);
begin
  assert runs[r].state = RUN_USED "free of a run not in use";
  if RunIdle(r) then
    ClearRun(r);
  else
    runs[r].state := RUN_FREEING;
  endif;
end;

procedure TakeRun(var r: Run);
var found: boolean;
begin
  found := false;
  for x: Run do
    if !found & runs[x].state = RUN_FREE then
      found := true;
      r := x;
    endif;
  endfor;
  assert found "heap exhausted";
  runs[r].state := RUN_USED;
end;

-- An operation can use the metadata line once it holds its block
function StoreReady(k: StoreIndex): boolean;
var e: SmtEntry;
begin
  if !(k < storeCount) then return false; endif;
  if store[k].state != ST_META | StoreOlder(k) then return false; endif;
  if !(meta.valid & meta.blk = store[k].blk) then return false; endif;
  e := meta.entry;
  if store[k].kind = ST_READ then
    return e.size = 0 | !RunWriting(e.run);
  endif;
  if SizeOf(store[k].value) = 0 then return true; endif;
  if e.hasRun & e.cap >= SizeOf(store[k].value) then
    -- the model holds two writes per run at most
    return (!STORE_WRITE_ORDER | !RunWriting(e.run))
         & !forall j: WriteSlot do runs[e.run].writes[j].valid endforall;
  endif;
  return true;
end;

procedure StoreStep(k: StoreIndex);
var e: SmtEntry; n: Size; r: Run; m: Mshr; w: WbEntry;
begin
  e := meta.entry;
  switch store[k].kind
  case ST_READ:
    if e.size = 0 then
      m := store[k].mshr;
      StoreRemove(k);
      FillData(m, 0);
    else
      store[k].run := e.run;
      store[k].state := ST_DATA;
    endif;
  case ST_WRITE:
    n := SizeOf(store[k].value);
    if n > 0 then
      if e.hasRun & e.cap >= n then
        r := e.run;
      else
        -- first placement takes its exact size, later growth takes four
        if e.hasRun then
          FreeRun(e.run);
          e.cap := 4;
        else
          e.cap := n;
        endif;
        TakeRun(r);
        e.hasRun := true;
        e.run := r;
      endif;
      IssueRunWrite(r, store[k].value);
    endif;
    e.size := n;
    meta.entry := e;
    meta.dirty := true;

    -- answer the write-back once the data write is issued
    w := store[k].entry;
    StoreRemove(k);
    WriteResponse(w);
  endswitch;
end;

------------------------------------------------------------------------
-- Tag pipeline operations (one atomic pass each)
------------------------------------------------------------------------

procedure AbortRecomp(b: Block);
begin
  if recomp.state != RC_IDLE then
    if recomp.blk = b then recomp.abort := true; endif;
  endif;
end;

procedure TakeTable(b: Block; var w: WbEntry);
var found: boolean;
begin
  found := false;
  for x: WbEntry do
    if !found & wbt[x].state = T_FREE then
      found := true;
      w := x;
    endif;
  endfor;
  assert found "write-back table full";
  wbt[w].state := T_SLOT;
  wbt[w].blk := b;
end;

-- Send the W beats and keep the address until the write response
procedure SendWriteBack(w: WbEntry; b: Block; v: Value);
begin
  assert wbt[w].state = T_SLOT & wbt[w].blk = b "slot without its table entry";
  wbt[w].state := T_SENT;
  if VARIANT_U then
    StoreEnqueue(ST_WRITE, b, v);
    store[storeCount - 1].entry := w;
  else
    wbt[w].value := v;
  endif;
end;

-- Start a write-back of entry i through the data slot
procedure StartWriteBack(i: Entry; release: boolean);
var w: WbEntry;
begin
  assert CanWriteBack(tag[i].blk) "write-back without slot or table entry";
  TakeTable(tag[i].blk, w);
  if tag[i].size > 0 then
    slot.state := SL_READ;
    slot.blk := tag[i].blk;
    slot.entry := w;
    slot.release := release;
    slot.hasExt := true;
    slot.ext := tag[i].ext;
  else
    SendWriteBack(w, tag[i].blk, 0);
  endif;
end;

procedure EvictEntry(i: Entry);
begin
  AbortRecomp(tag[i].blk);
  if tag[i].dirty then
    StartWriteBack(i, true);
  elsif tag[i].size > 0 then
    Release(tag[i].ext);
  endif;
  ClearTag(i);
end;

procedure OpenMshr(var m: Mshr; k: MshrKind; b: Block);
var found: boolean;
begin
  found := false;
  for x: Mshr do
    if !found & mshr[x].state = M_FREE then
      found := true;
      m := x;
    endif;
  endfor;
  assert found "no free MSHR";
  assert !HasMshr(b) "a block held by two MSHRs";
  mshr[m].kind := k;
  mshr[m].blk := b;
end;

procedure AddTarget(m: Mshr; r: Req);
begin
  assert mshr[m].count < TARGETS "target list overflow";
  mshr[m].targets[mshr[m].count] := r;
  mshr[m].count := mshr[m].count + 1;
  req[r].state := REQ_PARKED;
  if mshr[m].state = M_WALK | mshr[m].state = M_INSTALL then
    WalkTargets(m);
  endif;
end;

-- Store-back and growth decompress the block into the fill buffer.
-- Nothing can release its segments meanwhile because the MSHR keeps it
-- busy, so the read is folded into the open.
procedure OpenFromTag(m: Mshr; i: Entry);
begin
  mshr[m].oldSize := tag[i].size;
  mshr[m].dirty := tag[i].dirty;
  if tag[i].size > 0 then
    mshr[m].oldExt := tag[i].ext;
    mshr[m].fill := ext[tag[i].ext].value;
  else
    mshr[m].fill := 0;
  endif;
  mshr[m].state := M_WALK;
end;

function HitsTag(b: Block): boolean;
begin
  return exists i: Entry do Resident(i, b) endexists;
end;

function LookupCanFinish(r: Req): boolean;
var b: Block;
begin
  b := req[r].blk;
  for m: Mshr do
    if MshrHolds(m, b) & (MSHR_FIRST | !HitsTag(b)) then
      return req[r].op != OP_CLEAN & !Sealed(m) & mshr[m].count < TARGETS;
    endif;
  endfor;
  for i: Entry do
    if Resident(i, b) then
      switch req[r].op
      case OP_READ:
        return true;
      case OP_WRITE:
        return tag[i].size = 4 | FreeMshr();
      case OP_CLEAN:
        return !tag[i].dirty | CanWriteBack(b);
      endswitch;
    endif;
  endfor;
  return req[r].op = OP_CLEAN | ((!MISS_CHECKS_TABLE | !InTable(b)) & FreeMshr());
end;

procedure Lookup(r: Req);
var b: Block; m: Mshr; done: boolean;
begin
  b := req[r].blk;
  done := false;

  -- merge into an MSHR that holds the block, whatever the tags say
  for x: Mshr do
    if !done & MshrHolds(x, b) & (MSHR_FIRST | !HitsTag(b)) then
      AddTarget(x, r);
      done := true;
    endif;
  endfor;

  -- hit
  for i: Entry do
    if !done & Resident(i, b) then
      done := true;
      switch req[r].op
      case OP_READ:
        AbortRecomp(b);
        if tag[i].size > 0 then
          req[r].state := REQ_DATA;
          req[r].ext := tag[i].ext;
        else
          req[r].result := 0;
          req[r].state := REQ_DONE;
        endif;
        if tag[i].size < 4 & FreeMshr() then
          OpenMshr(m, K_STOREBACK, b);
          OpenFromTag(m, i);
        endif;
      case OP_WRITE:
        AbortRecomp(b);
        if tag[i].size = 4 then
          req[r].state := REQ_DATA;
          req[r].ext := tag[i].ext;
          tag[i].dirty := true;
          tag[i].incompressible := false;
        else
          OpenMshr(m, K_GROWTH, b);
          OpenFromTag(m, i);
          AddTarget(m, r);
        endif;
      case OP_CLEAN:
        if tag[i].dirty then
          StartWriteBack(i, false);
          tag[i].dirty := false;
          if slot.state = SL_READ then
            req[r].state := REQ_DATA;
          else
            FreeReq(r);
          endif;
        else
          FreeReq(r);
        endif;
      endswitch;
    endif;
  endfor;

  -- miss
  if !done then
    if req[r].op = OP_CLEAN then
      FreeReq(r);
    else
      assert !MISS_CHECKS_TABLE | !InTable(b) "miss while the block waits for its write response";
      OpenMshr(m, K_MISS, b);
      AddTarget(m, r);
      mshr[m].state := M_FILL;
      if VARIANT_U then
        StoreEnqueue(ST_READ, b, 0);
        store[storeCount - 1].mshr := m;
      endif;
    endif;
  endif;
end;

function InstallCanFinish(m: Mshr): boolean;
begin
  if mshr[m].kind != K_MISS then return true; endif;
  return exists i: Entry do !tag[i].valid | VictimOk(i) endexists;
end;

procedure Install(m: Mshr);
var b: Block; done: boolean; target: Entry;
begin
  b := mshr[m].blk;
  switch mshr[m].kind
  case K_MISS:
    for i: Entry do
      assert !Resident(i, b) "fill installs a block that is resident";
    endfor;

    -- invalid entry first, else a set-local victim
    done := false;
    for i: Entry do
      if !done & !tag[i].valid then
        done := true;
        target := i;
      endif;
    endfor;
    for i: Entry do
      if !done & VictimOk(i) then
        done := true;
        target := i;
        EvictEntry(i);
      endif;
    endfor;
    assert done "install without a slot";
    tag[target].valid := true;
    tag[target].blk := b;
    tag[target].dirty := mshr[m].dirty;
    tag[target].size := 4;
    tag[target].incompressible := false;
    tag[target].ext := mshr[m].newExt;

  case K_STOREBACK, K_GROWTH:
    -- the tag must still hold the pointers the MSHR read
    done := false;
    for i: Entry do
      if Resident(i, b) then
        assert tag[i].size = mshr[m].oldSize "store-back pointer check failed";
        if tag[i].size > 0 then
          assert tag[i].ext = mshr[m].oldExt "store-back pointer check failed";
          Release(tag[i].ext);
        endif;
        tag[i].size := 4;
        tag[i].ext := mshr[m].newExt;
        tag[i].dirty := tag[i].dirty | mshr[m].dirty;
        tag[i].incompressible := false;
        done := true;
      endif;
    endfor;
    assert done "store-back of a block that left the tags";
  endswitch;
  ClearMshr(m);
end;

------------------------------------------------------------------------
-- Initial state
------------------------------------------------------------------------

startstate
var firstRun: Run;
begin
  for b: Block do
    reference[b] := b;
    dram[b] := b;
    ZeroSmt(smt[b]);
    smtWrite[b].pending := false;
    undefine smtWrite[b].entry;
  endfor;
  for r: Req do ClearReq(r); endfor;
  for i: Entry do ClearTag(i); endfor;
  for e: Extent do ClearExtent(e); endfor;
  for m: Mshr do ClearMshr(m); endfor;
  ClearSlot();
  for w: WbEntry do ClearTable(w); endfor;
  ClearPending();
  ClearRecomp();
  paused := false;
  ClearMeta();
  for r: Run do ClearRun(r); endfor;

  -- block 1 starts as a one-segment block placed in the first run
  if VARIANT_U then
    TakeRun(firstRun);
    runs[firstRun].data := 1;
    smt[1].size := 1;
    smt[1].hasRun := true;
    smt[1].run := firstRun;
    smt[1].cap := 1;
  endif;
  for k: StoreIndex do ClearStoreOp(k); endfor;
  storeCount := 0;
end;

------------------------------------------------------------------------
-- Upstream requests
------------------------------------------------------------------------

ruleset r: Req; b: Block; i: AxiId do
  rule "accept read"
    req[r].state = REQ_FREE & (b = 0 | OTHER_READS)
  ==>
  begin
    Accept(r, OP_READ, b);
    LinkId(r, i);
  endrule;

  rule "accept write"
    req[r].state = REQ_FREE & (b = 0 | OTHER_WRITES)
  ==>
  begin
    Accept(r, OP_WRITE, b);
    LinkId(r, i);
  endrule;
endruleset;

-- one maintenance operation at a time
ruleset r: Req; b: Block do
  rule "accept clean by address"
    CLEAN & req[r].state = REQ_FREE & (b = 0 | OTHER_WRITES)
    & !exists s: Req do ValidReq(s) & req[s].op = OP_CLEAN endexists
  ==>
  begin
    Accept(r, OP_CLEAN, b);
  endrule;
endruleset;

ruleset r: Req do
  rule "lookup"
    req[r].state = REQ_ISSUE & !Held(r) & LookupCanFinish(r)
  ==>
  begin
    Lookup(r);
    RespondReady();
  endrule;

  rule "hit data command completes"
    req[r].state = REQ_DATA & req[r].op != OP_CLEAN
  ==>
  var e: Extent;
  begin
    e := req[r].ext;
    switch ext[e].state
    case X_OWNED, X_FENCED:
      switch req[r].op
      case OP_READ:
        req[r].result := ext[e].value;
      case OP_WRITE:
        assert ext[e].state = X_OWNED "write into a released extent";
        ext[e].value := req[r].value;
      endswitch;
    else
      error "data command on a free extent";
    endswitch;
    req[r].state := REQ_DONE;
    undefine req[r].ext;
    DrainFence();
    RespondReady();
  endrule;

endruleset;

------------------------------------------------------------------------
-- Miss engine
------------------------------------------------------------------------

ruleset m: Mshr do
  rule "DRAM returns fill data"
    !VARIANT_U & mshr[m].state = M_FILL
  ==>
  begin
    FillData(m, dram[mshr[m].blk]);
    RespondReady();
  endrule;

  rule "reserve four segments"
    mshr[m].state = M_WALK & !mshr[m].reserved & CanAllocate(4)
  ==>
  var e: Extent;
  begin
    Allocate(4, 0, e);
    mshr[m].newExt := e;
    mshr[m].reserved := true;
  endrule;

  -- the MSHR takes no more targets once the block is in the data array
  rule "write block through port B"
    mshr[m].state = M_WALK & mshr[m].reserved
  ==>
  begin
    ext[mshr[m].newExt].value := mshr[m].fill;
    mshr[m].state := M_INSTALL;
  endrule;

  rule "install"
    mshr[m].state = M_INSTALL & mshr[m].walked = mshr[m].count & InstallCanFinish(m)
  ==>
  begin
    Install(m);
  endrule;
endruleset;

------------------------------------------------------------------------
-- Write-back path
------------------------------------------------------------------------

rule "port D read into the write-back slot"
  slot.state = SL_READ
==>
var e: Extent; b: Block;
begin
  e := slot.ext;
  b := slot.blk;
  assert ext[e].state != X_FREE "write-back read from a free extent";
  SendWriteBack(slot.entry, b, ext[e].value);
  if slot.release then
    ClearSlot();
    Release(e);
  else
    ClearSlot();
  endif;
  DrainFence();

  -- a clean completes with its data read
  for r: Req do
    if req[r].state = REQ_DATA & req[r].op = OP_CLEAN then
      if req[r].blk = b then FreeReq(r); endif;
    endif;
  endfor;
endrule;

ruleset w: WbEntry do
  rule "DRAM write response"
    !VARIANT_U & wbt[w].state = T_SENT
  ==>
  begin
    dram[wbt[w].blk] := wbt[w].value;
    WriteResponse(w);
  endrule;
endruleset;

------------------------------------------------------------------------
-- Replacement engine and global eviction
------------------------------------------------------------------------

ruleset i: Entry do
  rule "pick global victim"
    GLOBAL_VICTIMS & !paused & !pending.valid & tag[i].valid & !Busy(tag[i].blk)
    & (EVICT_ANY | UsedSegments() + LOW_WATERMARK > SEGMENTS | ReservationWaiting())
  ==>
  begin
    pending.valid := true;
    pending.entry := i;
    pending.blk := tag[i].blk;
  endrule;
endruleset;

rule "eviction by tag ID"
  pending.valid
==>
var i: Entry;
begin
  i := pending.entry;
  if Resident(i, pending.blk) & !Busy(pending.blk) then
    if !tag[i].dirty | CanWriteBack(pending.blk) then
      EvictEntry(i);
    endif;
  endif;
  ClearPending();
endrule;

------------------------------------------------------------------------
-- Recompression
------------------------------------------------------------------------

-- A block leaving its pool is offered and started in one step, so the
-- queue is not modelled. A start that would be dropped changes nothing.
ruleset i: Entry do
  rule "recompression start"
    RECOMPRESSION & !paused & recomp.state = RC_IDLE & tag[i].valid
    & tag[i].size = 4 & !tag[i].incompressible & !Busy(tag[i].blk) & !PendingVictim(i)
  ==>
  begin
    recomp.state := RC_READ;
    recomp.entry := i;
    recomp.blk := tag[i].blk;
    recomp.oldExt := tag[i].ext;
  endrule;
endruleset;

-- The commit passes the tag pipeline right after the compressor, so
-- reading, compressing and committing are one step here.
rule "recompression reads, compresses and commits"
  recomp.state = RC_READ
==>
var i: Entry; e: Extent; n: Size; v: Value;
begin
  i := recomp.entry;
  assert ext[recomp.oldExt].state != X_FREE "recompression read from a free extent";
  v := ext[recomp.oldExt].value;
  n := SizeOf(v);
  if recomp.abort then
    -- dropped, new segments (if any) go straight back
  elsif n < 4 & n > 0 & !CanAllocate(n) then
    -- no segments: abort
  else
    assert Resident(i, recomp.blk) & tag[i].size = 4 "commit on an entry that changed";
    assert tag[i].ext = recomp.oldExt "commit on an entry that changed";
    if n = 4 then
      tag[i].incompressible := true;
    else
      Release(tag[i].ext);
      tag[i].size := n;
      if n > 0 then
        Allocate(n, v, e);
        tag[i].ext := e;
      else
        undefine tag[i].ext;
      endif;
    endif;
  endif;
  ClearRecomp();
  DrainFence();
endrule;

------------------------------------------------------------------------
-- Background pause
------------------------------------------------------------------------

rule "background pauses"
  !paused
  & (!PAUSE_WHEN_EMPTY
     | (ValidReqs() = 0 & !exists m: Mshr do mshr[m].state != M_FREE endexists))
==>
begin
  paused := true;
endrule;

------------------------------------------------------------------------
-- Memory-side store
------------------------------------------------------------------------

ruleset k: StoreIndex do
  rule "store performs operation"
    VARIANT_U & StoreReady(k)
  ==>
  begin
    StoreStep(k);
    RespondReady();
  endrule;

  rule "store run read returns"
    VARIANT_U & k < storeCount & store[k].state = ST_DATA
  ==>
  var m: Mshr; v: Value;
  begin
    assert runs[store[k].run].state != RUN_FREE "read of a free run";
    v := runs[store[k].run].data;
    m := store[k].mshr;
    StoreRemove(k);
    DrainRuns();
    FillData(m, v);
    RespondReady();
  endrule;
endruleset;

-- the metadata cache holds one line, so the two blocks' lines collide
rule "metadata line replaced"
  VARIANT_U & meta.valid
  & (META_EVICT_ANY
     | exists k: StoreIndex do
         k < storeCount & store[k].state = ST_META & store[k].blk != meta.blk
       endexists)
  & (!meta.dirty | !smtWrite[meta.blk].pending)
==>
begin
  if meta.dirty then
    smtWrite[meta.blk].pending := true;
    smtWrite[meta.blk].entry := meta.entry;
  endif;
  ClearMeta();
endrule;

ruleset b: Block do
  -- a line is read only after an earlier write to it has its response
  rule "metadata line fetched"
    VARIANT_U & !meta.valid & !smtWrite[b].pending
    & exists k: StoreIndex do
        k < storeCount & store[k].state = ST_META & store[k].blk = b
      endexists
  ==>
  begin
    meta.valid := true;
    meta.blk := b;
    meta.dirty := false;
    meta.entry := smt[b];
  endrule;

  rule "SMT line write response"
    VARIANT_U & smtWrite[b].pending
  ==>
  begin
    smt[b] := smtWrite[b].entry;
    smtWrite[b].pending := false;
    undefine smtWrite[b].entry;
  endrule;
endruleset;

ruleset r: Run; j: WriteSlot do
  rule "run write response"
    VARIANT_U & runs[r].writes[j].valid
  ==>
  begin
    runs[r].data := runs[r].writes[j].value;
    runs[r].writes[j].valid := false;
    undefine runs[r].writes[j].value;
    DrainRuns();
  endrule;
endruleset;

------------------------------------------------------------------------
-- Properties
------------------------------------------------------------------------

-- Owners of an extent: tags, reservations, recompression, write-back slot
function ExtentOwners(e: Extent): 0..8;
var n: 0..8;
begin
  n := 0;
  for i: Entry do
    if tag[i].valid & tag[i].size > 0 then
      if tag[i].ext = e then n := n + 1; endif;
    endif;
  endfor;
  for m: Mshr do
    if mshr[m].reserved then
      if mshr[m].newExt = e then n := n + 1; endif;
    endif;
  endfor;
  if slot.state = SL_READ & slot.release then
    if slot.ext = e then n := n + 1; endif;
  endif;
  return n;
end;

function RunOwners(r: Run): 0..BLOCKS;
var n: 0..BLOCKS; e: SmtEntry;
begin
  n := 0;
  for b: Block do
    if meta.valid & meta.blk = b then
      e := meta.entry;
    elsif smtWrite[b].pending then
      e := smtWrite[b].entry;
    else
      e := smt[b];
    endif;
    if e.hasRun then
      if e.run = r then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "every extent has one owner, or none once released"
  forall e: Extent do
    ExtentOwners(e) = (ext[e].state = X_OWNED ? 1 : 0)
  endforall;

invariant "every run has one owner, or none once freed"
  !VARIANT_U
  | forall r: Run do
      RunOwners(r) = (runs[r].state = RUN_USED ? 1 : 0)
    endforall;
