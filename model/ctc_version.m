const
  -- three values are the fewest at which one version write is held while
  -- another, with an older version still resident, is not
  VERSIONS: 3;
  QUADS: 2;
  L1_WAYS: 2;
  L2_WAYS: 2;
  ENTRIES: 2;
  SWEEP_STEPS: 2;
  -- a descriptor is named by the number of commits applied in the table since
  -- it was current there, and every count from OLDER on is one value
  OLDER: 2;

type
  Version: 0..VERSIONS-1;
  Age: 0..OLDER;
  QuadIndex: 0..QUADS-1;
  L1Way: scalarset(L1_WAYS);
  L2Way: scalarset(L2_WAYS);
  EntryIndex: scalarset(ENTRIES);
  SweepStep: 0..SWEEP_STEPS-1;
  References: 0..QUADS;

  -- expected is a ghost, the descriptor current at acceptance
  Quad: record
    valid: boolean;
    taken: boolean;
    tagged: boolean;
    outdated: boolean;
    expected: Age;
    version: Version;
    way: L1Way;
  end;

  -- the miss id of a line is its way
  L1Line: record
    tagValid: boolean;
    version: Version;
    pending: boolean;
    fresh: boolean;
    references: References;
  end;

  MissMessage: record
    valid: boolean;
    outdated: boolean;
    version: Version;
  end;

  L2Line: record
    valid: boolean;
    version: Version;
    fresh: boolean;
  end;

  Entry: record
    valid: boolean;
    version: Version;
    outdated: boolean;
    arrived: boolean;
    fresh: boolean;
    installed: boolean;
    target: array [L1Way] of boolean;
  end;

var
  -- software and descriptor table
  draining: boolean;
  rewritten: boolean;
  commitActive: boolean;
  commitApplied: boolean;
  commitVersion: Version;
  previousVersion: Version;
  heldMiss: array [L1Way] of boolean;
  deliverSlice: boolean;

  -- l1 descriptor cache and the stream from the table
  cacheValid: boolean;
  cacheAge: Age;
  refillActive: boolean;
  refillBehind: boolean;
  refillAge: Age;

  -- l1
  rob: array [QuadIndex] of Quad;
  l1: array [L1Way] of L1Line;
  miss: array [L1Way] of MissMessage;

  -- slice
  shadow: Version;
  l2: array [L2Way] of L2Line;
  mshr: array [EntryIndex] of Entry;

  -- scrubber
  scrubUsed: boolean;
  scrubCurrent: Version;
  scrubOldest: Version;
  scrubSnapshot: Version;
  sweepStep: SweepStep;

-- helpers

function inInterval(v: Version; low: Version; high: Version): boolean;
begin
  return (v + VERSIONS - low) % VERSIONS <= (high + VERSIONS - low) % VERSIONS;
end;

function aliasing(n: Version): boolean;
begin
  return scrubUsed & n != scrubCurrent & inInterval(n, scrubOldest, scrubCurrent);
end;

function older(a: Age): Age;
begin
  if a = OLDER then return OLDER; end;
  return a + 1;
end;

function quadCount(): References;
var n: References;
begin
  n := 0;
  for q: QuadIndex do
    if rob[q].valid then n := n + 1; end;
  end;
  return n;
end;

function nextToTake(q: QuadIndex): boolean;
begin
  if !rob[q].valid | rob[q].taken then return false; end;
  for p: QuadIndex do
    if p < q & rob[p].valid & !rob[p].taken then return false; end;
  end;
  return true;
end;

function nextToTag(q: QuadIndex): boolean;
begin
  if !rob[q].valid | !rob[q].taken | rob[q].tagged then return false; end;
  for p: QuadIndex do
    if p < q & !rob[p].tagged then return false; end;
  end;
  return true;
end;

function l1Hit(q: QuadIndex): boolean;
begin
  return exists w: L1Way do l1[w].tagValid & l1[w].version = rob[q].version end;
end;

function l2Hit(m: L1Way): boolean;
begin
  return exists v: L2Way do l2[v].valid & l2[v].version = miss[m].version end;
end;

function camMatch(m: L1Way): boolean;
begin
  return exists e: EntryIndex do
    mshr[e].valid & !mshr[e].outdated & mshr[e].version = miss[m].version
  end;
end;

function freeEntry(): boolean;
begin
  return exists e: EntryIndex do !mshr[e].valid end;
end;

function owners(m: L1Way): References;
var n: References;
begin
  n := 0;
  if miss[m].valid then n := n + 1; end;
  for e: EntryIndex do
    if mshr[e].valid & mshr[e].target[m] then n := n + 1; end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return !commitActive & quadCount() = 0
    & (forall e: EntryIndex do !mshr[e].valid end)
    & (forall m: L1Way do !miss[m].valid end);
end;

function shifted(x: Version; d: Version): Version;
begin
  return (x + VERSIONS - d) % VERSIONS;
end;

-- versions are kept relative to the table's current version, which is 0
procedure rebase(d: Version);
begin
  commitVersion := shifted(commitVersion, d);
  shadow := shifted(shadow, d);
  scrubCurrent := shifted(scrubCurrent, d);
  scrubOldest := shifted(scrubOldest, d);
  scrubSnapshot := shifted(scrubSnapshot, d);
  for q: QuadIndex do
    if rob[q].valid & rob[q].taken & !rob[q].tagged then
      rob[q].version := shifted(rob[q].version, d);
    end;
  end;
  for w: L1Way do
    if l1[w].tagValid then l1[w].version := shifted(l1[w].version, d); end;
    if miss[w].valid & !miss[w].outdated then
      miss[w].version := shifted(miss[w].version, d);
    end;
  end;
  for v: L2Way do
    if l2[v].valid then l2[v].version := shifted(l2[v].version, d); end;
  end;
  for e: EntryIndex do
    if mshr[e].valid & !mshr[e].outdated then
      mshr[e].version := shifted(mshr[e].version, d);
    end;
  end;
end;

-- every descriptor held outside the table is one commit older
procedure ageDescriptors();
begin
  if cacheValid then cacheAge := older(cacheAge); end;
  if refillActive then refillAge := older(refillAge); end;
  for q: QuadIndex do
    if rob[q].valid & !rob[q].taken then rob[q].expected := older(rob[q].expected); end;
  end;
end;

procedure clearQuad(q: QuadIndex);
begin
  undefine rob[q];
  rob[q].valid := false;
end;

-- a quad that has its descriptor needs no ghost
procedure takeDescriptor(q: QuadIndex; a: Age);
begin
  if a != rob[q].expected | a = OLDER then
    error "quad took a descriptor other than the one current at its acceptance";
  end;
  rob[q].taken := true;
  rob[q].outdated := false;
  if a = 0 then rob[q].version := 0; else rob[q].version := previousVersion; end;
  undefine rob[q].expected;
end;

procedure tidyL1(w: L1Way);
begin
  if !l1[w].tagValid then undefine l1[w].version; end;
  if !l1[w].tagValid & !l1[w].pending & l1[w].references = 0 then
    undefine l1[w].fresh;
  end;
end;

-- a tagged quad needs only its way
procedure tagQuad(q: QuadIndex; w: L1Way);
begin
  rob[q].way := w;
  rob[q].tagged := true;
  undefine rob[q].version;
  undefine rob[q].outdated;
end;

procedure clearL2(v: L2Way);
begin
  undefine l2[v];
  l2[v].valid := false;
end;

procedure clearMiss(m: L1Way);
begin
  undefine miss[m];
  miss[m].valid := false;
end;

procedure tryFree(e: EntryIndex);
begin
  if mshr[e].arrived & mshr[e].installed
     & forall m: L1Way do !mshr[e].target[m] end then
    undefine mshr[e];
    mshr[e].valid := false;
  end;
end;

-- an outdated entry serves its own targets and never installs, so its
-- version is no longer needed
procedure markOutdated(e: EntryIndex);
begin
  mshr[e].outdated := true;
  undefine mshr[e].version;
  mshr[e].installed := true;
  tryFree(e);
end;

-- a fill that finds no pending sector is an error
procedure fillL1(m: L1Way; fresh: boolean);
begin
  if !l1[m].pending then error "fill for a miss that is not pending"; end;
  l1[m].pending := false;
  heldMiss[m] := false;
  l1[m].fresh := fresh;
end;

startstate "reset"
begin
  draining := false;
  rewritten := false;
  commitActive := false;
  commitApplied := false;
  undefine commitVersion;
  undefine previousVersion;
  for w: L1Way do heldMiss[w] := false; end;
  deliverSlice := false;

  cacheValid := false;
  undefine cacheAge;
  refillActive := false;
  undefine refillBehind;
  undefine refillAge;

  for q: QuadIndex do clearQuad(q); end;
  for w: L1Way do
    undefine l1[w];
    l1[w].tagValid := false;
    l1[w].pending := false;
    l1[w].references := 0;
    clearMiss(w);
  end;

  shadow := 0;
  for v: L2Way do clearL2(v); end;
  for e: EntryIndex do
    undefine mshr[e];
    mshr[e].valid := false;
  end;

  scrubUsed := false;
  scrubCurrent := 0;
  scrubOldest := 0;
  scrubSnapshot := 0;
  sweepStep := 0;
end;

-- software

-- while draining, no new work starts and the scrubber runs only for a held
-- write, so traffic that cannot drain leaves no rule to fire. draining starts
-- only at the walk, which halves the states it adds
rule "start draining"
  !draining & sweepStep = 0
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

-- memory of the surface changes only with no request of the slot outstanding,
-- and the version write follows before the surface is read again
procedure rewriteSurface();
begin
  for w: L1Way do
    if !isundefined(l1[w].fresh) then l1[w].fresh := false; end;
  end;
  for v: L2Way do
    if l2[v].valid then l2[v].fresh := false; end;
  end;
  for e: EntryIndex do
    if mshr[e].valid & mshr[e].arrived then mshr[e].fresh := false; end;
  end;
  rewritten := true;
end;

ruleset n: Version; rewrite: boolean do
  rule "write version"
    !draining & !commitActive & n != 0 & (!rewrite | quadCount() = 0)
  ==>
  begin
    if rewrite then rewriteSurface(); end;
    commitActive := true;
    commitApplied := false;
    commitVersion := n;
    -- an aliasing write also waits for the misses outstanding when it is held
    if aliasing(n) then
      for w: L1Way do heldMiss[w] := l1[w].pending; end;
    end;
  end;
end;

-- descriptor table

-- the broadcast enters the stream to the l1 here, behind any refill answer
-- already in it, and the l1 applies it only at b
rule "apply version write"
  commitActive & !commitApplied
  & !aliasing(commitVersion) & forall w: L1Way do !heldMiss[w] end
==>
begin
  previousVersion := shifted(0, commitVersion);
  rebase(commitVersion);
  ageDescriptors();
  commitApplied := true;
  deliverSlice := true;
end;

rule "broadcast to slice"
  commitApplied & deliverSlice
==>
begin
  if shadow != commitVersion then
    for e: EntryIndex do
      if mshr[e].valid then markOutdated(e); end;
    end;
    shadow := commitVersion;
  end;
  deliverSlice := false;
end;

-- b: the l1 applies the broadcast and the scrubber takes the version in the
-- same clock. a quad accepted before b that has no descriptor yet takes the
-- old one from the broadcast, and every quad not yet tagged is outdated. before
-- the first commit no line of the slot can be resident, so the interval starts
-- at the committed version
rule "commit at b"
  commitApplied & !deliverSlice & !(refillActive & !refillBehind)
==>
begin
  if cacheValid then cacheAge := 0; end;
  for q: QuadIndex do
    if rob[q].valid & !rob[q].tagged then
      if !rob[q].taken then takeDescriptor(q, 1); end;
      rob[q].outdated := true;
    end;
  end;
  if refillActive then refillBehind := false; end;

  if !scrubUsed then
    scrubOldest := commitVersion;
    scrubSnapshot := commitVersion;
    scrubUsed := true;
  end;
  scrubCurrent := commitVersion;
  commitActive := false;
  commitApplied := false;
  undefine commitVersion;
  undefine previousVersion;
  rewritten := false;
end;

-- l1 descriptor cache

-- only a refill that a commit can overtake matters, so the descriptor is
-- evicted only while a version write is in progress
rule "evict descriptor"
  !draining & cacheValid & commitActive
==>
begin
  cacheValid := false;
  undefine cacheAge;
end;

rule "refill answer arrives"
  refillActive & !refillBehind
==>
begin
  if cacheValid then error "refill answer for a cached descriptor"; end;
  cacheValid := true;
  cacheAge := refillAge;
  refillActive := false;
  undefine refillBehind;
  undefine refillAge;
end;

-- l1 front end, tag stage and reorder queue

-- software samples the slot only once its first commit has been answered, and
-- a disabled slot is left out
rule "accept quad"
  !draining & scrubUsed & !rewritten & quadCount() < QUADS
==>
var q: QuadIndex;
begin
  q := quadCount();
  rob[q].valid := true;
  rob[q].taken := false;
  rob[q].tagged := false;
  if commitApplied then rob[q].expected := 1; else rob[q].expected := 0; end;
end;

-- the quad waits in the input stage while its refill is in flight. the table
-- is read when the request is sent
ruleset q: QuadIndex do
  rule "descriptor lookup"
    nextToTake(q) & (cacheValid | !refillActive)
  ==>
  begin
    if cacheValid then
      takeDescriptor(q, cacheAge);
    else
      refillActive := true;
      refillBehind := commitApplied;
      refillAge := 0;
    end;
  end;
end;

ruleset q: QuadIndex; w: L1Way do
  rule "l1 hit"
    nextToTag(q) & !rob[q].outdated & l1[w].tagValid & l1[w].version = rob[q].version
  ==>
  begin
    l1[w].references := l1[w].references + 1;
    tagQuad(q, w);
  end;

  -- an outdated quad never hits and allocates a private line with its tag
  -- invalid
  rule "l1 miss"
    nextToTag(q) & (rob[q].outdated | !l1Hit(q)) & l1[w].references = 0 & !l1[w].pending
  ==>
  begin
    if miss[w].valid then error "miss id still in use"; end;
    l1[w].tagValid := !rob[q].outdated;
    l1[w].version := rob[q].version;
    l1[w].pending := true;
    undefine l1[w].fresh;
    l1[w].references := 1;
    tidyL1(w);
    miss[w].valid := true;
    miss[w].outdated := rob[q].outdated;
    if rob[q].outdated then
      undefine miss[w].version;
    else
      miss[w].version := rob[q].version;
    end;
    tagQuad(q, w);
  end;
end;

rule "retire quad"
  rob[0].valid & rob[0].tagged & !l1[rob[0].way].pending
==>
var w: L1Way;
begin
  w := rob[0].way;
  if !l1[w].fresh then error "data of an earlier generation"; end;
  l1[w].references := l1[w].references - 1;
  tidyL1(w);
  for q: QuadIndex do
    if q < QUADS-1 then rob[q] := rob[q+1]; end;
  end;
  clearQuad(QUADS-1);
end;

-- slice

-- an outdated request neither hits nor merges, and its entry installs nothing
ruleset m: L1Way do
  rule "slice lookup"
    miss[m].valid
    & (freeEntry() | (!miss[m].outdated & (l2Hit(m) | camMatch(m))))
  ==>
  var done: boolean;
  begin
    done := miss[m].outdated;
    for v: L2Way do
      if !done & l2[v].valid & l2[v].version = miss[m].version then
        done := true;
        fillL1(m, l2[v].fresh);
      end;
    end;
    for e: EntryIndex do
      if !done & mshr[e].valid & !mshr[e].outdated & mshr[e].version = miss[m].version then
        done := true;
        mshr[e].target[m] := true;
      end;
    end;
    if miss[m].outdated then done := false; end;
    for e: EntryIndex do
      if !done & !mshr[e].valid then
        done := true;
        mshr[e].valid := true;
        mshr[e].outdated := false;
        mshr[e].arrived := false;
        mshr[e].installed := false;
        for t: L1Way do mshr[e].target[t] := (t = m); end;
        if miss[m].outdated then
          markOutdated(e);
        else
          mshr[e].version := miss[m].version;
          if miss[m].version != shadow then markOutdated(e); end;
        end;
      end;
    end;
    clearMiss(m);
  end;
end;

ruleset e: EntryIndex do
  rule "memory returns line"
    mshr[e].valid & !mshr[e].arrived
  ==>
  begin
    mshr[e].arrived := true;
    mshr[e].fresh := true;
    tryFree(e);
  end;

  ruleset m: L1Way do
    rule "serve target"
      mshr[e].valid & mshr[e].arrived & mshr[e].target[m]
    ==>
    begin
      fillL1(m, mshr[e].fresh);
      mshr[e].target[m] := false;
      tryFree(e);
    end;
  end;

  -- the victim is an invalid way if there is one
  ruleset v: L2Way do
    rule "install line"
      mshr[e].valid & mshr[e].arrived & !mshr[e].installed
      & (!l2[v].valid | forall u: L2Way do l2[u].valid end)
    ==>
    begin
      if !mshr[e].outdated & mshr[e].version = shadow
         & !(exists u: L2Way do l2[u].valid & l2[u].version = mshr[e].version end) then
        l2[v].valid := true;
        l2[v].version := mshr[e].version;
        l2[v].fresh := mshr[e].fresh;
      end;
      mshr[e].installed := true;
      tryFree(e);
    end;
  end;
end;

-- scrubber walk and sweep

rule "scrubber step"
  !draining | (commitActive & !commitApplied & aliasing(commitVersion))
==>
begin
  if sweepStep = 0 then
    scrubOldest := scrubSnapshot;
    scrubSnapshot := scrubCurrent;
  else
    for w: L1Way do
      if l1[w].tagValid & l1[w].version != scrubCurrent then
        l1[w].tagValid := false;
        tidyL1(w);
      end;
    end;
    for v: L2Way do
      if l2[v].valid & l2[v].version != shadow then clearL2(v); end;
    end;
  end;
  sweepStep := (sweepStep + 1) % SWEEP_STEPS;
end;

-- checks

invariant "one l1 line per tag"
  forall a: L1Way do forall b: L1Way do
    (a != b & l1[a].tagValid & l1[b].tagValid) -> l1[a].version != l1[b].version
  end end;

invariant "one l2 line per tag"
  forall a: L2Way do forall b: L2Way do
    (a != b & l2[a].valid & l2[b].valid) -> l2[a].version != l2[b].version
  end end;

invariant "every pending miss has one owner"
  forall m: L1Way do owners(m) = (l1[m].pending ? 1 : 0) end;

invariant "resident versions lie between oldest and current"
  !commitActive ->
    (forall w: L1Way do
       l1[w].tagValid -> scrubUsed & inInterval(l1[w].version, scrubOldest, scrubCurrent) end
     & forall v: L2Way do
       l2[v].valid -> scrubUsed & inInterval(l2[v].version, scrubOldest, scrubCurrent) end);
