const
  IDS: 2;
  WALK_SLOTS: 2;
  PAGES: 1;
  QUEUE_MAX: 2;
  -- reads of one id in flight at once: its metadata read, two walk reads
  -- (a discarded walk and the walk that replaced it) and its tile read
  PER_ID: 4;

type
  EntryId: scalarset(IDS);
  SlotId: scalarset(WALK_SLOTS);
  Page: scalarset(PAGES);
  QueuePos: 0..QUEUE_MAX-1;
  AxiPos: 0..PER_ID-1;
  Count: 0..PER_ID;
  Level: 1..2;

  -- the mapped context translates, the plain one never does and only takes
  -- ids that the mapped context frees
  Context: enum { MAPPED, PLAIN };

  -- ghost age of a translation: superseded once software rewrites an entry
  -- it was read from, forbidden once an invalidation is written after that
  Age: enum { CURRENT, SUPERSEDED, FORBIDDEN };

  MetaState: enum { META_DONE, META_UNSENT, META_OUT, META_WAIT };
  TileState: enum { TILE_UNSENT, TILE_LOOKUP, TILE_WALK, TILE_SLOT, TILE_RELEASED, TILE_OUT, TILE_DONE };
  WalkState: enum { WALK_IDLE, WALK_UNSENT, WALK_OUT };
  ReadKind: enum { META_READ, TILE_READ, WALK_READ };

  Entry: record
    busy: boolean;
    context: Context;
    meta: MetaState;
    tile: TileState;
    page: Page;
    walk: SlotId;
    translated: boolean;
    age: Age;
    beforeWrite: boolean;
  end;

  Walk: record
    state: WalkState;
    level: Level;
    page: Page;
    id: EntryId;
    discarded: boolean;
    ahead: Count;
    firstAge: Age;
    sampleAge: Age;
  end;

  TlbEntry: record
    valid: boolean;
    age: Age;
  end;

  QueueItem: record
    kind: ReadKind;
    id: EntryId;
    slot: SlotId;
  end;

  Queue: record
    count: 0..QUEUE_MAX;
    item: array [QueuePos] of QueueItem;
  end;

  AxiItem: record
    kind: ReadKind;
    slot: SlotId;
  end;

  AxiQueue: record
    count: Count;
    item: array [AxiPos] of AxiItem;
  end;

var
  -- software
  draining: boolean;
  enable: boolean;
  invalActive: boolean;

  -- mshr file
  entry: array [EntryId] of Entry;
  lineBusy: boolean;
  lineOwner: EntryId;

  -- translation unit
  tlb: array [Page] of TlbEntry;
  firstCache: TlbEntry;
  walk: array [SlotId] of Walk;
  outstanding: array [EntryId] of Count;
  drain: array [EntryId] of boolean;

  -- memory port queues and memory
  queue: array [Context] of Queue;
  axi: array [EntryId] of AxiQueue;

-- helpers

function depth(c: Context): 0..QUEUE_MAX;
begin
  if c = MAPPED then return QUEUE_MAX; end;
  return 1;
end;

function older(a: Age; b: Age): Age;
begin
  if a = FORBIDDEN | b = FORBIDDEN then return FORBIDDEN; end;
  if a = SUPERSEDED | b = SUPERSEDED then return SUPERSEDED; end;
  return CURRENT;
end;

procedure supersede(var a: Age);
begin
  if a = CURRENT then a := SUPERSEDED; end;
end;

procedure forbid(var a: Age);
begin
  if a = SUPERSEDED then a := FORBIDDEN; end;
end;

function idHold(i: EntryId): boolean;
begin
  return exists s: SlotId do walk[s].state != WALK_IDLE & walk[s].id = i end;
end;

function slotFree(): boolean;
begin
  return exists s: SlotId do walk[s].state = WALK_IDLE end;
end;

function inFlight(i: EntryId): Count;
var n: Count;
begin
  n := axi[i].count;
  for c: Context do
    for p: QueuePos do
      if p < queue[c].count then
        if queue[c].item[p].id = i then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

function metaReads(i: EntryId): Count;
var n: Count;
begin
  n := 0;
  for c: Context do
    for p: QueuePos do
      if p < queue[c].count then
        if queue[c].item[p].kind = META_READ & queue[c].item[p].id = i then n := n + 1; end;
      end;
    end;
  end;
  for p: AxiPos do
    if p < axi[i].count then
      if axi[i].item[p].kind = META_READ then n := n + 1; end;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return !invalActive
    & (forall i: EntryId do !entry[i].busy end)
    & (forall s: SlotId do walk[s].state = WALK_IDLE end);
end;

procedure clearEntry(i: EntryId);
begin
  undefine entry[i];
  entry[i].busy := false;
end;

procedure clearWalk(s: SlotId);
begin
  undefine walk[s];
  walk[s].state := WALK_IDLE;
end;

procedure clearTlb(var t: TlbEntry);
begin
  undefine t;
  t.valid := false;
end;

procedure clearTranslation(i: EntryId);
begin
  undefine entry[i].walk;
  undefine entry[i].translated;
  undefine entry[i].age;
  undefine entry[i].beforeWrite;
end;

-- the unit counts every read it sends under an id, so a walk read knows how
-- many reads of its id return ahead of it
procedure send(c: Context; k: ReadKind; i: EntryId);
var n: 0..QUEUE_MAX;
begin
  n := queue[c].count;
  if n >= depth(c) then error "read sent to a full memory port queue"; end;
  queue[c].item[n].kind := k;
  queue[c].item[n].id := i;
  undefine queue[c].item[n].slot;
  queue[c].count := n + 1;
  if outstanding[i] = PER_ID then error "more reads of one id than the model holds"; end;
  outstanding[i] := outstanding[i] + 1;
end;

procedure release(i: EntryId; s: SlotId; a: Age);
begin
  if !entry[i].busy | entry[i].tile != TILE_WALK | entry[i].walk != s then
    error "walk answer for an entry that does not wait on it";
  end;
  entry[i].tile := TILE_RELEASED;
  undefine entry[i].walk;
  entry[i].translated := true;
  entry[i].age := a;
  entry[i].beforeWrite := false;
end;

procedure fault(i: EntryId; s: SlotId);
begin
  if !entry[i].busy | entry[i].tile != TILE_WALK | entry[i].walk != s then
    error "walk fault for an entry that does not wait on it";
  end;
  entry[i].tile := TILE_DONE;
  clearTranslation(i);
end;

procedure finishWalk(s: SlotId; good: boolean);
var a: Age;
begin
  if good then
    a := older(walk[s].firstAge, walk[s].sampleAge);
    tlb[walk[s].page].valid := true;
    tlb[walk[s].page].age := a;
    firstCache.valid := true;
    firstCache.age := walk[s].firstAge;
  end;
  for i: EntryId do
    if entry[i].busy & entry[i].tile = TILE_WALK then
      if entry[i].walk = s then
        if good then release(i, s, a); else fault(i, s); end;
      end;
    end;
  end;
  clearWalk(s);
end;

procedure deliver(i: EntryId; k: ReadKind);
begin
  if !entry[i].busy then error "beat for a free entry"; end;
  switch k
  case META_READ:
    if entry[i].meta != META_OUT then error "metadata beat the entry does not expect"; end;
    entry[i].meta := META_DONE;
    if lineBusy & lineOwner = i then
      for j: EntryId do
        if entry[j].busy & entry[j].meta = META_WAIT then entry[j].meta := META_DONE; end;
      end;
      lineBusy := false;
      undefine lineOwner;
    end;
  case TILE_READ:
    if entry[i].tile != TILE_OUT then error "tile beat the entry does not expect"; end;
    entry[i].tile := TILE_DONE;
    clearTranslation(i);
  else
    error "walk beat passed to the mshr file";
  end;
end;

-- page table rewrites
procedure supersedeFirst();
begin
  if firstCache.valid then supersede(firstCache.age); end;
  for p: Page do
    if tlb[p].valid then supersede(tlb[p].age); end;
  end;
  for s: SlotId do
    if walk[s].state != WALK_IDLE then
      if !isundefined(walk[s].firstAge) then supersede(walk[s].firstAge); end;
      if !isundefined(walk[s].sampleAge) then supersede(walk[s].sampleAge); end;
    end;
  end;
  for i: EntryId do
    if entry[i].busy & entry[i].tile = TILE_RELEASED then
      if entry[i].translated then supersede(entry[i].age); end;
    end;
  end;
end;

procedure supersedePage(p: Page);
begin
  if tlb[p].valid then supersede(tlb[p].age); end;
  for s: SlotId do
    if walk[s].state != WALK_IDLE & walk[s].page = p & walk[s].level = 2 then
      if !isundefined(walk[s].sampleAge) then supersede(walk[s].sampleAge); end;
    end;
  end;
  for i: EntryId do
    if entry[i].busy & entry[i].tile = TILE_RELEASED & entry[i].page = p then
      if entry[i].translated then supersede(entry[i].age); end;
    end;
  end;
end;

-- the ghost marks what the pulse outlaws before the unit drops it
procedure invalidate();
begin
  if invalActive then error "second invalidation before b"; end;
  invalActive := true;

  if firstCache.valid then forbid(firstCache.age); end;
  for p: Page do
    if tlb[p].valid then forbid(tlb[p].age); end;
  end;
  for s: SlotId do
    if walk[s].state != WALK_IDLE then
      if !isundefined(walk[s].firstAge) then forbid(walk[s].firstAge); end;
      if !isundefined(walk[s].sampleAge) then forbid(walk[s].sampleAge); end;
    end;
  end;
  for i: EntryId do
    if entry[i].busy & (entry[i].tile = TILE_RELEASED | entry[i].tile = TILE_OUT) then
      if entry[i].translated then
        forbid(entry[i].age);
        entry[i].beforeWrite := true;
      end;
    end;
  end;

  clearTlb(firstCache);
  for p: Page do clearTlb(tlb[p]); end;
  for s: SlotId do
    if walk[s].state != WALK_IDLE then walk[s].discarded := true; end;
  end;
  for i: EntryId do
    drain[i] := entry[i].busy & entry[i].tile = TILE_OUT & entry[i].translated;
    if entry[i].busy then
      switch entry[i].tile
      case TILE_WALK, TILE_SLOT, TILE_RELEASED:
        entry[i].tile := TILE_LOOKUP;
        clearTranslation(i);
      else
      end;
    end;
  end;
end;

startstate "reset"
begin
  draining := false;
  enable := true;
  invalActive := false;

  for i: EntryId do clearEntry(i); end;
  lineBusy := false;
  undefine lineOwner;

  for p: Page do clearTlb(tlb[p]); end;
  clearTlb(firstCache);
  for s: SlotId do clearWalk(s); end;
  for i: EntryId do
    outstanding[i] := 0;
    drain[i] := false;
  end;

  for c: Context do
    undefine queue[c];
    queue[c].count := 0;
  end;
  for i: EntryId do
    undefine axi[i];
    axi[i].count := 0;
  end;
end;

-- software

-- a page table entry is rewritten only while no invalidation is in progress,
-- and the invalidation that covers it is written afterwards
rule "rewrite level-1 entry"
  !draining & !invalActive
==>
begin
  supersedeFirst();
end;

ruleset p: Page do
  rule "rewrite level-2 entry"
    !draining & !invalActive
  ==>
  begin
    supersedePage(p);
  end;
end;

-- a table base write moves the context to another table, which is a rewrite
-- of every entry in the clock of the pulse
rule "write table base"
  !draining & !invalActive
==>
begin
  supersedeFirst();
  invalidate();
end;

ruleset v: boolean do
  rule "write enable"
    !draining & !invalActive
  ==>
  begin
    enable := v;
    invalidate();
  end;
end;

rule "write invalidation"
  !draining & !invalActive
==>
begin
  invalidate();
end;

-- b follows once every tile read translated before the pulse has returned
rule "invalidation done"
  invalActive & forall i: EntryId do !drain[i] end
==>
begin
  for i: EntryId do
    if entry[i].busy & (entry[i].tile = TILE_RELEASED | entry[i].tile = TILE_OUT) then
      if entry[i].translated & entry[i].beforeWrite then
        error "read translated before the write still outstanding at b";
      end;
    end;
  end;
  invalActive := false;
end;

-- mshr file

ruleset i: EntryId; m: MetaState; p: Page do
  rule "allocate mapped entry"
    !draining & !entry[i].busy & !idHold(i) & m != META_OUT
    & (m != META_UNSENT | !lineBusy) & (m != META_WAIT | lineBusy)
  ==>
  begin
    entry[i].busy := true;
    entry[i].context := MAPPED;
    entry[i].meta := m;
    entry[i].tile := TILE_UNSENT;
    entry[i].page := p;
    if m = META_UNSENT then
      lineBusy := true;
      lineOwner := i;
    end;
  end;
end;

ruleset i: EntryId do
  rule "allocate plain entry"
    !draining & !entry[i].busy & !idHold(i)
    & !(exists j: EntryId do entry[j].busy & entry[j].context = PLAIN end)
  ==>
  begin
    entry[i].busy := true;
    entry[i].context := PLAIN;
    entry[i].meta := META_DONE;
    entry[i].tile := TILE_UNSENT;
  end;

  rule "send metadata read"
    entry[i].busy & entry[i].meta = META_UNSENT
    & queue[entry[i].context].count < depth(entry[i].context)
  ==>
  begin
    send(entry[i].context, META_READ, i);
    entry[i].meta := META_OUT;
  end;

  -- the tile read follows the metadata read of its entry
  rule "hand over tile read"
    entry[i].busy & entry[i].tile = TILE_UNSENT & entry[i].meta != META_UNSENT
    & (entry[i].context = MAPPED & enable
       | queue[entry[i].context].count < depth(entry[i].context))
  ==>
  begin
    if entry[i].context = MAPPED & enable then
      entry[i].tile := TILE_LOOKUP;
    else
      send(entry[i].context, TILE_READ, i);
      entry[i].tile := TILE_OUT;
      entry[i].translated := false;
    end;
  end;

  rule "free entry"
    entry[i].busy & entry[i].meta = META_DONE & entry[i].tile = TILE_DONE & !idHold(i)
  ==>
  begin
    clearEntry(i);
  end;

  -- translation unit

  rule "lookup"
    entry[i].busy & entry[i].tile = TILE_LOOKUP
  ==>
  var p: Page;
  var started: boolean;
  begin
    p := entry[i].page;
    if !enable then
      entry[i].tile := TILE_RELEASED;
      entry[i].translated := false;
    elsif tlb[p].valid then
      entry[i].tile := TILE_RELEASED;
      entry[i].translated := true;
      entry[i].age := tlb[p].age;
      entry[i].beforeWrite := false;
    elsif exists s: SlotId do
            walk[s].state != WALK_IDLE & !walk[s].discarded & walk[s].page = p
          end then
      for s: SlotId do
        if walk[s].state != WALK_IDLE & !walk[s].discarded & walk[s].page = p then
          entry[i].tile := TILE_WALK;
          entry[i].walk := s;
        end;
      end;
    elsif slotFree() then
      started := false;
      for s: SlotId do
        if !started & walk[s].state = WALK_IDLE then
          started := true;
          walk[s].state := WALK_UNSENT;
          walk[s].page := p;
          walk[s].id := i;
          walk[s].discarded := false;
          if firstCache.valid then
            walk[s].level := 2;
            walk[s].firstAge := firstCache.age;
          else
            walk[s].level := 1;
          end;
          entry[i].tile := TILE_WALK;
          entry[i].walk := s;
        end;
      end;
    else
      entry[i].tile := TILE_SLOT;
    end;
  end;

  rule "walk slot frees"
    entry[i].busy & entry[i].tile = TILE_SLOT & slotFree()
  ==>
  begin
    entry[i].tile := TILE_LOOKUP;
  end;

  rule "send tile read"
    entry[i].busy & entry[i].tile = TILE_RELEASED & queue[MAPPED].count < depth(MAPPED)
  ==>
  begin
    if entry[i].translated & entry[i].age = FORBIDDEN then
      error "read sent after the write with a translation the write removed";
    end;
    send(MAPPED, TILE_READ, i);
    entry[i].tile := TILE_OUT;
  end;
end;

-- a walk read is sent even when its walk was discarded before it left
ruleset s: SlotId do
  rule "send walk read"
    walk[s].state = WALK_UNSENT & queue[MAPPED].count < depth(MAPPED)
  ==>
  begin
    walk[s].ahead := outstanding[walk[s].id];
    send(MAPPED, WALK_READ, walk[s].id);
    queue[MAPPED].item[queue[MAPPED].count - 1].slot := s;
    walk[s].state := WALK_OUT;
  end;
end;

-- memory port and memory

-- a walk read takes the age of its entry when it leaves the port, and its
-- valid bit is chosen when it returns
ruleset c: Context do
  rule "memory port issues read"
    queue[c].count > 0
  ==>
  var head: QueueItem;
  var i: EntryId;
  var n: Count;
  begin
    head := queue[c].item[0];
    for p: QueuePos do
      if p < QUEUE_MAX - 1 then queue[c].item[p] := queue[c].item[p + 1]; end;
    end;
    undefine queue[c].item[QUEUE_MAX - 1];
    queue[c].count := queue[c].count - 1;

    i := head.id;
    n := axi[i].count;
    if n = PER_ID then error "more reads of one id than the model holds"; end;
    axi[i].item[n].kind := head.kind;
    if head.kind = WALK_READ then
      axi[i].item[n].slot := head.slot;
      walk[head.slot].sampleAge := CURRENT;
    else
      undefine axi[i].item[n].slot;
    end;
    axi[i].count := n + 1;
  end;
end;

-- reads of one id return in order. the unit takes the beat as a walk beat
-- when a walk read of the id has no read ahead of it
ruleset i: EntryId; entryValid: boolean do
  rule "memory returns read"
    axi[i].count > 0 & (entryValid | axi[i].item[0].kind = WALK_READ)
  ==>
  var head: AxiItem;
  var taken: boolean;
  var slot: SlotId;
  begin
    head := axi[i].item[0];
    for p: AxiPos do
      if p < PER_ID - 1 then axi[i].item[p] := axi[i].item[p + 1]; end;
    end;
    undefine axi[i].item[PER_ID - 1];
    axi[i].count := axi[i].count - 1;

    taken := false;
    for s: SlotId do
      if walk[s].state = WALK_OUT & walk[s].id = i & walk[s].ahead = 0 then
        if taken then error "two walk reads of one id at the head"; end;
        taken := true;
        slot := s;
      end;
    end;
    for s: SlotId do
      if walk[s].state = WALK_OUT & walk[s].id = i & walk[s].ahead > 0 then
        walk[s].ahead := walk[s].ahead - 1;
      end;
    end;
    outstanding[i] := outstanding[i] - 1;
    if outstanding[i] = 0 then drain[i] := false; end;

    if taken then
      if head.kind != WALK_READ then error "beat of another read taken as a walk answer"; end;
      if head.slot != slot then error "beat of another walk taken as a walk answer"; end;
      if walk[slot].discarded then
        clearWalk(slot);
      elsif !entryValid then
        finishWalk(slot, false);
      elsif walk[slot].level = 1 then
        walk[slot].level := 2;
        walk[slot].state := WALK_UNSENT;
        walk[slot].firstAge := walk[slot].sampleAge;
        undefine walk[slot].ahead;
        undefine walk[slot].sampleAge;
      else
        finishWalk(slot, true);
      end;
    else
      deliver(i, head.kind);
    end;
  end;
end;

-- draining

rule "start draining"
  !draining
==>
begin
  draining := true;
end;

rule "finish draining"
  draining & quiet()
==>
begin
  draining := false;
end;

-- checks

invariant "a walk keeps the id of the entry that started it"
  forall s: SlotId do
    walk[s].state != WALK_IDLE -> entry[walk[s].id].busy & entry[walk[s].id].context = MAPPED
  end;

invariant "every waiting entry names a live walk of its page"
  forall i: EntryId do
    (entry[i].busy & entry[i].tile = TILE_WALK)
    -> walk[entry[i].walk].state != WALK_IDLE & !walk[entry[i].walk].discarded
       & walk[entry[i].walk].page = entry[i].page
  end;

invariant "every read is counted under its id"
  forall i: EntryId do outstanding[i] = inFlight(i) end;

invariant "every metadata read in flight is delivered"
  forall i: EntryId do
    metaReads(i) = ((entry[i].busy & entry[i].meta = META_OUT) ? 1 : 0)
  end;

invariant "every entry waiting on a metadata line has a live reader"
  forall i: EntryId do
    (entry[i].busy & entry[i].meta = META_WAIT)
    -> lineBusy & entry[lineOwner].busy
       & (entry[lineOwner].meta = META_UNSENT | entry[lineOwner].meta = META_OUT)
  end;

liveness "every entry frees" quiet();

-- cases the run must reach

cover "an invalidation waits for a translated read"
  invalActive & exists i: EntryId do drain[i] end;

cover "two walk reads of one id in flight"
  exists a: SlotId do exists b: SlotId do
    a != b & walk[a].state = WALK_OUT & walk[b].state = WALK_OUT & walk[a].id = walk[b].id
  end end;

cover "an entry waits for a walk slot"
  exists i: EntryId do entry[i].busy & entry[i].tile = TILE_SLOT end;

cover "a faulted entry still reads the metadata line of a waiting entry"
  exists i: EntryId do
    entry[i].busy & entry[i].meta = META_WAIT & entry[lineOwner].tile = TILE_DONE
    & entry[lineOwner].meta = META_OUT
  end;

cover "a plain read and a walk read in flight together"
  (exists i: EntryId do entry[i].busy & entry[i].context = PLAIN & entry[i].tile = TILE_OUT end)
  & (exists s: SlotId do walk[s].state = WALK_OUT end);

cover "translation off with a translated read in flight"
  !enable & exists i: EntryId do
    entry[i].busy & entry[i].tile = TILE_OUT & entry[i].translated
  end;
