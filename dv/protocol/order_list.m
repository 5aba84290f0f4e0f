const
  TAGS: 3;
  POSITIONS: 2;

type
  Tag: scalarset(TAGS);
  Pos: scalarset(POSITIONS);
  Slot: 0..TAGS - 1;
  Count: 0..TAGS;
  Mode: enum { RUN, ABORT, FAULTED };
  ShaderState: enum { SH_IDLE, SH_BUSY, SH_LOST };
  Response: enum { RSP_NONE, RSP_REAL, RSP_ORPHAN, RSP_SPURIOUS, RSP_TIMEOUT };

  TagSlot: record
    valid: boolean;
    tag: Tag;
  end;

  IssueStage: record
    valid: boolean;
    pos: Pos;
    tag: Tag;
    linked: boolean;
    forward: boolean;
    forward_tag: Tag;
    tail_data: Tag;
  end;

  RetireStage: record
    valid: boolean;
    pos: Pos;
    tag: Tag;
    last: boolean;
    next: Tag;
    nocover: boolean;
  end;

  ResponseStage: record
    valid: boolean;
    tag: Tag;
    timeout: boolean;
    accept: boolean;
    head: boolean;
  end;

  -- registered reads of the where and next tables at the slot's next tag
  SlotRead: record
    pos: Pos;
    next: Tag;
    bypass: boolean;
    bypass_tag: Tag;
  end;

  Inputs: record
    issue: boolean;
    pos: Pos;
    response: Response;
    response_tag: Tag;
    enable: boolean;
    free_pick: Tag;
    ready_pick: Tag;
  end;

  IssueOrder: record
    count: Count;
    entry: array [Slot] of Tag;
  end;

var
  mode: Mode;
  timedout: boolean;

  -- flip-flops
  busy: array [Pos] of boolean;
  at_head: array [Tag] of boolean;
  at_tail: array [Tag] of boolean;
  inlist: array [Tag] of boolean;
  pending: array [Tag] of boolean;
  returned: array [Tag] of boolean;
  nocover: array [Tag] of boolean;
  ready: array [Tag] of boolean;
  held: array [Tag] of boolean;

  -- RAMs
  tail_table: array [Pos] of Tag;
  next_table: array [Tag] of Tag;
  where_table: array [Tag] of Pos;

  -- picks, each with its bits a clock late and its take of the clock before
  free_seen: array [Tag] of boolean;
  free_last: TagSlot;
  ready_seen: array [Tag] of boolean;
  ready_last: TagSlot;

  alloc_slot: TagSlot;
  retire_slot: TagSlot;
  slot_read: SlotRead;

  issue_s1: IssueStage;
  retire_s1: RetireStage;
  response_s1: ResponseStage;

  -- shader and checker state
  shader: array [Tag] of ShaderState;
  orphans: Count;
  mislabelled: boolean;
  order: array [Pos] of IssueOrder;
  input: Inputs;

-- tag state seen by stage 0

function ResponseInS1(t: Tag): boolean;
begin
  return response_s1.valid & response_s1.accept & response_s1.tag = t;
end;

function Expected(t: Tag): boolean;
begin
  return pending[t] & !(ResponseInS1(t) & !response_s1.timeout);
end;

function Missing(t: Tag): boolean;
begin
  return pending[t] & inlist[t] & !returned[t] & !ResponseInS1(t);
end;

function IssuePrev(): Tag;
begin
  if issue_s1.forward then
    return issue_s1.forward_tag;
  end;
  assert !isundefined(issue_s1.tail_data) "tail read before it was written";
  return issue_s1.tail_data;
end;

function LinkWrite(): boolean;
begin
  return issue_s1.valid & issue_s1.linked;
end;

-- the retire in stage 1 hands the head to the quad that the issue of the
-- same clock linked onto it
function Merge(): boolean;
begin
  return retire_s1.valid & retire_s1.last & issue_s1.valid
         & issue_s1.pos = retire_s1.pos & issue_s1.linked
         & IssuePrev() = retire_s1.tag;
end;

function NextReturned(): boolean;
begin
  return retire_s1.valid & !retire_s1.last
         & (returned[retire_s1.next] | ResponseInS1(retire_s1.next));
end;

function ResponseFirst(): boolean;
begin
  return response_s1.valid & response_s1.accept & inlist[response_s1.tag]
         & !returned[response_s1.tag];
end;

-- slot loads
function SlotOpen(enable: boolean): boolean;
begin
  return !retire_slot.valid | enable;
end;

function ChainLoad(enable: boolean): boolean;
begin
  return NextReturned() & SlotOpen(enable);
end;

function ResponseLoad(enable: boolean): boolean;
begin
  return ResponseFirst() & response_s1.head & SlotOpen(enable) & !ChainLoad(enable);
end;

function FreeCandidate(t: Tag): boolean;
begin
  return free_seen[t] & !(free_last.valid & free_last.tag = t);
end;

function ReadyCandidate(t: Tag): boolean;
begin
  return ready_seen[t] & !(ready_last.valid & ready_last.tag = t);
end;

function FreeFound(): boolean;
begin
  return exists t: Tag do FreeCandidate(t) end;
end;

function ReadyFound(): boolean;
begin
  return exists t: Tag do ReadyCandidate(t) end;
end;

-- after a take the RTL pick skips the whole group of the taken tag, so it can
-- find nothing while other tags are set. The model lets the pick decline after
-- a take, which it signals by choosing the tag it took.
function FreeDecline(f: Tag): boolean;
begin
  return free_last.valid & free_last.tag = f;
end;

function ReadyDecline(g: Tag): boolean;
begin
  return ready_last.valid & ready_last.tag = g;
end;

function Claim(issue: boolean): boolean;
begin
  return FreeFound() & (!alloc_slot.valid | issue);
end;

function ReadyTake(enable: boolean): boolean;
begin
  return ReadyFound() & SlotOpen(enable) & !ChainLoad(enable) & !ResponseLoad(enable);
end;

function Drained(): boolean;
begin
  return !issue_s1.valid & !retire_s1.valid & !response_s1.valid
         & (forall p: Pos do !busy[p] end)
         & (forall t: Tag do !ready[t] end);
end;

procedure Cycle();
var
  issue: boolean;
  issue_pos: Pos;
  issue_tag: Tag;
  kind: Response;
  response_tag: Tag;
  enable: boolean;
  claim: boolean;
  free_tag: Tag;
  ready_take: boolean;
  chain_load: boolean;
  response_load: boolean;
  slot_valid: boolean;
  slot_tag: Tag;
  retire_valid: boolean;
  retire_tag: Tag;
  retire_pos: Pos;
  retire_last: boolean;
  retire_next: Tag;
  next_returned: boolean;
  response_first: boolean;
  merge: boolean;
  release_retire: boolean;
  release_response: boolean;
  real_in_s1: boolean;
  issue_s0: IssueStage;
  retire_s0: RetireStage;
  response_s0: ResponseStage;
  read_s0: SlotRead;
  n: Tag;
  p: Pos;
  prev: Tag;
begin
  issue := input.issue;
  if issue then
    issue_pos := input.pos;
  end;
  kind := input.response;
  if kind != RSP_NONE then
    response_tag := input.response_tag;
  end;
  enable := input.enable;
  free_tag := input.free_pick;
  slot_tag := input.ready_pick;
  undefine input;

  undefine issue_s0;
  undefine retire_s0;
  undefine response_s0;
  undefine read_s0;
  issue_s0.valid := false;
  retire_s0.valid := false;
  response_s0.valid := false;

  -- stage 1 terms, from this clock's registers
  if LinkWrite() then
    prev := IssuePrev();
  end;
  merge := Merge();
  next_returned := NextReturned();
  response_first := ResponseFirst();
  real_in_s1 := response_s1.valid & response_s1.accept & !response_s1.timeout;

  -- free pick into the allocation slot
  claim := Claim(issue) & !FreeDecline(free_tag);
  if claim then
    assert FreeCandidate(free_tag) "free pick took a tag it did not see";
    assert !held[free_tag] "free pick took a held tag";
  end;

  -- issue stage 0
  if issue then
    assert alloc_slot.valid "issue without a tag";
    issue_tag := alloc_slot.tag;
    issue_s0.valid := true;
    issue_s0.pos := issue_pos;
    issue_s0.tag := issue_tag;
    issue_s0.forward := issue_s1.valid & issue_s1.pos = issue_pos;
    if issue_s0.forward then
      issue_s0.linked := true;
      issue_s0.forward_tag := issue_s1.tag;
    elsif retire_s1.valid & retire_s1.pos = issue_pos & retire_s1.last then
      issue_s0.linked := false;
    else
      issue_s0.linked := busy[issue_pos];
    end;
    if issue_s0.linked & !issue_s0.forward & !isundefined(tail_table[issue_pos]) then
      issue_s0.tail_data := tail_table[issue_pos];
    end;
  end;

  -- retire stage 0, from the slot
  retire_valid := enable & retire_slot.valid;
  if retire_valid then
    retire_tag := retire_slot.tag;
    assert !isundefined(slot_read.pos) "position read before it was written";
    retire_pos := slot_read.pos;
    if issue_s1.valid & issue_s1.pos = retire_pos then
      retire_last := false;
    else
      retire_last := at_tail[retire_tag];
    end;
    if !retire_last then
      if LinkWrite() & prev = retire_tag then
        retire_next := issue_s1.tag;
      elsif slot_read.bypass then
        retire_next := slot_read.bypass_tag;
      else
        assert !isundefined(slot_read.next) "next pointer read before it was written";
        retire_next := slot_read.next;
      end;
    end;
    assert order[retire_pos].count > 0 & order[retire_pos].entry[0] = retire_tag
           "retire out of issue order";
    if !nocover[retire_tag] & !mislabelled then
      assert !pending[retire_tag] "quad retired with data it never received";
    end;
    retire_s0.valid := true;
    retire_s0.pos := retire_pos;
    retire_s0.tag := retire_tag;
    retire_s0.last := retire_last;
    if !retire_last then
      retire_s0.next := retire_next;
    end;
    retire_s0.nocover := nocover[retire_tag];
  end;

  -- response stage 0
  if kind != RSP_NONE then
    response_s0.valid := true;
    response_s0.tag := response_tag;
    response_s0.timeout := kind = RSP_TIMEOUT;
    response_s0.accept := (kind = RSP_TIMEOUT) | Expected(response_tag);
    if !mislabelled then
      assert (kind = RSP_REAL -> response_s0.accept)
             & (kind = RSP_SPURIOUS -> !response_s0.accept)
             "response for a tag that is not outstanding misjudged";
    end;
    response_s0.head := response_s0.accept & inlist[response_tag]
                        & !(retire_s1.valid & retire_s1.tag = response_tag)
                        & (at_head[response_tag]
                           | (retire_s1.valid & !retire_s1.last & retire_s1.next = response_tag));
  end;

  -- retire slot, loaded straight from stage 1 or by the ready pick
  chain_load := ChainLoad(enable);
  response_load := ResponseLoad(enable);
  ready_take := ReadyTake(enable) & !ReadyDecline(slot_tag);
  slot_valid := chain_load | response_load | ready_take | !SlotOpen(enable);
  if chain_load then
    slot_tag := retire_s1.next;
  elsif response_load then
    slot_tag := response_s1.tag;
  elsif ready_take then
    assert ReadyCandidate(slot_tag) "ready pick took a tag it did not see";
    assert ready[slot_tag] "ready pick took a quad that is not ready";
  elsif slot_valid then
    slot_tag := retire_slot.tag;
  else
    undefine slot_tag;
  end;

  -- where and next read at the slot's next tag
  if slot_valid then
    if issue_s1.valid then
      assert slot_tag != issue_s1.tag "slot loaded with the quad in issue stage 1";
    end;
    if !isundefined(where_table[slot_tag]) then
      read_s0.pos := where_table[slot_tag];
    end;
    if !isundefined(next_table[slot_tag]) then
      read_s0.next := next_table[slot_tag];
    end;
    read_s0.bypass := LinkWrite() & prev = slot_tag;
    if read_s0.bypass then
      read_s0.bypass_tag := issue_s1.tag;
    end;
  end;

  -- tag releases, from this clock's flags
  release_retire := retire_s1.valid
                    & !(pending[retire_s1.tag] & !(real_in_s1 & response_s1.tag = retire_s1.tag));
  release_response := real_in_s1
                      & !(inlist[response_s1.tag]
                          & !(retire_s1.valid & retire_s1.tag = response_s1.tag));

  -- pick bits for the next clock
  for t: Tag do
    free_seen[t] := !held[t];
    ready_seen[t] := ready[t] & !(retire_slot.valid & retire_slot.tag = t);
  end;

  -- response stage 1
  if response_s1.valid then
    n := response_s1.tag;
    if !response_s1.accept then
      if mode = RUN then
        mode := ABORT;
      end;
    else
      if !response_s1.timeout then
        pending[n] := false;
      end;
      if response_first then
        returned[n] := true;
        nocover[n] := response_s1.timeout;
        if response_s1.head then
          assert !ready[n] "quad queued twice";
          ready[n] := true;
        end;
      elsif inlist[n] then
        assert !response_s1.timeout "time-limit response for a returned quad";
      end;
    end;
  end;

  -- issue stage 1
  if issue_s1.valid then
    n := issue_s1.tag;
    p := issue_s1.pos;
    if issue_s1.linked then
      assert order[p].count > 0 & order[p].entry[order[p].count - 1] = prev
             "second quad not linked behind the tail";
      at_tail[prev] := false;
      next_table[prev] := n;
    else
      assert order[p].count = 0 "quad not linked behind the tail";
    end;
    busy[p] := true;
    at_head[n] := !issue_s1.linked;
    at_tail[n] := true;
    inlist[n] := true;
    pending[n] := true;
    returned[n] := false;
    nocover[n] := false;
    tail_table[p] := n;
    where_table[n] := p;
    if !mislabelled then
      assert shader[n] = SH_IDLE "tag reissued while the shader holds it";
    end;
    shader[n] := SH_BUSY;
    for i: Slot do
      if i < order[p].count then
        assert order[p].entry[i] != n "tag twice in one list";
      end;
    end;
    order[p].entry[order[p].count] := n;
    order[p].count := order[p].count + 1;
  end;

  -- retire stage 1
  if retire_s1.valid then
    n := retire_s1.tag;
    p := retire_s1.pos;
    assert order[p].count > 0 & order[p].entry[0] = n "retire out of issue order";
    if retire_s1.last then
      assert order[p].count = 1 | merge "successor lost";
    else
      assert order[p].count > 1 & order[p].entry[1] = retire_s1.next "wrong successor";
    end;
    for i: Slot do
      if i + 1 < order[p].count then
        order[p].entry[i] := order[p].entry[i + 1];
      end;
    end;
    order[p].count := order[p].count - 1;
    undefine order[p].entry[order[p].count];
    if retire_s1.last & !merge then
      busy[p] := false;
      if !(issue_s1.valid & issue_s1.pos = p) then
        undefine tail_table[p];
      end;
    end;
    if merge then
      at_head[issue_s1.tag] := true;
    elsif !retire_s1.last then
      at_head[retire_s1.next] := true;
      if next_returned then
        assert !ready[retire_s1.next] "quad queued twice";
        ready[retire_s1.next] := true;
      end;
    end;
    inlist[n] := false;
    undefine at_head[n];
    undefine at_tail[n];
    undefine returned[n];
    undefine nocover[n];
    undefine next_table[n];
    undefine where_table[n];
  end;

  if retire_valid then
    ready[retire_tag] := false;
  end;

  -- tag pool
  if claim then
    held[free_tag] := true;
  end;
  if release_retire then
    held[retire_s1.tag] := false;
  end;
  if release_response then
    held[response_s1.tag] := false;
  end;

  alloc_slot.valid := claim | (alloc_slot.valid & !issue);
  if claim then
    alloc_slot.tag := free_tag;
  elsif !alloc_slot.valid then
    undefine alloc_slot.tag;
  end;
  free_last.valid := claim;
  if claim then
    free_last.tag := free_tag;
  else
    undefine free_last.tag;
  end;

  retire_slot.valid := slot_valid;
  if slot_valid then
    retire_slot.tag := slot_tag;
  else
    undefine retire_slot.tag;
  end;
  ready_last.valid := ready_take;
  if ready_take then
    ready_last.tag := slot_tag;
  else
    undefine ready_last.tag;
  end;

  -- shader side of the response
  if kind = RSP_REAL then
    shader[response_tag] := SH_IDLE;
  elsif kind = RSP_ORPHAN then
    orphans := orphans - 1;
    if response_s0.accept then
      mislabelled := true;
    end;
  end;

  issue_s1 := issue_s0;
  retire_s1 := retire_s0;
  response_s1 := response_s0;
  slot_read := read_s0;
end;

startstate
begin
  mode := RUN;
  timedout := false;
  orphans := 0;
  mislabelled := false;
  for p: Pos do
    busy[p] := false;
    undefine tail_table[p];
    order[p].count := 0;
    undefine order[p].entry;
  end;
  for t: Tag do
    undefine at_head[t];
    undefine at_tail[t];
    inlist[t] := false;
    pending[t] := false;
    undefine returned[t];
    undefine nocover[t];
    ready[t] := false;
    held[t] := false;
    undefine next_table[t];
    undefine where_table[t];
    free_seen[t] := false;
    ready_seen[t] := false;
    shader[t] := SH_IDLE;
  end;
  undefine free_last;
  free_last.valid := false;
  undefine ready_last;
  ready_last.valid := false;
  undefine alloc_slot;
  alloc_slot.valid := false;
  undefine retire_slot;
  retire_slot.valid := false;
  undefine slot_read;
  undefine issue_s1;
  undefine retire_s1;
  undefine response_s1;
  issue_s1.valid := false;
  retire_s1.valid := false;
  response_s1.valid := false;
  undefine input;
end;

-- inputs of one clock

function IssueOk(): boolean;
begin
  return mode = RUN & alloc_slot.valid;
end;

function ResponseOk(k: Response; t: Tag): boolean;
begin
  switch k
  case RSP_REAL:
    return shader[t] = SH_BUSY;
  case RSP_ORPHAN:
    return orphans > 0;
  case RSP_SPURIOUS:
    return shader[t] = SH_IDLE;
  case RSP_TIMEOUT:
    return mode = ABORT & timedout & Missing(t);
  else
    return false;
  end;
end;

-- a pick choice that the clock does not use is tied to a tag the pick
-- cannot take, so that a clock is not explored once per unused choice.
function PicksOk(issue: boolean; enable: boolean; f: Tag; g: Tag): boolean;
var
  free_ok: boolean;
  ready_ok: boolean;
begin
  if Claim(issue) then
    free_ok := FreeCandidate(f) | FreeDecline(f);
  elsif alloc_slot.valid then
    free_ok := f = alloc_slot.tag;
  else
    free_ok := true;
  end;
  if ReadyTake(enable) then
    ready_ok := ReadyCandidate(g) | ReadyDecline(g);
  elsif retire_slot.valid then
    ready_ok := g = retire_slot.tag;
  else
    ready_ok := true;
  end;
  return free_ok & ready_ok & (retire_slot.valid | enable);
end;

procedure SetInputs(enable: boolean; f: Tag; g: Tag);
begin
  undefine input;
  input.issue := false;
  input.response := RSP_NONE;
  input.enable := enable;
  input.free_pick := f;
  input.ready_pick := g;
end;

ruleset enable: boolean; f: Tag; g: Tag do
  rule "clock"
    PicksOk(false, enable, f, g)
  ==>
  begin
    SetInputs(enable, f, g);
    Cycle();
  end;

  ruleset issue_pos: Pos do
    rule "clock issue"
      IssueOk() & PicksOk(true, enable, f, g)
    ==>
    begin
      SetInputs(enable, f, g);
      input.issue := true;
      input.pos := issue_pos;
      Cycle();
    end;
  end;

  ruleset kind: Response; response_tag: Tag do
    rule "clock response"
      ResponseOk(kind, response_tag) & PicksOk(false, enable, f, g)
    ==>
    begin
      SetInputs(enable, f, g);
      input.response := kind;
      input.response_tag := response_tag;
      Cycle();
    end;

    ruleset issue_pos: Pos do
      rule "clock issue response"
        IssueOk() & ResponseOk(kind, response_tag) & PicksOk(true, enable, f, g)
      ==>
      begin
        SetInputs(enable, f, g);
        input.issue := true;
        input.pos := issue_pos;
        input.response := kind;
        input.response_tag := response_tag;
        Cycle();
      end;
    end;
  end;
end;

-- a response that never comes back, or comes back under another tag
ruleset t: Tag do
  rule "shader loses response"
    shader[t] = SH_BUSY
  ==>
  begin
    shader[t] := SH_LOST;
  end;

  rule "shader mislabels response"
    shader[t] = SH_BUSY
  ==>
  begin
    shader[t] := SH_LOST;
    orphans := orphans + 1;
  end;
end;

-- abort from any other unit or the watchdog
rule "abort"
  mode = RUN
==>
begin
  mode := ABORT;
end;

-- the time limit comes 256 clocks after abort, so no issue is in flight
rule "shader time limit"
  mode = ABORT & !timedout & !issue_s1.valid
==>
begin
  timedout := true;
end;

rule "abort done"
  mode = ABORT & Drained()
==>
begin
  mode := FAULTED;
  timedout := false;
end;

rule "fault cleared"
  mode = FAULTED
==>
begin
  mode := RUN;
end;

-- the tables always describe the issue order
invariant "lists match issue order"
  forall p: Pos do
    (busy[p] = (order[p].count > 0))
    & (busy[p] -> tail_table[p] = order[p].entry[order[p].count - 1])
    & (forall i: Slot do
         i < order[p].count
         -> (where_table[order[p].entry[i]] = p & inlist[order[p].entry[i]]
             & at_head[order[p].entry[i]] = (i = 0)
             & at_tail[order[p].entry[i]] = (i + 1 = order[p].count)
             & (i + 1 < order[p].count -> next_table[order[p].entry[i]] = order[p].entry[i + 1])
             & (forall j: Slot do j < i -> order[p].entry[j] != order[p].entry[i] end))
       end)
  end;

invariant "every tag in a list is in the issue order"
  forall t: Tag do
    inlist[t] -> exists i: Slot do i < order[where_table[t]].count & order[where_table[t]].entry[i] = t end
  end;

invariant "listed and pending tags are held"
  forall t: Tag do
    (inlist[t] | pending[t] | (alloc_slot.valid & alloc_slot.tag = t)) -> held[t]
  end;

invariant "held tags are in use"
  forall t: Tag do
    held[t]
    -> inlist[t] | pending[t] | (alloc_slot.valid & alloc_slot.tag = t)
       | (issue_s1.valid & issue_s1.tag = t) | (retire_s1.valid & retire_s1.tag = t)
  end;

invariant "ready only at the head"
  forall t: Tag do
    ready[t] -> inlist[t] & returned[t] & at_head[t]
  end;

invariant "slot holds a ready quad"
  retire_slot.valid -> ready[retire_slot.tag];

invariant "shader holds exactly the expected tags"
  !mislabelled
  -> forall t: Tag do
       (shader[t] != SH_IDLE)
       = (pending[t] & !(ResponseInS1(t) & !response_s1.timeout))
     end;

invariant "no coverage only after the time limit"
  forall t: Tag do
    (inlist[t] & returned[t]) -> (nocover[t] -> mode = ABORT & timedout)
  end;

invariant "idle after abort"
  mode = FAULTED
  -> !issue_s1.valid & !retire_s1.valid
     & (forall p: Pos do !busy[p] end)
     & (forall t: Tag do !ready[t] end);

-- a returned head is queued, or leaving, so no wake-up is lost
invariant "returned head is queued"
  forall p: Pos do
    (order[p].count > 0 & returned[order[p].entry[0]])
    -> (ready[order[p].entry[0]] | (retire_s1.valid & retire_s1.tag = order[p].entry[0]))
  end;

-- abort is left only when every list has drained
liveness "abort completes"
  mode != ABORT;

-- every ready quad leaves, so the slot and the pick never deadlock
liveness "ready quads retire"
  forall t: Tag do !ready[t] end;
