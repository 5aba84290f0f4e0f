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

  IssueStage: record
    valid: boolean;
    pos: Pos;
    tag: Tag;
    linked: boolean;
    prev: Tag;
  end;

  RetireStage: record
    valid: boolean;
    pos: Pos;
    tag: Tag;
    last: boolean;
    next: Tag;
  end;

  Inputs: record
    issue: boolean;
    pos: Pos;
    tag: Tag;
    response: Response;
    response_tag: Tag;
    retire: boolean;
    retire_tag: Tag;
  end;

  ResponseStage: record
    valid: boolean;
    tag: Tag;
    timeout: boolean;
    accept: boolean;
    head: boolean;
  end;

  IssueOrder: record
    count: Count;
    entry: array [Slot] of Tag;
  end;

var
  mode: Mode;
  timedout: boolean;

  busy: array [Pos] of boolean;
  head: array [Pos] of Tag;
  tail: array [Pos] of Tag;

  next: array [Tag] of Tag;
  where: array [Tag] of Pos;
  inlist: array [Tag] of boolean;
  expect: array [Tag] of boolean;
  returned: array [Tag] of boolean;
  nocover: array [Tag] of boolean;
  ready: array [Tag] of boolean;

  issue_s1: IssueStage;
  retire_s1: RetireStage;
  response_s1: ResponseStage;

  shader: array [Tag] of ShaderState;
  orphans: Count;
  mislabelled: boolean;
  order: array [Pos] of IssueOrder;
  input: Inputs;

-- tag state seen by stage 0

function TagFree(t: Tag): boolean;
begin
  return !inlist[t] & !expect[t] & !(issue_s1.valid & issue_s1.tag = t);
end;

function ResponseInS1(t: Tag): boolean;
begin
  return response_s1.valid & response_s1.accept & response_s1.tag = t;
end;

function Expected(t: Tag): boolean;
begin
  return expect[t] & !(ResponseInS1(t) & !response_s1.timeout);
end;

function Missing(t: Tag): boolean;
begin
  return expect[t] & inlist[t] & !returned[t] & !ResponseInS1(t);
end;

-- the retire in stage 1 takes over the head when the issue of the same
-- clock linked onto the quad that is leaving
function Merge(): boolean;
begin
  return retire_s1.valid & retire_s1.last & issue_s1.valid
         & issue_s1.pos = retire_s1.pos & issue_s1.linked
         & issue_s1.prev = retire_s1.tag;
end;

function Drained(): boolean;
begin
  return !issue_s1.valid & !retire_s1.valid & !response_s1.valid
         & (forall p: Pos do !busy[p] end)
         & (forall t: Tag do !ready[t] end);
end;

procedure Cycle();
var
  issue_pos: Pos;
  issue_tag: Tag;
  kind: Response;
  response_tag: Tag;
  retire_tag: Tag;
  issue_s0: IssueStage;
  retire_s0: RetireStage;
  response_s0: ResponseStage;
  next_returned: boolean;
  head_known: boolean;
  head_tag: Tag;
  p: Pos;
  n: Tag;
begin
  if input.issue then
    issue_pos := input.pos;
    issue_tag := input.tag;
  end;
  kind := input.response;
  if kind != RSP_NONE then
    response_tag := input.response_tag;
  end;
  if input.retire then
    retire_tag := input.retire_tag;
  end;
  undefine input;

  undefine issue_s0;
  undefine retire_s0;
  undefine response_s0;
  issue_s0.valid := false;
  retire_s0.valid := false;
  response_s0.valid := false;

  -- stage 1 reads
  next_returned := false;
  if retire_s1.valid & !retire_s1.last then
    n := retire_s1.next;
    next_returned := returned[n] | ResponseInS1(n);
  end;
  if Merge() = false & retire_s1.valid & retire_s1.last then
    assert !(issue_s1.valid & issue_s1.pos = retire_s1.pos) "issue saw a list that was leaving";
  end;
  if issue_s1.valid & issue_s1.linked & retire_s1.valid then
    assert !(issue_s1.prev = retire_s1.tag & !retire_s1.last) "issue linked onto a quad that had a successor";
  end;

  -- issue stage 0
  if !isundefined(issue_pos) then
    issue_s0.valid := true;
    issue_s0.pos := issue_pos;
    issue_s0.tag := issue_tag;
    if issue_s1.valid & issue_s1.pos = issue_pos then
      issue_s0.linked := true;
      issue_s0.prev := issue_s1.tag;
    elsif retire_s1.valid & retire_s1.pos = issue_pos & retire_s1.last then
      issue_s0.linked := false;
    else
      issue_s0.linked := busy[issue_pos];
      if busy[issue_pos] then
        issue_s0.prev := tail[issue_pos];
      end;
    end;
  end;

  -- retire stage 0
  if !isundefined(retire_tag) then
    retire_s0.valid := true;
    retire_s0.tag := retire_tag;
    p := where[retire_tag];
    retire_s0.pos := p;
    if issue_s1.valid & issue_s1.pos = p then
      retire_s0.last := false;
    else
      retire_s0.last := tail[p] = retire_tag;
    end;
    if !retire_s0.last then
      if issue_s1.valid & issue_s1.linked & issue_s1.prev = retire_tag then
        retire_s0.next := issue_s1.tag;
      else
        assert !isundefined(next[retire_tag]) "next pointer read before it was written";
        retire_s0.next := next[retire_tag];
      end;
    end;
  end;

  -- response stage 0
  if kind != RSP_NONE then
    response_s0.valid := true;
    response_s0.tag := response_tag;
    response_s0.timeout := kind = RSP_TIMEOUT;
    if kind = RSP_TIMEOUT then
      response_s0.accept := true;
    else
      response_s0.accept := Expected(response_tag);
    end;
    if !mislabelled then
      assert (kind = RSP_REAL -> response_s0.accept)
             & (kind = RSP_SPURIOUS -> !response_s0.accept)
             "response for a tag that is not outstanding misjudged";
    end;
    response_s0.head := false;
    if response_s0.accept & inlist[response_tag] & !(retire_s1.valid & retire_s1.tag = response_tag) then
      p := where[response_tag];
      head_known := true;
      if retire_s1.valid & retire_s1.pos = p then
        if Merge() then
          head_tag := issue_s1.tag;
        elsif retire_s1.last then
          head_known := false;
        else
          head_tag := retire_s1.next;
        end;
      else
        head_known := busy[p];
        if busy[p] then
          head_tag := head[p];
        end;
      end;
      response_s0.head := head_known & head_tag = response_tag;
    end;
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
        expect[n] := false;
      end;
      if inlist[n] then
        if !returned[n] then
          returned[n] := true;
          nocover[n] := response_s1.timeout;
          if response_s1.head then
            assert !ready[n] "quad queued twice";
            ready[n] := true;
          end;
        else
          assert !response_s1.timeout "time-limit response for a returned quad";
        end;
      end;
    end;
  end;

  -- issue stage 1
  if issue_s1.valid then
    n := issue_s1.tag;
    p := issue_s1.pos;
    if issue_s1.linked then
      next[issue_s1.prev] := n;
    else
      head[p] := n;
    end;
    tail[p] := n;
    busy[p] := true;
    undefine next[n];
    where[n] := p;
    inlist[n] := true;
    expect[n] := true;
    returned[n] := false;
    nocover[n] := false;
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
    for i: Slot do
      if i + 1 < order[p].count then
        order[p].entry[i] := order[p].entry[i + 1];
      end;
    end;
    order[p].count := order[p].count - 1;
    undefine order[p].entry[order[p].count];
    if !nocover[n] & !mislabelled then
      assert !expect[n] "quad retired with coverage it never received";
    end;
    if Merge() then
      head[p] := issue_s1.tag;
    elsif retire_s1.last then
      busy[p] := false;
      undefine head[p];
      undefine tail[p];
    else
      head[p] := retire_s1.next;
      if next_returned then
        assert !ready[retire_s1.next] "quad queued twice";
        ready[retire_s1.next] := true;
      end;
    end;
    inlist[n] := false;
    undefine next[n];
    undefine where[n];
    undefine returned[n];
    undefine nocover[n];
  end;

  -- stage 0 side effects
  if retire_s0.valid then
    ready[retire_tag] := false;
  end;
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
end;

startstate
begin
  mode := RUN;
  timedout := false;
  orphans := 0;
  mislabelled := false;
  for p: Pos do
    busy[p] := false;
    undefine head[p];
    undefine tail[p];
    order[p].count := 0;
    undefine order[p].entry;
  end;
  for t: Tag do
    undefine next[t];
    undefine where[t];
    inlist[t] := false;
    expect[t] := false;
    undefine returned[t];
    undefine nocover[t];
    ready[t] := false;
    shader[t] := SH_IDLE;
  end;
  undefine issue_s1;
  undefine retire_s1;
  undefine response_s1;
  issue_s1.valid := false;
  retire_s1.valid := false;
  response_s1.valid := false;
  undefine input;
end;

-- guards of the inputs of one clock

function IssueOk(t: Tag): boolean;
begin
  return mode = RUN & TagFree(t);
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

procedure SetIssue(p: Pos; t: Tag);
begin
  input.issue := true;
  input.pos := p;
  input.tag := t;
end;

procedure SetResponse(k: Response; t: Tag);
begin
  input.response := k;
  input.response_tag := t;
end;

procedure SetRetire(t: Tag);
begin
  input.retire := true;
  input.retire_tag := t;
end;

procedure NoInputs();
begin
  input.issue := false;
  input.response := RSP_NONE;
  input.retire := false;
end;

-- one clock with each combination of issue, response and retire

rule "clock idle"
  true
==>
begin
  NoInputs();
  Cycle();
end;

ruleset issue_pos: Pos; issue_tag: Tag do
  rule "clock issue"
    IssueOk(issue_tag)
  ==>
  begin
    NoInputs();
    SetIssue(issue_pos, issue_tag);
    Cycle();
  end;
end;

ruleset kind: Response; response_tag: Tag do
  rule "clock response"
    ResponseOk(kind, response_tag)
  ==>
  begin
    NoInputs();
    SetResponse(kind, response_tag);
    Cycle();
  end;
end;

ruleset retire_tag: Tag do
  rule "clock retire"
    ready[retire_tag]
  ==>
  begin
    NoInputs();
    SetRetire(retire_tag);
    Cycle();
  end;
end;

ruleset issue_pos: Pos; issue_tag: Tag; kind: Response; response_tag: Tag do
  rule "clock issue response"
    IssueOk(issue_tag) & ResponseOk(kind, response_tag)
  ==>
  begin
    NoInputs();
    SetIssue(issue_pos, issue_tag);
    SetResponse(kind, response_tag);
    Cycle();
  end;
end;

ruleset issue_pos: Pos; issue_tag: Tag; retire_tag: Tag do
  rule "clock issue retire"
    IssueOk(issue_tag) & ready[retire_tag]
  ==>
  begin
    NoInputs();
    SetIssue(issue_pos, issue_tag);
    SetRetire(retire_tag);
    Cycle();
  end;
end;

ruleset kind: Response; response_tag: Tag; retire_tag: Tag do
  rule "clock response retire"
    ResponseOk(kind, response_tag) & ready[retire_tag]
  ==>
  begin
    NoInputs();
    SetResponse(kind, response_tag);
    SetRetire(retire_tag);
    Cycle();
  end;
end;

ruleset issue_pos: Pos; issue_tag: Tag; kind: Response; response_tag: Tag; retire_tag: Tag do
  rule "clock issue response retire"
    IssueOk(issue_tag) & ResponseOk(kind, response_tag) & ready[retire_tag]
  ==>
  begin
    NoInputs();
    SetIssue(issue_pos, issue_tag);
    SetResponse(kind, response_tag);
    SetRetire(retire_tag);
    Cycle();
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

rule "shader time limit"
  mode = ABORT & !timedout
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
    & (busy[p] -> head[p] = order[p].entry[0]
                  & tail[p] = order[p].entry[order[p].count - 1])
    & (forall i: Slot do
         i < order[p].count
         -> (where[order[p].entry[i]] = p & inlist[order[p].entry[i]]
             & (i + 1 < order[p].count -> next[order[p].entry[i]] = order[p].entry[i + 1])
             & (forall j: Slot do j < i -> order[p].entry[j] != order[p].entry[i] end))
       end)
  end;

invariant "every tag in a list is in the issue order"
  forall t: Tag do
    inlist[t] -> exists i: Slot do i < order[where[t]].count & order[where[t]].entry[i] = t end
  end;

invariant "ready only at the head"
  forall t: Tag do
    ready[t] -> inlist[t] & returned[t] & busy[where[t]] & head[where[t]] = t
  end;

invariant "shader holds exactly the expected tags"
  !mislabelled
  -> forall t: Tag do
       (shader[t] != SH_IDLE)
       = (expect[t] & !(ResponseInS1(t) & !response_s1.timeout))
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
    (busy[p] & returned[head[p]])
    -> (ready[head[p]] | (retire_s1.valid & retire_s1.tag = head[p]))
  end;

-- abort is left only when every list has drained
liveness "abort completes"
  mode != ABORT;
