const
  WAYS: 2;
  ENTRIES: 2;
  REQUESTS: 3;
  LINES: 2;

type
  Way: scalarset(WAYS);
  EntryIndex: scalarset(ENTRIES);
  RequestId: scalarset(REQUESTS);
  LineIndex: 0..LINES-1;
  Version: 0..1;
  Stage: enum { COMPARE, WRITE };

  TagEntry: record
    valid: boolean;
    stale: boolean;
    line: LineIndex;
    version: Version;
  end;

  Row: array [Way] of TagEntry;

  OpKind: enum { NONE, LOOKUP, INSTALL, SWEEP };

  Op: record
    kind: OpKind;
    request: RequestId;
    entry: EntryIndex;
    line: LineIndex;
    way: Way;
    view: Row;
    match: boolean;
    matchEntry: EntryIndex;
  end;

  InstallState: enum { INSTALL_WAITING, INSTALL_ISSUED, INSTALL_DONE };

  Entry: record
    valid: boolean;
    version: Version;
    outdated: boolean;
    arrived: boolean;
    install: array [LineIndex] of InstallState;
    target: array [RequestId] of boolean;
  end;

  RequestState: enum { REQUEST_IDLE, REQUEST_PIPE, REQUEST_RETRY, REQUEST_ENTRY };

  Request: record
    state: RequestState;
    line: LineIndex;
    version: Version;
  end;

var
  tags: Row;
  pipe: array [Stage] of Op;
  mshr: array [EntryIndex] of Entry;
  requests: array [RequestId] of Request;
  blocked: boolean;
  draining: boolean;

-- helpers

procedure clearOp(var op: Op);
begin
  undefine op;
  op.kind := NONE;
end;

procedure clearEntry(e: EntryIndex);
begin
  undefine mshr[e];
  mshr[e].valid := false;
end;

procedure answer(r: RequestId);
begin
  undefine requests[r];
  requests[r].state := REQUEST_IDLE;
end;

-- data is not checked, so a request that waits on an entry keeps no key
procedure waitForEntry(r: RequestId);
begin
  undefine requests[r];
  requests[r].state := REQUEST_ENTRY;
end;

function freeEntry(): boolean;
begin
  return exists e: EntryIndex do !mshr[e].valid end;
end;

function sameTag(t: TagEntry; line: LineIndex; version: Version): boolean;
begin
  return t.valid & t.line = line & t.version = version;
end;

-- an entry stays visible until its installs have reached the write stage,
-- and it is held while a lookup that matched it has yet to merge
procedure tryFree(e: EntryIndex);
begin
  if mshr[e].valid & mshr[e].arrived
     & (forall l: LineIndex do mshr[e].install[l] = INSTALL_DONE end)
     & (forall r: RequestId do !mshr[e].target[r] end)
     & !(exists s: Stage do
           pipe[s].kind = LOOKUP & pipe[s].match & pipe[s].matchEntry = e
         end) then
    clearEntry(e);
  end;
end;

procedure tryFreeAll();
begin
  for e: EntryIndex do tryFree(e); end;
end;

-- the version shadow is kept as 0, so a broadcast flips every stored version
procedure broadcast();
begin
  for w: Way do
    if tags[w].valid then tags[w].version := 1 - tags[w].version; end;
  end;
  for s: Stage do
    if pipe[s].kind != NONE then
      for w: Way do
        if pipe[s].view[w].valid then
          pipe[s].view[w].version := 1 - pipe[s].view[w].version;
        end;
      end;
    end;
  end;
  for r: RequestId do
    if requests[r].state = REQUEST_PIPE | requests[r].state = REQUEST_RETRY then
      requests[r].version := 1 - requests[r].version;
    end;
  end;
  for e: EntryIndex do
    if mshr[e].valid then
      mshr[e].version := 1 - mshr[e].version;
      mshr[e].outdated := true;
      for l: LineIndex do
        if mshr[e].install[l] = INSTALL_WAITING then mshr[e].install[l] := INSTALL_DONE; end;
      end;
    end;
  end;
  tryFreeAll();
end;

function camSearch(r: RequestId): boolean;
begin
  return exists e: EntryIndex do
    mshr[e].valid & !mshr[e].outdated & mshr[e].version = requests[r].version
  end;
end;

-- write stage

procedure lookupWrite(var op: Op; var written: boolean);
var r: RequestId;
var hit: boolean;
var done: boolean;
begin
  r := op.request;
  hit := false;
  for w: Way do
    if sameTag(op.view[w], requests[r].line, requests[r].version) then
      hit := true;
      if !sameTag(tags[w], requests[r].line, requests[r].version) then
        error "lookup hits a line being replaced";
      end;
    end;
  end;

  -- a hit updates the replacement state and a miss may mark a line stale,
  -- and either writes the whole state word of the set
  written := hit;
  for w: Way do
    if op.view[w].valid & op.view[w].line = requests[r].line
       & op.view[w].version != requests[r].version & !op.view[w].stale then
      op.view[w].stale := true;
      written := true;
    end;
  end;
  if written then tags := op.view; end;

  if hit then
    answer(r);
  elsif op.match then
    if !mshr[op.matchEntry].valid then error "merge into a free entry"; end;
    if mshr[op.matchEntry].version != requests[r].version then
      error "merge into an entry of another key";
    end;
    mshr[op.matchEntry].target[r] := true;
    waitForEntry(r);
  elsif freeEntry() then
    done := false;
    for e: EntryIndex do
      if !done & !mshr[e].valid then
        done := true;
        mshr[e].valid := true;
        mshr[e].version := requests[r].version;
        mshr[e].arrived := false;
        for t: RequestId do mshr[e].target[t] := (t = r); end;
        mshr[e].outdated := requests[r].version != 0;
        for l: LineIndex do
          mshr[e].install[l] := (mshr[e].outdated ? INSTALL_DONE : INSTALL_WAITING);
        end;
      end;
    end;
    waitForEntry(r);
  else
    requests[r].state := REQUEST_RETRY;
    blocked := true;
  end;
end;

-- victim order: invalid, then stale, then the way the arbiter named
procedure installWrite(var op: Op; var written: boolean);
var e: EntryIndex;
var victim: Way;
var found: boolean;
begin
  e := op.entry;
  if !mshr[e].outdated & mshr[e].version = 0
     & !(exists w: Way do sameTag(op.view[w], op.line, 0) end) then
    victim := op.way;
    found := false;
    for w: Way do
      if !found & !op.view[w].valid then victim := w; found := true; end;
    end;
    for w: Way do
      if !found & op.view[w].stale then victim := w; found := true; end;
    end;
    op.view[victim].valid := true;
    op.view[victim].stale := false;
    op.view[victim].line := op.line;
    op.view[victim].version := 0;
    tags := op.view;
    written := true;
  end;
  mshr[e].install[op.line] := INSTALL_DONE;
end;

procedure sweepWrite(var op: Op; var written: boolean);
begin
  if op.view[op.way].valid & op.view[op.way].version != 0 then
    undefine op.view[op.way];
    op.view[op.way].valid := false;
    tags := op.view;
    written := true;
  end;
end;

-- one clock: the incoming operation reads the set, the compare stage searches
-- the cam, the write stage writes the row and the mshr, and the row written
-- is forwarded to both younger operations
procedure camCompare(var op: Op);
begin
  op.match := camSearch(op.request);
  if op.match then
    for e: EntryIndex do
      if mshr[e].valid & !mshr[e].outdated & mshr[e].version = requests[op.request].version then
        op.matchEntry := e;
      end;
    end;
  end;
end;

procedure clock(var incoming: Op);
var written: boolean;
begin
  if incoming.kind != NONE then incoming.view := tags; end;

  if pipe[COMPARE].kind = LOOKUP then camCompare(pipe[COMPARE]); end;

  written := false;
  switch pipe[WRITE].kind
  case LOOKUP: lookupWrite(pipe[WRITE], written);
  case INSTALL: installWrite(pipe[WRITE], written);
  case SWEEP: sweepWrite(pipe[WRITE], written);
  else
  end;

  if written then
    if pipe[COMPARE].kind != NONE then pipe[COMPARE].view := tags; end;
    if incoming.kind != NONE then incoming.view := tags; end;
  end;

  -- an entry allocated in the write stage is forwarded to the compare stage
  if pipe[COMPARE].kind = LOOKUP & !pipe[COMPARE].match then camCompare(pipe[COMPARE]); end;

  pipe[WRITE] := pipe[COMPARE];
  pipe[COMPARE] := incoming;
  tryFreeAll();
end;

startstate "reset"
begin
  for w: Way do
    undefine tags[w];
    tags[w].valid := false;
  end;
  for s: Stage do clearOp(pipe[s]); end;
  for e: EntryIndex do clearEntry(e); end;
  for r: RequestId do answer(r); end;
  blocked := false;
  draining := false;
end;

-- clocks, one per kind of operation entering the read stage

rule "clock, no operation"
  true
==>
var incoming: Op;
begin
  clearOp(incoming);
  clock(incoming);
end;

ruleset r: RequestId; l: LineIndex; v: Version do
  rule "clock, new lookup"
    !draining & !blocked & requests[r].state = REQUEST_IDLE
    & !(exists t: RequestId do requests[t].state = REQUEST_RETRY end)
  ==>
  var incoming: Op;
  begin
    requests[r].state := REQUEST_PIPE;
    requests[r].line := l;
    requests[r].version := v;
    clearOp(incoming);
    incoming.kind := LOOKUP;
    incoming.request := r;
    incoming.match := false;
    clock(incoming);
  end;
end;

ruleset r: RequestId do
  rule "clock, retried lookup"
    !blocked & requests[r].state = REQUEST_RETRY
  ==>
  var incoming: Op;
  begin
    requests[r].state := REQUEST_PIPE;
    clearOp(incoming);
    incoming.kind := LOOKUP;
    incoming.request := r;
    incoming.match := false;
    clock(incoming);
  end;
end;

ruleset e: EntryIndex; l: LineIndex; w: Way do
  rule "clock, install"
    mshr[e].valid & mshr[e].arrived & mshr[e].install[l] = INSTALL_WAITING
  ==>
  var incoming: Op;
  begin
    mshr[e].install[l] := INSTALL_ISSUED;
    clearOp(incoming);
    incoming.kind := INSTALL;
    incoming.entry := e;
    incoming.line := l;
    incoming.way := w;
    clock(incoming);
  end;
end;

ruleset w: Way do
  rule "clock, sweep step"
    !draining
  ==>
  var incoming: Op;
  begin
    clearOp(incoming);
    incoming.kind := SWEEP;
    incoming.way := w;
    clock(incoming);
  end;
end;

-- events between clocks

ruleset e: EntryIndex do
  rule "memory returns tile"
    mshr[e].valid & !mshr[e].arrived
  ==>
  begin
    mshr[e].arrived := true;
    tryFree(e);
  end;

  ruleset r: RequestId do
    rule "serve target"
      mshr[e].valid & mshr[e].arrived & mshr[e].target[r]
    ==>
    begin
      mshr[e].target[r] := false;
      answer(r);
      tryFree(e);
    end;
  end;
end;

rule "descriptor broadcast"
  !draining
==>
begin
  broadcast();
end;

rule "context can allocate again"
  blocked & freeEntry()
==>
begin
  blocked := false;
end;

-- while draining no new work starts, so traffic that cannot drain leaves
-- only clocks that change nothing
rule "start draining"
  !draining
==>
begin
  draining := true;
end;

rule "finish draining"
  draining
  & (forall r: RequestId do requests[r].state = REQUEST_IDLE end)
  & (forall e: EntryIndex do !mshr[e].valid end)
  & (forall s: Stage do pipe[s].kind = NONE end)
==>
begin
  draining := false;
end;

-- checks

invariant "one line per tag"
  forall a: Way do forall b: Way do
    (a != b & tags[a].valid & tags[b].valid)
    -> !(tags[a].line = tags[b].line & tags[a].version = tags[b].version)
  end end;

invariant "one entry per key"
  forall a: EntryIndex do forall b: EntryIndex do
    (a != b & mshr[a].valid & mshr[b].valid & !mshr[a].outdated & !mshr[b].outdated)
    -> mshr[a].version != mshr[b].version
  end end;

invariant "every waiting request is a target of one entry"
  forall r: RequestId do
    (requests[r].state = REQUEST_ENTRY)
    = (exists e: EntryIndex do mshr[e].valid & mshr[e].target[r] end)
    & forall a: EntryIndex do forall b: EntryIndex do
        (a != b & mshr[a].valid & mshr[b].valid) -> !(mshr[a].target[r] & mshr[b].target[r])
      end end
  end;

invariant "every request in the pipeline is in one stage"
  forall r: RequestId do
    (requests[r].state = REQUEST_PIPE)
    = (exists s: Stage do pipe[s].kind = LOOKUP & pipe[s].request = r end)
  end;
