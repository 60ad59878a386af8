-- Translation fence message model

const
  BLOCKS: 2;
  PAGES: 3;
  SLOTS: 2;
  RING_DEPTH: 2;
  PLANES: 2;

type
  BlockId: 0..BLOCKS-1;
  BlockCount: 0..BLOCKS;
  PageId: scalarset(PAGES);
  SlotId: scalarset(SLOTS);
  PlaneId: 0..PLANES-1;
  RingIndex: 0..RING_DEPTH-1;
  RingCount: 0..RING_DEPTH;
  Epoch: 0..1;
  Count: 0..2*SLOTS;

  Entry: record
    valid: boolean;
    page: PageId;
  end;

  PageUse: enum {PAGE_FREE, PAGE_USED, PAGE_RETIRED};

  -- row and copied are checker state, not hardware
  Frame: record
    use: PageUse;
    owner: BlockId;
    row: boolean;
    copied: boolean;
  end;

  Walk: record
    busy: boolean;
    read: boolean;
    stale: boolean;
    line: array[BlockId] of Entry;
  end;

  LookupState: enum {T_IDLE, T_ASK, T_WAIT, T_HELD, T_DONE};
  BurstState: enum {B_NONE, B_FLIGHT, B_BACK};

  Translation: record
    state: LookupState;
    block: BlockId;
    retried: boolean;
    fresh: boolean;
    page: PageId;
    epoch: Epoch;
  end;

  JobState: enum {JOB_FREE, JOB_QUEUED, JOB_RUN, JOB_STOP};

  Job: record
    state: JobState;
    fetch: Translation;
    plane: array[PlaneId] of BurstState;
    writer: Translation;
    write: BurstState;
  end;

  DescKind: enum {DESC_JOB, DESC_COPY, DESC_INVAL};

  Desc: record
    kind: DescKind;
    slot: SlotId;
  end;

  CopyState: enum {COPY_IDLE, COPY_QUEUED, COPY_READ, COPY_WRITE, COPY_DONE};

  Copy: record
    state: CopyState;
    source: PageId;
    target: PageId;
    row: boolean;
  end;

  MigrationState: enum {MIG_IDLE, MIG_COPY, MIG_FENCE};

  Migration: record
    state: MigrationState;
    block: BlockId;
    hold: boolean;
  end;

  InvalState: enum {INV_IDLE, INV_QUEUED, INV_FENCE};

var
  table: array[BlockId] of Entry;
  frame: array[PageId] of Frame;
  committed: BlockCount;
  cache: array[BlockId] of Entry;
  walk: Walk;
  epoch: Epoch;
  count: array[Epoch] of Count;
  inval: InvalState;
  engineEpoch: Epoch;
  job: array[SlotId] of Job;
  ring: array[RingIndex] of Desc;
  ringCount: RingCount;
  copy: Copy;
  migration: Migration;
  draining: boolean;

-- Descriptor ring

procedure Push(kind: DescKind);
begin
  ring[ringCount].kind := kind;
  ringCount := ringCount + 1;
end;

procedure PushJob(s: SlotId);
begin
  ring[ringCount].slot := s;
  Push(DESC_JOB);
end;

procedure RemoveAt(position: RingIndex);
begin
  for i: RingIndex do
    if i >= position & i + 1 < ringCount then
      ring[i] := ring[i + 1];
    end;
  end;
  ringCount := ringCount - 1;
  undefine ring[ringCount];
end;

function HeadIs(kind: DescKind): boolean;
begin
  return ringCount > 0 & ring[0].kind = kind;
end;

-- Host side

procedure ClaimPage(page: PageId; block: BlockId);
begin
  frame[page].use := PAGE_USED;
  frame[page].owner := block;
  frame[page].row := false;
  frame[page].copied := false;
end;

procedure PushInval();
begin
  Push(DESC_INVAL);
  inval := INV_QUEUED;
end;

function Active(s: SlotId): boolean;
begin
  return job[s].state = JOB_RUN | job[s].state = JOB_STOP;
end;

-- An aborted job issues no new write, but one already issued is still pending
function AppendPending(): boolean;
begin
  return exists s: SlotId do
    (job[s].state = JOB_RUN
     & job[s].writer.state != T_IDLE
     & job[s].write != B_BACK)
    | (job[s].state = JOB_STOP & job[s].write = B_FLIGHT)
  end;
end;

function AppendQueued(): boolean;
begin
  return exists s: SlotId do
    job[s].state != JOB_FREE & !isundefined(job[s].writer.block)
  end;
end;

function SequenceIdle(): boolean;
begin
  return forall s: SlotId do job[s].state = JOB_FREE end;
end;

function Quiescent(): boolean;
begin
  return ringCount = 0
         & SequenceIdle()
         & inval = INV_IDLE
         & migration.state = MIG_IDLE
         & !walk.busy;
end;

-- Memory checks

procedure CheckFrame(page: PageId; block: BlockId);
begin
  assert frame[page].use != PAGE_FREE "access to a freed page";
  assert frame[page].owner = block "access to a page reused by another block";
end;

-- Walker

procedure Grant(var xlat: Translation; page: PageId);
begin
  xlat.state := T_HELD;
  xlat.retried := false;
  undefine xlat.fresh;
  xlat.page := page;
  xlat.epoch := epoch;
  count[epoch] := count[epoch] + 1;
end;

procedure Release(var xlat: Translation; again: boolean);
begin
  count[xlat.epoch] := count[xlat.epoch] - 1;
  undefine xlat.page;
  undefine xlat.epoch;
  if again then
    xlat.state := T_ASK;
  else
    xlat.state := T_DONE;
  end;
end;

procedure Lookup(var xlat: Translation);
begin
  if cache[xlat.block].valid then
    Grant(xlat, cache[xlat.block].page);
  else
    -- A retried lookup only meets walks issued after its first lookup
    xlat.state := T_WAIT;
    xlat.fresh := xlat.retried | !walk.busy;
    if !walk.busy then
      walk.busy := true;
      walk.read := false;
      walk.stale := false;
    end;
  end;
end;

procedure Answer(var xlat: Translation; stopped: boolean);
begin
  if xlat.state = T_WAIT then
    if walk.line[xlat.block].valid then
      Grant(xlat, walk.line[xlat.block].page);
    elsif stopped then
      xlat.state := T_DONE;
      undefine xlat.fresh;
    else
      assert !xlat.fresh "job fails with invalid translation on an allocated block";
      xlat.state := T_ASK;
      xlat.retried := true;
      undefine xlat.fresh;
    end;
  end;
end;

procedure Rewalk(var xlat: Translation);
begin
  if xlat.state = T_WAIT then
    xlat.fresh := true;
  end;
end;

-- Engines

procedure Cancel(var xlat: Translation);
begin
  if xlat.state = T_ASK then
    xlat.state := T_DONE;
  end;
end;

function InFlight(s: SlotId): boolean;
begin
  return exists pl: PlaneId do job[s].plane[pl] = B_FLIGHT end;
end;

function AllBack(s: SlotId): boolean;
begin
  return forall pl: PlaneId do job[s].plane[pl] = B_BACK end;
end;

function Finished(xlat: Translation): boolean;
begin
  return xlat.state = T_IDLE | xlat.state = T_DONE;
end;

procedure IdleJob(s: SlotId);
begin
  undefine job[s];
  job[s].state := JOB_FREE;
end;

procedure StartJob(s: SlotId; read: BlockCount; append: boolean);
begin
  job[s].state := JOB_QUEUED;
  job[s].fetch.state := T_IDLE;
  job[s].fetch.retried := false;
  if read < committed then
    job[s].fetch.block := read;
  end;
  for pl: PlaneId do
    job[s].plane[pl] := B_NONE;
  end;
  job[s].writer.state := T_IDLE;
  job[s].writer.retried := false;
  if append then
    job[s].writer.block := committed;
  end;
  job[s].write := B_NONE;
end;

function HeldIn(e: Epoch): Count;
var
  total: Count;
begin
  total := 0;
  for s: SlotId do
    if Active(s) then
      if job[s].fetch.state = T_HELD then
        if job[s].fetch.epoch = e then
          total := total + 1;
        end;
      end;
      if job[s].writer.state = T_HELD then
        if job[s].writer.epoch = e then
          total := total + 1;
        end;
      end;
    end;
  end;
  return total;
end;

startstate "reset"
begin
  undefine table;
  undefine frame;
  undefine cache;
  undefine walk;
  undefine job;
  undefine ring;
  undefine copy;
  undefine migration;
  for b: BlockId do
    table[b].valid := false;
    cache[b].valid := false;
  end;
  for p: PageId do
    frame[p].use := PAGE_FREE;
  end;
  for s: SlotId do
    job[s].state := JOB_FREE;
  end;
  committed := 0;
  walk.busy := false;
  epoch := 0;
  count[0] := 0;
  count[1] := 0;
  inval := INV_IDLE;
  engineEpoch := 0;
  ringCount := 0;
  copy.state := COPY_IDLE;
  migration.state := MIG_IDLE;
  migration.hold := false;
  draining := false;
end;

-- Stop new work so that everything in flight must finish
rule "host starts draining"
  !draining
==>
begin
  draining := true;
end;

rule "host resumes"
  draining & Quiescent()
==>
begin
  draining := false;
end;

-- Allocate the tail block of a growing sequence without invalidating
ruleset p: PageId do
  rule "host allocates tail block"
    !draining
    & committed < BLOCKS
    & !table[committed].valid
    & frame[p].use = PAGE_FREE
  ==>
  begin
    table[committed].valid := true;
    table[committed].page := p;
    ClaimPage(p, committed);
  end;
end;

-- Submit a job that reads one committed block, appends the next row, or
-- both. Decode steps append one at a time.
ruleset s: SlotId; read: BlockCount; append: boolean do
  rule "host submits job"
    !draining
    & job[s].state = JOB_FREE
    & ringCount < RING_DEPTH
    & !migration.hold
    & read <= committed
    & (read < committed | append)
    & (append
       -> committed < BLOCKS
          & table[committed].valid
          & !AppendQueued())
  ==>
  begin
    StartJob(s, read, append);
    PushJob(s);
  end;
end;

-- Start a migration by copying the page
ruleset b: BlockId; p: PageId do
  rule "host copies page for migration"
    !draining
    & migration.state = MIG_IDLE
    & table[b].valid
    & frame[p].use = PAGE_FREE
    & ringCount < RING_DEPTH
  ==>
  begin
    ClaimPage(p, b);
    copy.state := COPY_QUEUED;
    copy.source := table[b].page;
    copy.target := p;
    migration.state := MIG_COPY;
    migration.block := b;
    -- A tail page still receives appends, so the sequence is held back
    migration.hold := b = committed;
    Push(DESC_COPY);
  end;
end;

-- Rewrite the entry once the copy is done, then invalidate
rule "host rewrites entry and invalidates"
  migration.state = MIG_COPY
  & copy.state = COPY_DONE
  & inval = INV_IDLE
  & ringCount < RING_DEPTH
==>
begin
  table[migration.block].page := copy.target;
  frame[copy.source].use := PAGE_RETIRED;
  undefine copy;
  copy.state := COPY_IDLE;
  migration.state := MIG_FENCE;
  PushInval();
end;

-- Free the sequence so that its ID can be reused
rule "host frees sequence"
  !draining
  & SequenceIdle()
  & migration.state = MIG_IDLE
  & inval = INV_IDLE
  & ringCount < RING_DEPTH
  & exists b: BlockId do table[b].valid end
==>
begin
  for b: BlockId do
    if table[b].valid then
      frame[table[b].page].use := PAGE_RETIRED;
      undefine table[b];
      table[b].valid := false;
    end;
  end;
  committed := 0;
  PushInval();
end;

-- Abort a queued or running job
ruleset s: SlotId do
  rule "abort job"
    !draining & (job[s].state = JOB_QUEUED | job[s].state = JOB_RUN)
  ==>
  begin
    if job[s].state = JOB_QUEUED then
      for i: RingIndex do
        if i < ringCount then
          if ring[i].kind = DESC_JOB then
            if ring[i].slot = s then
              RemoveAt(i);
            end;
          end;
        end;
      end;
      IdleJob(s);
    else
      job[s].state := JOB_STOP;
      Cancel(job[s].fetch);
      Cancel(job[s].writer);
    end;
  end;
end;

-- Dispatch the ring head
rule "dispatch job"
  HeadIs(DESC_JOB) & !AppendPending()
==>
var
  s: SlotId;
begin
  s := ring[0].slot;
  job[s].state := JOB_RUN;
  if !isundefined(job[s].fetch.block) then
    job[s].fetch.state := T_ASK;
  end;
  if !isundefined(job[s].writer.block) then
    job[s].writer.state := T_ASK;
  end;
  RemoveAt(0);
end;

rule "dispatch copy"
  HeadIs(DESC_COPY) & !AppendPending()
==>
begin
  copy.state := COPY_READ;
  RemoveAt(0);
end;

-- Apply an invalidation. It clears the cache, marks the walk stale and flips
-- the epoch in one step.
rule "dispatch invalidation"
  HeadIs(DESC_INVAL) & inval = INV_QUEUED
==>
begin
  for b: BlockId do
    undefine cache[b];
    cache[b].valid := false;
  end;
  if walk.busy then
    walk.stale := true;
  end;
  epoch := 1 - epoch;
  inval := INV_FENCE;
  RemoveAt(0);
end;

rule "fence completes"
  inval = INV_FENCE & count[1 - epoch] = 0
==>
begin
  inval := INV_IDLE;
  for p: PageId do
    if frame[p].use = PAGE_RETIRED then
      undefine frame[p];
      frame[p].use := PAGE_FREE;
    end;
  end;
  if migration.state = MIG_FENCE then
    undefine migration;
    migration.state := MIG_IDLE;
    migration.hold := false;
  end;
end;

-- Read the whole line at some point after the walk is issued
rule "walk reads table"
  walk.busy & !walk.read
==>
begin
  walk.read := true;
  walk.line := table;
end;

rule "walk fills"
  walk.busy & walk.read
==>
begin
  if walk.stale then
    -- Walk again, which is issued after every waiting lookup
    walk.read := false;
    walk.stale := false;
    undefine walk.line;
    for s: SlotId do
      if Active(s) then
        Rewalk(job[s].fetch);
        Rewalk(job[s].writer);
      end;
    end;
  else
    for b: BlockId do
      if walk.line[b].valid then
        cache[b] := walk.line[b];
      end;
    end;
    for s: SlotId do
      if Active(s) then
        Answer(job[s].fetch, job[s].state = JOB_STOP);
        Answer(job[s].writer, job[s].state = JOB_STOP);
      end;
    end;
    undefine walk;
    walk.busy := false;
  end;
end;

-- Pass the epoch to the engines one step late
rule "engines see epoch"
  engineEpoch != epoch
==>
begin
  engineEpoch := epoch;
end;

-- Fetch engine
ruleset s: SlotId do
  rule "fetch looks up"
    job[s].state = JOB_RUN & job[s].fetch.state = T_ASK
  ==>
  begin
    Lookup(job[s].fetch);
  end;

  -- An old translation that has issued part of its bursts issues no more.
  -- It is released once those return and the page is requested again for
  -- the rest, so that a fence never waits for a burst issued after the flip.
  rule "fetch releases old or aborted"
    Active(s)
    & job[s].fetch.state = T_HELD
    & !InFlight(s)
    & (job[s].state = JOB_STOP | job[s].fetch.epoch != engineEpoch)
  ==>
  begin
    Release(job[s].fetch, job[s].state = JOB_RUN);
  end;
end;

ruleset s: SlotId; pl: PlaneId do
  rule "fetch issues burst"
    job[s].state = JOB_RUN
    & job[s].fetch.state = T_HELD
    & job[s].plane[pl] = B_NONE
    & job[s].fetch.epoch = engineEpoch
  ==>
  begin
    CheckFrame(job[s].fetch.page, job[s].fetch.block);
    assert !(inval = INV_FENCE & job[s].fetch.epoch != epoch & engineEpoch = epoch)
      "burst issued with an old-epoch translation after the flip was seen";
    job[s].plane[pl] := B_FLIGHT;
  end;

  rule "fetch burst returns"
    Active(s) & job[s].plane[pl] = B_FLIGHT
  ==>
  begin
    CheckFrame(job[s].fetch.page, job[s].fetch.block);
    if job[s].state = JOB_RUN then
      assert frame[job[s].fetch.page].row "read misses a committed row";
    end;
    job[s].plane[pl] := B_BACK;
    if AllBack(s) then
      Release(job[s].fetch, false);
    end;
  end;
end;

-- Append engine
ruleset s: SlotId do
  rule "append looks up"
    job[s].state = JOB_RUN & job[s].writer.state = T_ASK
  ==>
  begin
    Lookup(job[s].writer);
  end;

  rule "append releases old or aborted"
    Active(s)
    & job[s].writer.state = T_HELD
    & job[s].write = B_NONE
    & (job[s].state = JOB_STOP | job[s].writer.epoch != engineEpoch)
  ==>
  begin
    Release(job[s].writer, job[s].state = JOB_RUN);
  end;

  rule "append issues write"
    job[s].state = JOB_RUN
    & job[s].writer.state = T_HELD
    & job[s].write = B_NONE
    & job[s].writer.epoch = engineEpoch
  ==>
  begin
    CheckFrame(job[s].writer.page, job[s].writer.block);
    job[s].write := B_FLIGHT;
  end;

  rule "append write response"
    Active(s) & job[s].write = B_FLIGHT
  ==>
  begin
    CheckFrame(job[s].writer.page, job[s].writer.block);
    assert !frame[job[s].writer.page].copied "append lands in a page already copied";
    frame[job[s].writer.page].row := true;
    job[s].write := B_BACK;
    Release(job[s].writer, false);
  end;

  -- Write the completion record
  rule "job completes"
    Active(s) & Finished(job[s].fetch) & Finished(job[s].writer)
  ==>
  begin
    if job[s].state = JOB_RUN & job[s].writer.state = T_DONE then
      committed := committed + 1;
    end;
    IdleJob(s);
  end;
end;

-- Copy engine
rule "copy reads source"
  copy.state = COPY_READ
==>
begin
  CheckFrame(copy.source, migration.block);
  copy.row := frame[copy.source].row;
  frame[copy.source].copied := true;
  copy.state := COPY_WRITE;
end;

rule "copy writes target"
  copy.state = COPY_WRITE
==>
begin
  CheckFrame(copy.target, migration.block);
  frame[copy.target].row := copy.row;
  copy.state := COPY_DONE;
end;

invariant "epoch counts match held translations"
  forall e: Epoch do
    count[e] = HeldIn(e)
  end;

invariant "cache maps only live pages"
  forall b: BlockId do
    cache[b].valid -> frame[cache[b].page].use != PAGE_FREE
  end;

invariant "table maps pages it owns"
  forall b: BlockId do
    table[b].valid
    -> frame[table[b].page].use = PAGE_USED & frame[table[b].page].owner = b
  end;
