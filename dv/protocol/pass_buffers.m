const
  BLOCKS: 2;
  TILES: 2;
  ENTRIES: 2;
  GROUPS: 2;
  GROUP_IDS: 2;
  PRIMS: 3;
  WRITE_IDS: 3;
  BUFFERS: 2;

type
  Block: scalarset(BLOCKS);
  Tile: scalarset(TILES);
  Entry: scalarset(ENTRIES);
  WriteId: scalarset(WRITE_IDS);
  Group: 0..GROUPS - 1;
  Bit: 0..GROUP_IDS - 1;
  Prim: 0..PRIMS;
  Buffer: 0..BUFFERS - 1;
  Queued: 0..BUFFERS;
  Count: 0..ENTRIES;

  Word: array [Bit] of boolean;
  Segment: array [Tile] of Word;

  Mode: enum { RUN, ABORT, FAULTED };
  BufferState: enum { FREE, BINNING, READY, RENDERING };
  FrontEnd: enum { FE_WAIT, FE_BIN, FE_FLUSH, FE_STOPPED };
  BackEnd: enum { BE_IDLE, BE_RENDER, BE_STOPPED };
  EntryState: enum { E_ABSENT, E_FREE, E_OPEN, E_CLOSED };
  Fill: enum { FILL_NONE, FILL_WAIT, FILL_READ };
  WritePhase: enum { W_IDLE, W_SENT, W_COARSE };

  WcbEntry: record
    state: EntryState;
    block: Block;
    group: Group;
    data: Segment;
    fill: Fill;
  end;

  WriteBurst: record
    phase: WritePhase;
    buffer: Buffer;
    block: Block;
    group: Group;
    data: Segment;
    strobe: array [Tile] of boolean;
  end;

var
  abort_enabled: boolean;
  mode: Mode;

  buffer_state: array [Buffer] of BufferState;
  binning_order: array [0..BUFFERS - 1] of Buffer;
  queued: Queued;

  fe: FrontEnd;
  fe_buffer: Buffer;
  fe_next: Buffer;
  prim: Prim;
  group: Group;
  sent: array [Block] of boolean;
  spilled: array [Block] of boolean;

  wcb: array [Entry] of WcbEntry;
  fill_read: array [Entry] of boolean;
  write: array [WriteId] of WriteBurst;

  coarse: array [Group] of array [Block] of array [Tile] of boolean;
  memory: array [Group] of array [Block] of Segment;
  stale: array [Group] of array [Block] of array [Tile] of boolean;
  binned: array [Group] of array [Block] of Segment;

  be: BackEnd;
  be_buffer: Buffer;
  be_next: Buffer;
  be_read: boolean;

-- words

function Zero(w: Word): boolean;
begin
  return forall i: Bit do !w[i] end;
end;

function Within(w: Word; limit: Word): boolean;
begin
  return forall i: Bit do w[i] -> limit[i] end;
end;

procedure SetZero(var w: Word);
begin
  for i: Bit do
    w[i] := false;
  end;
end;

procedure OrInto(var w: Word; x: Word);
begin
  for i: Bit do
    w[i] := w[i] | x[i];
  end;
end;

-- unit state

function Busy(x: Buffer): boolean;
begin
  return (exists w: WriteId do write[w].phase != W_IDLE & write[w].buffer = x end)
         | (fe != FE_WAIT & fe_buffer = x & exists e: Entry do fill_read[e] end)
         | (be_read & be_buffer = x);
end;

function Held(e: Entry): boolean;
begin
  return wcb[e].state = E_OPEN | wcb[e].state = E_CLOSED;
end;

function FreeEntry(): boolean;
begin
  return exists e: Entry do wcb[e].state = E_FREE & !fill_read[e] end;
end;

function ClosedVictim(): boolean;
begin
  return exists e: Entry do wcb[e].state = E_CLOSED & wcb[e].fill = FILL_NONE end;
end;

function Hit(b: Block): boolean;
begin
  return exists e: Entry do wcb[e].state = E_OPEN & wcb[e].block = b end;
end;

function SegmentWritePending(g: Group; b: Block): boolean;
begin
  return exists w: WriteId do
           write[w].phase != W_IDLE & write[w].buffer = fe_buffer
           & write[w].group = g & write[w].block = b
         end;
end;

function SegmentWritten(g: Group; b: Block): boolean;
begin
  return exists w: WriteId do
           write[w].phase = W_SENT & write[w].buffer = fe_buffer
           & write[w].group = g & write[w].block = b
         end;
end;

procedure ClearEntry(e: Entry);
begin
  undefine wcb[e];
  wcb[e].state := E_FREE;
end;

procedure ClearWrite(w: WriteId);
begin
  undefine write[w];
  write[w].phase := W_IDLE;
end;

procedure ForgetRegion();
begin
  undefine coarse;
  undefine memory;
  undefine stale;
  undefine binned;
  undefine group;
  undefine prim;
  undefine sent;
  undefine spilled;
end;

-- eviction writes only the nonzero words, and the coarse row is updated
-- after the write response
procedure Evict(e: Entry; w: WriteId);
begin
  assert !SegmentWritePending(wcb[e].group, wcb[e].block) "two writes of one segment outstanding";
  for f: Entry do
    if f != e & Held(f) then
      assert !(wcb[f].group = wcb[e].group & wcb[f].block = wcb[e].block & wcb[f].fill = FILL_READ)
             "segment written while its fill is read";
    end;
  end;
  write[w].phase := W_SENT;
  write[w].buffer := fe_buffer;
  write[w].block := wcb[e].block;
  write[w].group := wcb[e].group;
  for t: Tile do
    write[w].strobe[t] := !Zero(wcb[e].data[t]);
    if write[w].strobe[t] then
      write[w].data[t] := wcb[e].data[t];
    end;
  end;
  ClearEntry(e);
end;

procedure Allocate(e: Entry; b: Block);
begin
  wcb[e].state := E_OPEN;
  wcb[e].block := b;
  wcb[e].group := group;
  for t: Tile do
    SetZero(wcb[e].data[t]);
  end;
  if spilled[b] then
    wcb[e].fill := FILL_WAIT;
  else
    wcb[e].fill := FILL_NONE;
  end;
end;

procedure Bin(b: Block; t: Tile);
var
  bit: Bit;
begin
  bit := prim % GROUP_IDS;
  binned[group][b][t][bit] := true;
  for e: Entry do
    if wcb[e].state = E_OPEN & wcb[e].block = b then
      wcb[e].data[t][bit] := true;
    end;
  end;
  sent[b] := true;
end;

procedure Reset(aborts: boolean; entries: Count);
var
  n: Count;
begin
  abort_enabled := aborts;
  mode := RUN;
  for x: Buffer do
    buffer_state[x] := FREE;
  end;
  undefine binning_order;
  queued := 0;
  fe := FE_WAIT;
  undefine fe_buffer;
  fe_next := 0;
  n := 0;
  for e: Entry do
    ClearEntry(e);
    if n = entries then
      wcb[e].state := E_ABSENT;
    else
      n := n + 1;
    end;
    fill_read[e] := false;
  end;
  for w: WriteId do
    ClearWrite(w);
  end;
  ForgetRegion();
  be := BE_IDLE;
  undefine be_buffer;
  be_next := 0;
  be_read := false;
end;

-- progress is checked from the starts without abort, because an abort
-- always ends a pass. With one entry a spilled block is filled again.
startstate "one entry, with abort"
begin
  Reset(true, 1);
end;

startstate "one entry, without abort"
begin
  Reset(false, 1);
end;

startstate "two entries, with abort"
begin
  Reset(true, 2);
end;

startstate "two entries, without abort"
begin
  Reset(false, 2);
end;

-- front end

-- the old fine words of the region stand for any bits of an older pass
rule "start pass"
  mode = RUN & fe = FE_WAIT & buffer_state[fe_next] = FREE
==>
begin
  assert !Busy(fe_next) "free buffer with a burst outstanding";
  buffer_state[fe_next] := BINNING;
  fe_buffer := fe_next;
  fe := FE_BIN;
  prim := 0;
  group := 0;
  for b: Block do
    sent[b] := false;
    spilled[b] := false;
    for g: Group do
      for t: Tile do
        coarse[g][b][t] := false;
        stale[g][b][t] := true;
        SetZero(binned[g][b][t]);
      end;
    end;
  end;
end;

ruleset b: Block; t: Tile do
  rule "record hit"
    fe = FE_BIN & prim < PRIMS & !sent[b] & Hit(b)
  ==>
  begin
    Bin(b, t);
  end;

  ruleset e: Entry do
    rule "record miss, free entry"
      fe = FE_BIN & prim < PRIMS & !sent[b] & !Hit(b)
      & wcb[e].state = E_FREE & !fill_read[e]
    ==>
    begin
      Allocate(e, b);
      Bin(b, t);
    end;

    ruleset w: WriteId do
      rule "record miss, closed entry written out"
        fe = FE_BIN & prim < PRIMS & !sent[b] & !Hit(b) & !FreeEntry()
        & wcb[e].state = E_CLOSED & wcb[e].fill = FILL_NONE
        & write[w].phase = W_IDLE
      ==>
      begin
        Evict(e, w);
        Allocate(e, b);
        Bin(b, t);
      end;

      rule "record miss, open entry spilled"
        fe = FE_BIN & prim < PRIMS & !sent[b] & !Hit(b) & !FreeEntry()
        & !ClosedVictim()
        & wcb[e].state = E_OPEN & wcb[e].fill = FILL_NONE
        & write[w].phase = W_IDLE
      ==>
      begin
        spilled[wcb[e].block] := true;
        Evict(e, w);
        Allocate(e, b);
        Bin(b, t);
      end;
    end;
  end;
end;

rule "next primitive"
  fe = FE_BIN & prim < PRIMS & exists b: Block do sent[b] end
==>
begin
  prim := prim + 1;
  for b: Block do
    sent[b] := false;
  end;
  if prim < PRIMS & prim / GROUP_IDS != group then
    group := prim / GROUP_IDS;
    for e: Entry do
      if wcb[e].state = E_OPEN then
        wcb[e].state := E_CLOSED;
      end;
    end;
    for b: Block do
      spilled[b] := false;
    end;
  end;
end;

-- a pass ends between primitives
rule "flush"
  fe = FE_BIN & forall b: Block do !sent[b] end
==>
begin
  fe := FE_FLUSH;
  for e: Entry do
    if wcb[e].state = E_OPEN then
      wcb[e].state := E_CLOSED;
    end;
  end;
end;

ruleset e: Entry; w: WriteId do
  rule "write out closed entry"
    (fe = FE_BIN | fe = FE_FLUSH)
    & wcb[e].state = E_CLOSED & wcb[e].fill = FILL_NONE
    & write[w].phase = W_IDLE
  ==>
  begin
    Evict(e, w);
  end;
end;

ruleset e: Entry do
  -- the read waits for the coarse update of the eviction, not only for its
  -- write response, or the merge misses the words it wrote
  rule "fill read"
    (fe = FE_BIN | fe = FE_FLUSH)
    & Held(e) & wcb[e].fill = FILL_WAIT
    & !SegmentWritePending(wcb[e].group, wcb[e].block)
  ==>
  begin
    assert !fill_read[e] "read ID reused while outstanding";
    assert !SegmentWritten(wcb[e].group, wcb[e].block) "read of a segment with a write outstanding";
    wcb[e].fill := FILL_READ;
    fill_read[e] := true;
  end;

  -- merge only the words whose coarse bit for the open group is set,
  -- because every other word belongs to an older pass
  rule "fill data"
    fill_read[e]
  ==>
  begin
    fill_read[e] := false;
    if mode = RUN then
      assert Held(e) & wcb[e].fill = FILL_READ "fill data without a fill";
      for t: Tile do
        if coarse[wcb[e].group][wcb[e].block][t] then
          assert !stale[wcb[e].group][wcb[e].block][t] "stale word merged";
          OrInto(wcb[e].data[t], memory[wcb[e].group][wcb[e].block][t]);
        end;
      end;
      wcb[e].fill := FILL_NONE;
    end;
  end;
end;

rule "pass binned"
  fe = FE_FLUSH
  & (forall e: Entry do !Held(e) & !fill_read[e] end)
  & (forall w: WriteId do write[w].phase = W_IDLE end)
==>
begin
  for g: Group do
    for b: Block do
      for t: Tile do
        assert coarse[g][b][t] = !Zero(binned[g][b][t]) "coarse bit wrong";
        if coarse[g][b][t] then
          assert !stale[g][b][t] & memory[g][b][t] = binned[g][b][t] "fine word wrong";
        end;
      end;
    end;
  end;
  buffer_state[fe_buffer] := READY;
  binning_order[queued] := fe_buffer;
  queued := queued + 1;
  fe_next := (fe_buffer + 1) % BUFFERS;
  undefine fe_buffer;
  fe := FE_WAIT;
  ForgetRegion();
end;

-- front-end master, responses in any order

ruleset w: WriteId do
  rule "write response"
    write[w].phase = W_SENT
  ==>
  begin
    assert buffer_state[write[w].buffer] = BINNING "write response for a buffer not binning";
    if mode = RUN then
      for t: Tile do
        if write[w].strobe[t] then
          memory[write[w].group][write[w].block][t] := write[w].data[t];
          stale[write[w].group][write[w].block][t] := false;
        end;
      end;
      write[w].phase := W_COARSE;
    else
      ClearWrite(w);
    end;
  end;

  rule "coarse update"
    write[w].phase = W_COARSE
  ==>
  begin
    for t: Tile do
      if write[w].strobe[t] then
        coarse[write[w].group][write[w].block][t] := true;
      end;
    end;
    ClearWrite(w);
  end;
end;

-- back end

rule "render pass"
  mode = RUN & be = BE_IDLE & buffer_state[be_next] = READY
==>
begin
  assert queued > 0 & binning_order[0] = be_next "pass rendered out of binning order";
  for i: 0..BUFFERS - 2 do
    if i + 1 < queued then
      binning_order[i] := binning_order[i + 1];
    end;
  end;
  queued := queued - 1;
  undefine binning_order[queued];
  buffer_state[be_next] := RENDERING;
  be_buffer := be_next;
  be := BE_RENDER;
  be_read := true;
end;

-- the coarse rows of a released buffer clear in one clock
rule "back-end read data"
  be_read
==>
begin
  be_read := false;
  if be = BE_RENDER then
    assert buffer_state[be_buffer] = RENDERING "back end read a buffer it does not own";
    assert !Busy(be_buffer) "buffer released with a burst outstanding";
    buffer_state[be_buffer] := FREE;
    be_next := (be_buffer + 1) % BUFFERS;
    undefine be_buffer;
    be := BE_IDLE;
  end;
end;

-- abort

rule "abort"
  abort_enabled & mode = RUN
==>
begin
  mode := ABORT;
  for e: Entry do
    if wcb[e].state != E_ABSENT then
      ClearEntry(e);
    end;
  end;
  for w: WriteId do
    if write[w].phase = W_COARSE then
      ClearWrite(w);
    end;
  end;
  if fe = FE_BIN | fe = FE_FLUSH then
    fe := FE_STOPPED;
  elsif fe = FE_WAIT then
    undefine fe_buffer;
  end;
  if be = BE_IDLE then
    undefine be_buffer;
  end;
  be := BE_STOPPED;
end;

rule "abort done"
  mode = ABORT
  & (forall w: WriteId do write[w].phase = W_IDLE end)
  & (forall e: Entry do !fill_read[e] end)
  & !be_read
==>
begin
  for x: Buffer do
    buffer_state[x] := FREE;
  end;
  undefine binning_order;
  queued := 0;
  fe := FE_WAIT;
  undefine fe_buffer;
  fe_next := 0;
  be := BE_IDLE;
  undefine be_buffer;
  be_next := 0;
  ForgetRegion();
  mode := FAULTED;
end;

rule "fault cleared"
  mode = FAULTED
==>
begin
  mode := RUN;
end;

-- ownership

invariant "front end and back end never share a buffer"
  forall x: Buffer do
    (buffer_state[x] = BINNING
     -> (fe = FE_BIN | fe = FE_FLUSH | fe = FE_STOPPED) & fe_buffer = x
        & !(be = BE_RENDER & be_buffer = x))
    & (buffer_state[x] = RENDERING
       -> (be = BE_RENDER | be = BE_STOPPED) & be_buffer = x)
  end;

invariant "writes only to the binning buffer"
  forall w: WriteId do
    write[w].phase != W_IDLE
    -> buffer_state[write[w].buffer] = BINNING & write[w].buffer = fe_buffer
  end;

invariant "back end reads only its own buffer"
  (be_read & mode = RUN) -> buffer_state[be_buffer] = RENDERING;

-- data

invariant "coarse bit means a current fine word"
  (fe = FE_BIN | fe = FE_FLUSH) & mode = RUN
  -> forall g: Group do forall b: Block do forall t: Tile do
       coarse[g][b][t]
       -> !stale[g][b][t] & !Zero(memory[g][b][t]) & Within(memory[g][b][t], binned[g][b][t])
     end end end;

invariant "combined bits were binned"
  (fe = FE_BIN | fe = FE_FLUSH) & mode = RUN
  -> forall e: Entry do
       Held(e)
       -> forall t: Tile do Within(wcb[e].data[t], binned[wcb[e].group][wcb[e].block][t]) end
     end;

invariant "one entry per block of the open group"
  forall e: Entry do forall f: Entry do
    (e != f & wcb[e].state = E_OPEN & wcb[f].state = E_OPEN) -> wcb[e].block != wcb[f].block
  end end;

-- progress

liveness "passes complete and abort ends"
  fe = FE_WAIT & be = BE_IDLE & mode != ABORT;
