-- Block-table walker pipeline model

const
  BLOCKS: 2;
  WAYS: 2;
  PAGES: 3;
  USERS: 2;

type
  BlockId: 0..BLOCKS-1;
  WayId: 0..WAYS-1;
  PageId: scalarset(PAGES);
  UserId: 0..USERS-1;
  UserPick: 0..USERS;
  Epoch: 0..1;
  Count: 0..USERS;

  Entry: record
    valid: boolean;
    page: PageId;
  end;

  -- Tags and data sit in RAM and keep their contents when an entry is cleared
  RamWord: record
    tag: BlockId;
    page: PageId;
  end;

  PageUse: enum {PAGE_FREE, PAGE_USED, PAGE_RETIRED};

  Frame: record
    use: PageUse;
    owner: BlockId;
    covered: boolean;
  end;

  -- L0 to L1 register with the RAM words read in L0
  Stage: record
    valid: boolean;
    user: UserId;
    block: BlockId;
    word: array[WayId] of RamWord;
  end;

  WalkState: enum {WALK_IDLE, WALK_ISSUED, WALK_FILL};

  Walk: record
    state: WalkState;
    read: boolean;
    stale: boolean;
    line: array[BlockId] of Entry;
  end;

  UserState: enum {USER_IDLE, USER_ASK, USER_PIPE, USER_WAIT, USER_HELD};

  -- missed is checker state, not hardware
  User: record
    state: UserState;
    block: BlockId;
    retried: boolean;
    fresh: boolean;
    missed: boolean;
    page: PageId;
    epoch: Epoch;
    used: boolean;
  end;

var
  table: array[BlockId] of Entry;
  frame: array[PageId] of Frame;
  valid: array[WayId] of boolean;
  ram: array[WayId] of RamWord;
  l1: Stage;
  walk: Walk;
  epoch: Epoch;
  userEpoch: Epoch;
  count: array[Epoch] of Count;
  fence: boolean;
  invalQueued: boolean;
  user: array[UserId] of User;
  draining: boolean;

-- Memory checks

procedure CheckFrame(page: PageId; block: BlockId);
begin
  assert frame[page].use != PAGE_FREE "translation to a freed page";
  assert frame[page].owner = block "translation to a page reused by another block";
end;

-- Hand-over, counted in the epoch of the deciding cycle

procedure Grant(u: UserId; page: PageId);
begin
  assert !(frame[page].use = PAGE_RETIRED & frame[page].covered & !invalQueued)
    "stale translation handed over after its invalidation took effect";
  user[u].state := USER_HELD;
  user[u].page := page;
  user[u].epoch := epoch;
  user[u].used := false;
  user[u].retried := false;
  undefine user[u].fresh;
  count[epoch] := count[epoch] + 1;
end;

procedure Ask(u: UserId; block: BlockId; retried: boolean);
begin
  undefine user[u];
  user[u].state := USER_ASK;
  user[u].block := block;
  user[u].retried := retried;
  user[u].missed := !table[block].valid;
end;

procedure Release(u: UserId);
begin
  count[user[u].epoch] := count[user[u].epoch] - 1;
end;

-- Decide a hit in L1 against the flops and the current epoch

procedure Decide();
var
  u: UserId;
  b: BlockId;
  hit: boolean;
begin
  u := l1.user;
  b := l1.block;
  hit := false;
  for w: WayId do
    if !hit & valid[w] then
      assert !isundefined(l1.word[w].tag) "L1 compares a RAM word read before its fill";
      if l1.word[w].tag = b then
        hit := true;
        CheckFrame(l1.word[w].page, b);
        Grant(u, l1.word[w].page);
      end;
    end;
  end;
  if !hit then
    user[u].state := USER_WAIT;
    -- A retried lookup only meets walks issued after its first lookup
    user[u].fresh := user[u].retried | walk.state = WALK_IDLE;
    if walk.state = WALK_IDLE then
      walk.state := WALK_ISSUED;
      walk.read := false;
      walk.stale := false;
    end;
  end;
  undefine l1;
  l1.valid := false;
end;

-- Fill the valid entries of the line in W2 and answer the waiters

procedure Fill();
var
  placed: boolean;
begin
  for b: BlockId do
    if walk.line[b].valid then
      placed := false;
      for w: WayId do
        if !placed & valid[w] & ram[w].tag = b then
          placed := true;
          ram[w].page := walk.line[b].page;
        end;
      end;
      for w: WayId do
        if !placed & !valid[w] then
          placed := true;
          valid[w] := true;
          ram[w].tag := b;
          ram[w].page := walk.line[b].page;
        end;
      end;
      assert placed "no way for a fill";
    end;
  end;
  for u: UserId do
    if user[u].state = USER_WAIT then
      if walk.line[user[u].block].valid then
        Grant(u, walk.line[user[u].block].page);
      elsif user[u].fresh then
        assert user[u].missed "lookup fails on an entry allocated before it";
        undefine user[u];
        user[u].state := USER_IDLE;
      else
        Ask(u, user[u].block, true);
      end;
    end;
  end;
  undefine walk;
  walk.state := WALK_IDLE;
end;

function Changed(): boolean;
begin
  return exists p: PageId do
    frame[p].use = PAGE_RETIRED & !frame[p].covered
  end;
end;

function HeldIn(e: Epoch): Count;
var
  total: Count;
begin
  total := 0;
  for u: UserId do
    if user[u].state = USER_HELD then
      if user[u].epoch = e then
        total := total + 1;
      end;
    end;
  end;
  return total;
end;

startstate "reset"
begin
  undefine table;
  undefine frame;
  undefine ram;
  undefine l1;
  undefine walk;
  undefine user;
  for b: BlockId do
    table[b].valid := false;
  end;
  for p: PageId do
    frame[p].use := PAGE_FREE;
  end;
  for w: WayId do
    valid[w] := false;
  end;
  l1.valid := false;
  walk.state := WALK_IDLE;
  epoch := 0;
  userEpoch := 0;
  count[0] := 0;
  count[1] := 0;
  fence := false;
  invalQueued := false;
  for u: UserId do
    user[u].state := USER_IDLE;
  end;
  draining := false;
end;

-- Stop new requests and changes so that everything in flight must finish
rule "host starts draining"
  !draining
==>
begin
  draining := true;
end;

rule "host resumes"
  draining
  & !fence
  & !invalQueued
  & walk.state = WALK_IDLE
  & !l1.valid
  & forall u: UserId do
      user[u].state = USER_IDLE | user[u].state = USER_HELD
    end
==>
begin
  draining := false;
end;

-- Run one clock cycle with the inputs of that cycle
ruleset pick: UserPick; line: boolean; inval: boolean do
  rule "cycle"
    (pick = USERS | user[pick].state = USER_ASK)
    & (!line | (walk.state = WALK_ISSUED & walk.read))
    & (!inval | (invalQueued & !fence))
  ==>
  var
    word: array[WayId] of RamWord;
    filling: boolean;
  begin
    -- Decide the request in L1. A miss on the line being filled in this
    -- cycle takes its answer from the fill below, because the walk is gone
    -- by the next cycle.
    if l1.valid then
      Decide();
    end;

    -- Advance the walk
    filling := walk.state = WALK_FILL;
    if filling then
      if walk.stale then
        walk.state := WALK_ISSUED;
        walk.read := false;
        walk.stale := false;
        undefine walk.line;
        for u: UserId do
          if user[u].state = USER_WAIT then
            user[u].fresh := true;
          end;
        end;
      else
        Fill();
      end;
    elsif line then
      walk.state := WALK_FILL;
    end;

    -- Read tags and data for L0. A fill written in this cycle is forwarded,
    -- because L1 sees its valid bits in the next cycle.
    word := ram;

    -- Apply an invalidation, effective for decisions in the next cycle. The
    -- clear comes after the fill so that it wins over a fill in this cycle.
    if inval then
      for w: WayId do
        valid[w] := false;
      end;
      if walk.state = WALK_ISSUED | (walk.state = WALK_FILL & !filling) then
        walk.stale := true;
      end;
      invalQueued := false;
      fence := true;
    end;

    -- Complete the fence when the old epoch drains
    if fence & !inval & count[1 - epoch] = 0 then
      fence := false;
      for p: PageId do
        if frame[p].use = PAGE_RETIRED & frame[p].covered then
          undefine frame[p];
          frame[p].use := PAGE_FREE;
        end;
      end;
    end;

    -- Register the epoch towards the engines, then flip it
    userEpoch := epoch;
    if inval then
      epoch := 1 - epoch;
    end;

    -- Accept a request into L0
    if pick != USERS then
      user[pick].state := USER_PIPE;
      l1.valid := true;
      l1.user := pick;
      l1.block := user[pick].block;
      l1.word := word;
    end;
  end;
end;

-- Read the whole line at some point after the walk is issued
rule "memory reads line"
  walk.state = WALK_ISSUED & !walk.read
==>
begin
  walk.read := true;
  walk.line := table;
end;

-- Allocate a block without invalidating
ruleset b: BlockId; p: PageId do
  rule "host allocates block"
    !draining & !table[b].valid & frame[p].use = PAGE_FREE
  ==>
  begin
    table[b].valid := true;
    table[b].page := p;
    frame[p].use := PAGE_USED;
    frame[p].owner := b;
    frame[p].covered := false;
  end;

  -- Point a block at a copy of its page, one change per invalidation
  rule "host rewrites block"
    !draining
    & table[b].valid
    & frame[p].use = PAGE_FREE
    & !fence
    & !invalQueued
    & !Changed()
  ==>
  begin
    frame[table[b].page].use := PAGE_RETIRED;
    table[b].page := p;
    frame[p].use := PAGE_USED;
    frame[p].owner := b;
    frame[p].covered := false;
  end;
end;

-- Invalidate after a change, one invalidation at a time
rule "host invalidates"
  !invalQueued & !fence & Changed()
==>
begin
  for p: PageId do
    if frame[p].use = PAGE_RETIRED then
      frame[p].covered := true;
    end;
  end;
  invalQueued := true;
end;

-- Engines
ruleset u: UserId; b: BlockId do
  rule "engine asks"
    !draining & user[u].state = USER_IDLE
  ==>
  begin
    Ask(u, b, false);
  end;
end;

ruleset u: UserId do
  rule "engine issues burst"
    user[u].state = USER_HELD & !user[u].used & user[u].epoch = userEpoch
  ==>
  begin
    CheckFrame(user[u].page, user[u].block);
    assert !(fence & user[u].epoch != epoch & userEpoch = epoch)
      "burst issued with an old-epoch translation after the flip was seen";
    user[u].used := true;
  end;

  rule "last beat returns"
    user[u].state = USER_HELD & user[u].used
  ==>
  begin
    CheckFrame(user[u].page, user[u].block);
    Release(u);
    undefine user[u];
    user[u].state := USER_IDLE;
  end;

  -- Release an unused translation of the old epoch and ask again
  rule "engine drops old translation"
    user[u].state = USER_HELD & !user[u].used & user[u].epoch != userEpoch
  ==>
  begin
    Release(u);
    Ask(u, user[u].block, false);
  end;
end;

invariant "epoch counts match held translations"
  forall e: Epoch do
    count[e] = HeldIn(e)
  end;

invariant "held translations point at live pages"
  forall u: UserId do
    user[u].state = USER_HELD
    -> frame[user[u].page].use != PAGE_FREE
       & frame[user[u].page].owner = user[u].block
  end;

invariant "waiters have a walk"
  (exists u: UserId do user[u].state = USER_WAIT end) -> walk.state != WALK_IDLE;
