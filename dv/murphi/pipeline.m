-- Filter pipeline of one home slice, one rule firing per clock cycle.

-- SIZES
const
  TRACKERS: 3;
  BI_ENTRIES: 1;
  REQUESTERS: 2;              -- one partition each
  ENTRIES: 2;                 -- one reserved entry per requester, any more are shared
  LINES: 4;
  SET0_LINES: 3;              -- lines 0 to 2 fall in set 0, line 3 in set 1
  SETS: 2;                    -- one set per bank
  WAYS: 2;
  WQ_ROWS: 2;
  REPLAY_SLOTS: 4;

-- DESIGN CHOICES
  HANDOVER_RESERVE: 1;
  DRAIN_CYCLES: 4;            -- a finished tracker still takes a LINK, 6 in the RTL
  COMMIT_WINDOW: 3;           -- a way-wait park this soon after a free of its set wakes, 6 in the RTL
  SNOOP_ALL_STAGES: true;     -- F1 to F4 take the F5 commit, not only F3 and F4

-- COVERAGE AND RUN TIME
  DROPS: false;               -- a hit or takeover may leave the line invalid
  VICTIM_CHOICE: false;       -- try both valid victims, not only the lowest way
  LINK_WRITES: false;         -- links and parks also write their row back
  SCRUBS: true;               -- scrubs take slots that no replay takes, one in flight
  ERRORS: true;               -- the RAM row of SCRUB_SET may start with an error
  SCRUB_SET: 1;               -- the one set that scrubs read
  VERSIONS: 1;                -- 2 marks every hit rewrite in the row
  DRAIN_PATIENCE: 16;         -- draining cycles allowed without progress

type
  TrackerId: 0..TRACKERS-1;
  TrackerOpt: 0..TRACKERS+1;  -- TRACKERS is none, TRACKERS+1 is blocked
  BiId: 0..BI_ENTRIES-1;
  HtId: 0..TRACKERS+BI_ENTRIES-1;
  EntryId: 0..ENTRIES-1;
  RequesterId: 0..REQUESTERS-1;
  LineId: 0..LINES-1;
  SetId: 0..SETS-1;
  WayId: 0..WAYS-1;
  Ticket: 0..ENTRIES+TRACKERS-1;      -- older live requests of the same line
  LiveCount: 0..ENTRIES+TRACKERS;
  DrainCount: 1..DRAIN_CYCLES;
  WindowCount: 0..COMMIT_WINDOW;

  FilterEntry: record
    valid: boolean;
    line: LineId;
    version: 0..VERSIONS-1;
  end;
  Row: array[WayId] of FilterEntry;

  EntryList: record
    count: 0..ENTRIES;
    item: array[0..ENTRIES-1] of EntryId;
  end;

  TrackerList: record
    count: 0..TRACKERS;
    item: array[0..TRACKERS-1] of TrackerId;
  end;

  TrackerState: enum {
    T_FREE, T_RESERVED, T_HANDOVER,
    T_RUN, T_DRAIN, T_HANDOFF, T_YIELD,
    T_WAY_WAIT, T_BI_WAIT, T_HANDED, T_WOKEN
  };

  Tracker: record
    state: TrackerState;
    line: LineId;
    way: WayId;
    ticket: Ticket;
    pending: EntryList;
    drain: DrainCount;
    handed: boolean;          -- parked with a way given by a finishing tracker
    hand_way: WayId;
    hand_from: TrackerId;
    wake_has_bi: boolean;     -- woken for a BI entry, not by a freed way
    wake_bi: BiId;
    wake_has_handover: boolean;
    wake_handover: TrackerId;
  end;

  BiState: enum { B_FREE, B_RESERVED, B_RUN, B_DRAIN, B_HANDOFF };

  BiEntry: record
    state: BiState;
    line: LineId;
    pending: EntryList;
    handover: TrackerId;
    drain: DrainCount;
  end;

  BufferEntry: record
    used: boolean;
    line: LineId;
    ticket: Ticket;
  end;

  Source: enum { S_NEW, S_HEAD, S_PARKED, S_SCRUB };
  Action: enum { D_LINK, D_TAKE, D_ALLOC, D_PARK, D_SCRUB };

  Request: record
    valid: boolean;
    source: Source;
    entry: EntryId;
    tracker: TrackerId;       -- reserved tracker of a new request, or the parked tracker
    line: LineId;             -- every source but a scrub
    set: SetId;               -- a scrub's set
    err: boolean;             -- own RAM read found the error, no newer row since
    covers: boolean;          -- read while the RAM row held the error
    owned: boolean;           -- line CAM view
    owner: HtId;
    row: Row;                 -- set row view
    busy: array[WayId] of boolean;  -- pins as sampled in F2, plus later commits
    action: Action;           -- decision, held in F5
    way: WayId;
    taker: TrackerId;
    install: boolean;
    victim: boolean;
    victim_line: LineId;
    victim_yield: boolean;
    victim_from: TrackerId;
    bi: BiId;
    handover: TrackerId;
    park_state: TrackerState;
    write_row: boolean;
    new_row: Row;
  end;

  ReplayItem: record
    head: boolean;
    entry: EntryId;
    tracker: TrackerId;
  end;

  CommitInfo: record
    row_written: boolean;
    set: SetId;
    row: Row;
    updates: 0..2;
    line: array[0..1] of LineId;
    owner: array[0..1] of HtId;
    pin: boolean;
    pin_way: WayId;
  end;

var
  buffer: array[EntryId] of BufferEntry;
  chain: array[EntryId] of EntryList;          -- followers of a queued chain head
  arrival: array[RequesterId] of EntryList;    -- one partition per requester
  replay: record
    count: 0..REPLAY_SLOTS;
    item: array[0..REPLAY_SLOTS-1] of ReplayItem;
  end;
  tracker: array[TrackerId] of Tracker;
  bi: array[BiId] of BiEntry;
  parked: TrackerList;                         -- oldest first
  ram: array[SetId] of Row;
  wq: record
    count: 0..WQ_ROWS;
    set: array[0..WQ_ROWS-1] of SetId;
    row: array[0..WQ_ROWS-1] of Row;
  end;
  golden: array[SetId] of Row;                 -- rows as committed
  stage_a1: Request;
  stage_f1: Request;
  stage_f2: Request;
  stage_f3: Request;
  stage_f4: Request;
  stage_f5: Request;
  outstanding: array[LineId] of LiveCount;
  freed: array[SetId] of WindowCount;         -- cycles left in the wake window of a free
  ram_err: array[SetId] of boolean;           -- the RAM row holds the error
  logs: 0..2;                                  -- times that error was logged
  scrubbed: array[SetId] of boolean;           -- a scrub that read the error has committed
  draining: boolean;                           -- no arrivals, every transaction ends at once
  stalled: 0..DRAIN_PATIENCE;                  -- draining cycles since the last progress

-- HELPERS
function SetOf(l: LineId): SetId;
begin
  if l < SET0_LINES then
    return 0;
  else
    return 1;
  endif;
end;

function OpSet(r: Request): SetId;
begin
  if r.source = S_SCRUB then
    return r.set;
  endif;
  return SetOf(r.line);
end;

function ScrubInFlight(): boolean;
begin
  return (stage_a1.valid & stage_a1.source = S_SCRUB)
       | (stage_f1.valid & stage_f1.source = S_SCRUB)
       | (stage_f2.valid & stage_f2.source = S_SCRUB)
       | (stage_f3.valid & stage_f3.source = S_SCRUB)
       | (stage_f4.valid & stage_f4.source = S_SCRUB)
       | (stage_f5.valid & stage_f5.source = S_SCRUB);
end;

-- A scrub issues only where it can meet something: the error in its RAM
-- row, or an operation of its set in the pipeline or an arrival queue.
-- Elsewhere it reads the committed row, writes nothing and is an idle slot.
-- Parking and back-invalidation happen only in set 0, which has the victims,
-- so scrubs are left out while a tracker is parked or a BI entry is in use.
function ScrubUseful(): boolean;
begin
  if parked.count > 0 | (exists b: BiId do bi[b].state != B_FREE end) then
    return false;
  endif;
  return ram_err[SCRUB_SET]
       | (stage_a1.valid & OpSet(stage_a1) = SCRUB_SET)
       | (stage_f1.valid & OpSet(stage_f1) = SCRUB_SET)
       | (stage_f2.valid & OpSet(stage_f2) = SCRUB_SET)
       | (stage_f3.valid & OpSet(stage_f3) = SCRUB_SET)
       | (stage_f4.valid & OpSet(stage_f4) = SCRUB_SET)
       | (stage_f5.valid & OpSet(stage_f5) = SCRUB_SET)
       | (exists p: RequesterId do exists i: 0..ENTRIES-1 do
            i < arrival[p].count & SetOf(buffer[arrival[p].item[i]].line) = SCRUB_SET
          end end);
end;

function WqHasSet(s: SetId): boolean;
begin
  return exists i: 0..WQ_ROWS-1 do i < wq.count & wq.set[i] = s end;
end;

function EntryEqual(a: FilterEntry; b: FilterEntry): boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  if !a.valid then
    return true;
  endif;
  return a.line = b.line & a.version = b.version;
end;

function RowEqual(a: Row; b: Row): boolean;
begin
  return forall w: WayId do EntryEqual(a[w], b[w]) end;
end;

procedure ClearRequest(var r: Request);
begin
  undefine r;
  r.valid := false;
end;

procedure InvalidEntry(var f: FilterEntry);
begin
  undefine f;
  f.valid := false;
end;

procedure ListClear(var list: EntryList);
begin
  undefine list;
  list.count := 0;
end;

procedure ListPush(var list: EntryList; e: EntryId);
begin
  assert list.count < ENTRIES "entry list overflow";
  list.item[list.count] := e;
  list.count := list.count + 1;
end;

procedure ListPop(var list: EntryList);
begin
  assert list.count > 0 "pop from empty list";
  for i := 0 to ENTRIES-2 do
    if i + 1 < list.count then
      list.item[i] := list.item[i + 1];
    endif;
  end;
  list.count := list.count - 1;
  undefine list.item[list.count];
end;

procedure ListAppend(var dst: EntryList; src: EntryList);
begin
  for i := 0 to ENTRIES-1 do
    if i < src.count then
      ListPush(dst, src.item[i]);
    endif;
  end;
end;

function ListHas(list: EntryList; e: EntryId): boolean;
begin
  return exists i: 0..ENTRIES-1 do i < list.count & list.item[i] = e end;
end;

-- OWNERS AND WAYS
-- A draining tracker has left the owner view but still pins its way.
function TrackerOwns(t: TrackerId): boolean;
begin
  return tracker[t].state != T_FREE & tracker[t].state != T_RESERVED
       & tracker[t].state != T_HANDOVER & tracker[t].state != T_DRAIN;
end;

function TrackerPins(t: TrackerId): boolean;
begin
  return tracker[t].state = T_RUN | tracker[t].state = T_DRAIN
       | tracker[t].state = T_HANDOFF | tracker[t].state = T_YIELD;
end;

function TrackerParked(t: TrackerId): boolean;
begin
  return tracker[t].state = T_WAY_WAIT | tracker[t].state = T_BI_WAIT
       | tracker[t].state = T_HANDED | tracker[t].state = T_WOKEN;
end;

function TrackerHolds(t: TrackerId): boolean;
begin
  return tracker[t].state = T_RUN | TrackerParked(t);
end;

function BiOwns(b: BiId): boolean;
begin
  return bi[b].state = B_RUN | bi[b].state = B_HANDOFF;
end;

function Draining(o: HtId; l: LineId): boolean;
begin
  if o < TRACKERS then
    return tracker[o].state = T_DRAIN & tracker[o].line = l;
  endif;
  return bi[o - TRACKERS].state = B_DRAIN & bi[o - TRACKERS].line = l;
end;

function OwnerCount(l: LineId): 0..TRACKERS+BI_ENTRIES;
var n: 0..TRACKERS+BI_ENTRIES;
begin
  n := 0;
  for t: TrackerId do
    if TrackerOwns(t) then
      if tracker[t].line = l then n := n + 1; endif;
    endif;
  end;
  for b: BiId do
    if BiOwns(b) then
      if bi[b].line = l then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function LineOwned(l: LineId): boolean;
begin
  return OwnerCount(l) > 0;
end;

function LineOwner(l: LineId): HtId;
begin
  for t: TrackerId do
    if TrackerOwns(t) then
      if tracker[t].line = l then return t; endif;
    endif;
  end;
  for b: BiId do
    if BiOwns(b) then
      if bi[b].line = l then return TRACKERS + b; endif;
    endif;
  end;
  error "line has no owner";
  return 0;
end;

function WayPinned(s: SetId; w: WayId): boolean;
begin
  return exists t: TrackerId do
    TrackerPins(t) & SetOf(tracker[t].line) = s & tracker[t].way = w
  end;
end;

-- A new request may hit a way that only drainers of its own line pin.
function WayPinnedByOthers(s: SetId; w: WayId; l: LineId): boolean;
begin
  return exists t: TrackerId do
    TrackerPins(t) & SetOf(tracker[t].line) = s & tracker[t].way = w
    & !(tracker[t].state = T_DRAIN & tracker[t].line = l)
  end;
end;

function FreeTrackers(): 0..TRACKERS;
var n: 0..TRACKERS;
begin
  n := 0;
  for t: TrackerId do
    if tracker[t].state = T_FREE then n := n + 1; endif;
  end;
  return n;
end;

function FirstFreeTracker(): TrackerId;
begin
  for t: TrackerId do
    if tracker[t].state = T_FREE then return t; endif;
  end;
  error "no free tracker";
  return 0;
end;

function BiFree(): boolean;
begin
  return exists b: BiId do bi[b].state = B_FREE end;
end;

function FirstFreeBi(): BiId;
begin
  for b: BiId do
    if bi[b].state = B_FREE then return b; endif;
  end;
  error "no free BI entry";
  return 0;
end;

procedure FreeTracker(t: TrackerId);
begin
  undefine tracker[t];
  tracker[t].state := T_FREE;
end;

procedure FreeBi(b: BiId);
begin
  undefine bi[b];
  bi[b].state := B_FREE;
end;

procedure FreeEntry(e: EntryId);
begin
  undefine buffer[e];
  buffer[e].used := false;
  ListClear(chain[e]);
end;

-- PARK QUEUE
function ParkedInSet(s: SetId): boolean;
begin
  return exists i: 0..TRACKERS-1 do
    i < parked.count & SetOf(tracker[parked.item[i]].line) = s
  end;
end;

function OldestParkedInSet(s: SetId): TrackerOpt;
begin
  for i := 0 to TRACKERS-1 do
    if i < parked.count then
      if SetOf(tracker[parked.item[i]].line) = s then
        return parked.item[i];
      endif;
    endif;
  end;
  return TRACKERS;
end;

-- Oldest parked tracker of the set that still needs a way. A woken one is
-- still deciding, so nothing is handed until its replay resolves.
function HandTarget(s: SetId): TrackerOpt;
var p: TrackerId;
begin
  for i := 0 to TRACKERS-1 do
    if i < parked.count then
      p := parked.item[i];
      if SetOf(tracker[p].line) = s & !tracker[p].handed then
        if tracker[p].state = T_WOKEN then
          return TRACKERS + 1;
        endif;
        return p;
      endif;
    endif;
  end;
  return TRACKERS;
end;

function BiWaiters(): boolean;
begin
  return exists i: 0..TRACKERS-1 do
    i < parked.count
    & (tracker[parked.item[i]].state = T_BI_WAIT | tracker[parked.item[i]].state = T_HANDED)
  end;
end;

procedure ParkAppend(t: TrackerId);
begin
  assert parked.count < TRACKERS "park queue overflow";
  parked.item[parked.count] := t;
  parked.count := parked.count + 1;
end;

procedure ParkRemove(t: TrackerId);
var found: boolean;
begin
  found := false;
  for i := 0 to TRACKERS-1 do
    if i < parked.count then
      if parked.item[i] = t then found := true; endif;
      if found & i + 1 < parked.count then
        parked.item[i] := parked.item[i + 1];
      endif;
    endif;
  end;
  assert found "tracker missing from the park queue";
  parked.count := parked.count - 1;
  undefine parked.item[parked.count];
end;

-- REPLAY QUEUE
procedure ReplayPushHead(e: EntryId);
begin
  assert replay.count < REPLAY_SLOTS "replay queue overflow";
  replay.item[replay.count].head := true;
  replay.item[replay.count].entry := e;
  replay.count := replay.count + 1;
end;

procedure ReplayPushTracker(t: TrackerId);
begin
  assert replay.count < REPLAY_SLOTS "replay queue overflow";
  replay.item[replay.count].head := false;
  replay.item[replay.count].tracker := t;
  replay.count := replay.count + 1;
end;

procedure ReplayPop();
begin
  for i := 0 to REPLAY_SLOTS-2 do
    if i + 1 < replay.count then
      replay.item[i] := replay.item[i + 1];
    endif;
  end;
  replay.count := replay.count - 1;
  undefine replay.item[replay.count];
end;

-- WRITE QUEUE
procedure WqWrite(s: SetId; r: Row);
begin
  for i := 0 to WQ_ROWS-1 do
    if i < wq.count then
      if wq.set[i] = s then
        wq.row[i] := r;
        return;
      endif;
    endif;
  end;
  assert wq.count < WQ_ROWS "write queue overflow";
  wq.set[wq.count] := s;
  wq.row[wq.count] := r;
  wq.count := wq.count + 1;
end;

-- A row drains into its bank unless F1 reads that bank this cycle. When the
-- queue is full every row drains and F1 holds.
procedure WqDrain(hold: boolean; reading: boolean; read_set: SetId);
var kept: 0..WQ_ROWS;
begin
  kept := 0;
  for i := 0 to WQ_ROWS-1 do
    if i < wq.count then
      if !hold & reading & wq.set[i] = read_set then
        wq.set[kept] := wq.set[i];
        wq.row[kept] := wq.row[i];
        kept := kept + 1;
      else
        ram[wq.set[i]] := wq.row[i];
        ram_err[wq.set[i]] := false;
      endif;
    endif;
  end;
  for i := 0 to WQ_ROWS-1 do
    if i >= kept then
      undefine wq.set[i];
      undefine wq.row[i];
    endif;
  end;
  wq.count := kept;
end;

-- FINISH, DRAIN AND HANDOFF
procedure HandWay(t: TrackerId; p: TrackerId);
begin
  tracker[p].state := T_HANDED;
  tracker[p].handed := true;
  tracker[p].hand_way := tracker[t].way;
  tracker[p].hand_from := t;
  tracker[t].state := T_YIELD;
end;

-- Every way-wait tracker of the set retries, oldest first.
procedure WakeWayWaiters(s: SetId);
var p: TrackerId;
begin
  for i := 0 to TRACKERS-1 do
    if i < parked.count then
      p := parked.item[i];
      if tracker[p].state = T_WAY_WAIT & SetOf(tracker[p].line) = s then
        tracker[p].state := T_WOKEN;
        tracker[p].wake_has_bi := false;
        tracker[p].wake_has_handover := false;
        ReplayPushTracker(p);
      endif;
    endif;
  end;
end;

procedure FreeDrained(t: TrackerId);
var s: SetId;
begin
  s := SetOf(tracker[t].line);
  FreeTracker(t);
  freed[s] := COMMIT_WINDOW;
  WakeWayWaiters(s);
end;

-- A way is handed only at the finish, never while the tracker drains.
procedure SettleTracker(t: TrackerId; just_done: boolean);
var target: TrackerOpt;
begin
  if just_done then
    target := HandTarget(SetOf(tracker[t].line));
    if target < TRACKERS then
      HandWay(t, target);
      return;
    endif;
  endif;
  if tracker[t].pending.count > 0 then
    tracker[t].state := T_HANDOFF;
    undefine tracker[t].drain;
    ReplayPushHead(tracker[t].pending.item[0]);
  elsif just_done then
    tracker[t].state := T_DRAIN;
    tracker[t].drain := DRAIN_CYCLES;
  elsif tracker[t].drain > 1 then
    tracker[t].drain := tracker[t].drain - 1;
  else
    FreeDrained(t);
  endif;
end;

procedure SettleBi(b: BiId; just_done: boolean);
begin
  if bi[b].pending.count > 0 then
    bi[b].state := B_HANDOFF;
    undefine bi[b].drain;
    ReplayPushHead(bi[b].pending.item[0]);
  elsif just_done then
    bi[b].state := B_DRAIN;
    bi[b].drain := DRAIN_CYCLES;
  elsif bi[b].drain > 1 then
    bi[b].drain := bi[b].drain - 1;
  else
    FreeTracker(bi[b].handover);
    FreeBi(b);
  endif;
end;

procedure FinishTracker(t: TrackerId);
var l: LineId;
begin
  assert tracker[t].state = T_RUN "finish of a tracker that is not running";
  l := tracker[t].line;
  assert tracker[t].ticket = 0 "line completes out of arrival order";
  outstanding[l] := outstanding[l] - 1;
  undefine tracker[t].ticket;
  for e: EntryId do
    if buffer[e].used then
      if buffer[e].line = l then buffer[e].ticket := buffer[e].ticket - 1; endif;
    endif;
  end;
  for u: TrackerId do
    if u != t & TrackerHolds(u) then
      if tracker[u].line = l then tracker[u].ticket := tracker[u].ticket - 1; endif;
    endif;
  end;
  SettleTracker(t, true);
end;

-- The oldest tracker waiting for a BI entry wakes once its resources are free.
procedure Wake();
var p: TrackerId;
var b: BiId;
var h: TrackerId;
begin
  for i := 0 to TRACKERS-1 do
    if i < parked.count then
      p := parked.item[i];
      if tracker[p].state = T_HANDED | tracker[p].state = T_BI_WAIT then
        if !BiFree() then return; endif;
        if tracker[p].state = T_BI_WAIT & FreeTrackers() = 0 then return; endif;
        b := FirstFreeBi();
        bi[b].state := B_RESERVED;
        tracker[p].wake_has_bi := true;
        tracker[p].wake_bi := b;
        if tracker[p].state = T_BI_WAIT then
          h := FirstFreeTracker();
          tracker[h].state := T_HANDOVER;
          tracker[p].wake_has_handover := true;
          tracker[p].wake_handover := h;
        else
          tracker[p].wake_has_handover := false;
        endif;
        tracker[p].state := T_WOKEN;
        ReplayPushTracker(p);
        return;
      endif;
    endif;
  end;
end;

-- F5 COMMIT
procedure AddUpdate(var info: CommitInfo; l: LineId; o: HtId);
begin
  info.line[info.updates] := l;
  info.owner[info.updates] := o;
  info.updates := info.updates + 1;
end;

procedure Commit(var r: Request; var info: CommitInfo);
var s: SetId;
var t: TrackerId;
var o: HtId;
var b: BiId;
var vb: BiId;
var vt: TrackerId;
var e: EntryId;
var ticket: Ticket;
var list: EntryList;
begin
  undefine info;
  info.row_written := false;
  info.updates := 0;
  info.pin := false;
  if !r.valid then return; endif;

  -- a scrub writes its row back unchanged, and only when it logged
  if r.source = S_SCRUB then
    s := r.set;
    if r.covers & ram_err[s] then scrubbed[s] := true; endif;
    if r.write_row then
      assert RowEqual(r.new_row, golden[s]) "scrub changes a row";
      WqWrite(s, r.new_row);
      info.row_written := true;
      info.set := s;
      info.row := r.new_row;
    endif;
    return;
  endif;

  s := SetOf(r.line);
  if r.write_row then
    golden[s] := r.new_row;
    WqWrite(s, r.new_row);
    info.row_written := true;
    info.set := s;
    info.row := r.new_row;
  endif;

  -- link behind the owner
  if r.action = D_LINK then
    assert r.source = S_NEW "only new requests link";
    e := r.entry;
    o := r.owner;
    if LineOwned(r.line) then
      assert LineOwner(r.line) = o "link to a stale owner";
    else
      assert Draining(o, r.line) "link to an owner that has freed";
    endif;
    if o < TRACKERS then
      ListPush(tracker[o].pending, e);
      ListAppend(tracker[o].pending, chain[e]);
    else
      ListPush(bi[o - TRACKERS].pending, e);
      ListAppend(bi[o - TRACKERS].pending, chain[e]);
    endif;
    ListClear(chain[e]);

    -- a LINK sends a draining owner to handoff, visible again
    if Draining(o, r.line) then
      cover "LINK to a draining owner" true;
      if o < TRACKERS then
        tracker[o].state := T_HANDOFF;
        undefine tracker[o].drain;
        ReplayPushHead(tracker[o].pending.item[0]);
      else
        bi[o - TRACKERS].state := B_HANDOFF;
        undefine bi[o - TRACKERS].drain;
        ReplayPushHead(bi[o - TRACKERS].pending.item[0]);
      endif;
      AddUpdate(info, r.line, o);
    endif;
    assert tracker[r.tracker].state = T_RESERVED "reservation lost";
    FreeTracker(r.tracker);
    return;
  endif;

  -- takeover of a finished tracker by its pending head
  if r.action = D_TAKE then
    e := r.entry;
    t := r.owner;
    assert tracker[t].state = T_HANDOFF "takeover of a tracker not in handoff";
    assert tracker[t].pending.item[0] = e "takeover by a request that is not the head";
    ListPop(tracker[t].pending);
    tracker[t].state := T_RUN;
    tracker[t].ticket := buffer[e].ticket;
    FreeEntry(e);
    return;
  endif;

  -- allocate or park: collect the request and its followers
  t := r.taker;
  if r.source = S_NEW then
    e := r.entry;
    assert tracker[t].state = T_RESERVED "reservation lost";
    ticket := buffer[e].ticket;
    list := chain[e];
    FreeEntry(e);
    AddUpdate(info, r.line, t);
  elsif r.source = S_HEAD then
    e := r.entry;
    b := r.owner - TRACKERS;
    assert bi[b].state = B_HANDOFF "BI handover from an entry not in handoff";
    assert bi[b].pending.item[0] = e "BI handover to a request that is not the head";
    assert bi[b].handover = t "BI handover to the wrong tracker";
    assert tracker[t].state = T_HANDOVER "handover tracker lost";
    ticket := buffer[e].ticket;
    ListPop(bi[b].pending);
    list := bi[b].pending;
    FreeEntry(e);
    FreeBi(b);
    AddUpdate(info, r.line, t);
  else
    assert tracker[t].state = T_WOKEN "replay of a tracker that was not woken";
    ticket := tracker[t].ticket;
    list := tracker[t].pending;
  endif;

  -- victim into its BI entry
  if r.victim then
    vb := r.bi;
    assert r.victim_yield | !LineOwned(r.victim_line) "victim line has an owner";
    assert bi[vb].state = B_RESERVED "BI entry not reserved";
    bi[vb].state := B_RUN;
    bi[vb].line := r.victim_line;
    if r.victim_yield then
      vt := r.victim_from;
      assert tracker[vt].state = T_YIELD "handed way from a tracker not yielding";
      assert tracker[vt].line = r.victim_line "handed way holds another line";
      bi[vb].pending := tracker[vt].pending;
      bi[vb].handover := vt;
      undefine tracker[vt];
      tracker[vt].state := T_HANDOVER;
    else
      ListClear(bi[vb].pending);
      bi[vb].handover := r.handover;
      assert tracker[r.handover].state = T_HANDOVER "handover tracker lost";
    endif;
    AddUpdate(info, r.victim_line, TRACKERS + vb);
  endif;

  -- parked replay gives back what it did not use
  if r.source = S_PARKED then
    if tracker[t].wake_has_bi then
      if !(r.victim & r.bi = tracker[t].wake_bi) then
        bi[tracker[t].wake_bi].state := B_FREE;
      endif;
    endif;
    if tracker[t].wake_has_handover then
      if !(r.victim & r.handover = tracker[t].wake_handover) then
        FreeTracker(tracker[t].wake_handover);
      endif;
    endif;
  endif;

  -- no parked tracker of the set is overtaken
  if r.install then
    if r.source = S_PARKED then
      assert OldestParkedInSet(s) = t "parked tracker overtaken in its set";
    else
      assert !ParkedInSet(s) "new line installed past a parked tracker";
    endif;
  endif;

  if r.action = D_ALLOC then
    if r.source = S_PARKED then
      ParkRemove(t);
    endif;
    undefine tracker[t];
    tracker[t].state := T_RUN;
    tracker[t].line := r.line;
    tracker[t].way := r.way;
    tracker[t].ticket := ticket;
    tracker[t].pending := list;
    info.pin := true;
    info.pin_way := r.way;
  else
    if r.source = S_PARKED then
      assert !tracker[t].handed "handed replay parked again";
    else
      ParkAppend(t);
    endif;
    undefine tracker[t];
    tracker[t].state := r.park_state;
    tracker[t].line := r.line;
    tracker[t].ticket := ticket;
    tracker[t].pending := list;
    tracker[t].handed := false;

    -- its pins were read before a recent free of the set
    if r.park_state = T_WAY_WAIT & freed[s] > 0 then
      tracker[t].state := T_WOKEN;
      tracker[t].wake_has_bi := false;
      tracker[t].wake_has_handover := false;
      ReplayPushTracker(t);
    endif;
  endif;
end;

-- COMMIT SNOOP
procedure Snoop(var r: Request; info: CommitInfo; pins: boolean);
begin
  if !r.valid then return; endif;
  if r.source = S_SCRUB then
    if info.row_written then
      if r.set = info.set then
        r.row := info.row;
        r.err := false;
      endif;
    endif;
    return;
  endif;
  if info.row_written then
    if SetOf(r.line) = info.set then
      r.row := info.row;
      r.err := false;
      if pins & info.pin then r.busy[info.pin_way] := true; endif;
    endif;
  endif;
  for i := 0 to 1 do
    if i < info.updates then
      if info.line[i] = r.line then
        r.owned := true;
        r.owner := info.owner[i];
      endif;
    endif;
  end;
end;

-- F4 DECISION
procedure UpdateWay(var row: Row; w: WayId; l: LineId; drop: boolean);
begin
  if drop then
    InvalidEntry(row[w]);
  elsif row[w].valid then
    assert row[w].line = l "pinned way holds another line";
    row[w].version := (row[w].version + 1) % VERSIONS;
  else
    row[w].valid := true;
    row[w].line := l;
    row[w].version := 0;
  endif;
end;

procedure InstallWay(var d: Request; w: WayId);
begin
  d.action := D_ALLOC;
  d.way := w;
  d.install := true;
  d.write_row := true;
  d.new_row := d.row;
  d.new_row[w].valid := true;
  d.new_row[w].line := d.line;
  d.new_row[w].version := 0;
end;

procedure Park(var d: Request; reason: TrackerState; rewrite: boolean);
begin
  d.action := D_PARK;
  d.park_state := reason;
  d.write_row := rewrite;
  if rewrite then d.new_row := d.row; endif;
end;

procedure Miss(var d: Request; pick: WayId);
var s: SetId;
var free_way: boolean;
var fw: WayId;
var victims: 0..WAYS;
var vw: WayId;
var woken: boolean;
begin
  s := SetOf(d.line);
  woken := d.source = S_PARKED;
  assert !(exists w: WayId do d.row[w].valid & d.row[w].line = d.line end)
    "owned line found in the filter";

  -- parked trackers of the set go first
  if (!woken & ParkedInSet(s)) | (woken & OldestParkedInSet(s) != d.tracker) then
    Park(d, T_WAY_WAIT, false);
    return;
  endif;

  free_way := false;
  victims := 0;
  for w: WayId do
    if !d.busy[w] then
      if !d.row[w].valid then
        if !free_way then fw := w; endif;
        free_way := true;
      else
        if victims = 0 | w = pick then vw := w; endif;
        victims := victims + 1;
      endif;
    endif;
  end;

  if free_way then
    InstallWay(d, fw);
  elsif victims = 0 then
    Park(d, T_WAY_WAIT, false);
  elsif woken & tracker[d.tracker].wake_has_bi then
    InstallWay(d, vw);
    d.victim := true;
    d.victim_line := d.row[vw].line;
    d.victim_yield := false;
    d.bi := tracker[d.tracker].wake_bi;
    d.handover := tracker[d.tracker].wake_handover;
  elsif !BiWaiters() & BiFree() & FreeTrackers() > 0 then
    InstallWay(d, vw);
    d.victim := true;
    d.victim_line := d.row[vw].line;
    d.victim_yield := false;
    d.bi := FirstFreeBi();
    bi[d.bi].state := B_RESERVED;
    d.handover := FirstFreeTracker();
    tracker[d.handover].state := T_HANDOVER;
  else
    Park(d, T_BI_WAIT, false);
  endif;
end;

procedure DecideRequest(r: Request; var d: Request; kind: 0..1; pick: WayId);
var s: SetId;
var o: HtId;
var t: TrackerId;
var hit: boolean;
var hw: WayId;
begin
  d := r;
  if !r.valid then return; endif;
  s := SetOf(r.line);

  -- the forwarded view must equal the committed tables, where an owner seen
  -- before it finished may still be draining
  assert RowEqual(r.row, golden[s]) "decision row is not the newest row";
  if LineOwned(r.line) then
    assert r.owned "line CAM view misses the owner";
    assert r.owner = LineOwner(r.line) "line CAM view names the wrong owner";
  elsif r.owned then
    assert r.source = S_NEW & Draining(r.owner, r.line) "line CAM view names an owner that has freed";
  endif;

  d.install := false;
  d.victim := false;
  d.write_row := false;

  if r.source = S_NEW & r.owned then
    d.action := D_LINK;
    d.write_row := LINK_WRITES & kind = 1;
    if d.write_row then d.new_row := r.row; endif;
    return;
  endif;

  if r.source = S_HEAD then
    assert r.owned "replayed head finds no owner";
    o := r.owner;
    if o < TRACKERS then
      assert tracker[o].state = T_HANDOFF "replayed head finds its tracker not in handoff";
      assert tracker[o].pending.item[0] = r.entry "replayed request is not the head";
      d.action := D_TAKE;
      d.way := tracker[o].way;
      d.taker := o;
      d.write_row := true;
      d.new_row := r.row;
      UpdateWay(d.new_row, d.way, r.line, kind = 1);
      return;
    endif;
    assert bi[o - TRACKERS].state = B_HANDOFF "replayed head finds its BI entry not in handoff";
    assert bi[o - TRACKERS].pending.item[0] = r.entry "replayed request is not the BI head";
    d.taker := bi[o - TRACKERS].handover;
    Miss(d, pick);
    return;
  endif;

  if r.source = S_PARKED then
    t := r.tracker;
    assert r.owned & r.owner = t "parked tracker lost its line";
    d.taker := t;
    if tracker[t].handed then
      InstallWay(d, tracker[t].hand_way);
      d.victim := true;
      d.victim_yield := true;
      d.victim_from := tracker[t].hand_from;
      d.victim_line := tracker[tracker[t].hand_from].line;
      d.bi := tracker[t].wake_bi;
      return;
    endif;
    Miss(d, pick);
    return;
  endif;

  -- new request, no owner
  d.taker := r.tracker;
  hit := false;
  for w: WayId do
    if r.row[w].valid then
      if r.row[w].line = r.line then
        hit := true;
        hw := w;
      endif;
    endif;
  end;
  if hit then
    assert !WayPinnedByOthers(s, hw, r.line) "unowned line sits in a pinned way";
    if WayPinned(s, hw) then
      cover "new tracker on the way of a draining one" true;
    endif;
    d.action := D_ALLOC;
    d.way := hw;
    d.write_row := true;
    d.new_row := r.row;
    UpdateWay(d.new_row, hw, r.line, kind = 1);
  else
    Miss(d, pick);
  endif;
end;

-- Only the operation that decided on its own RAM read of the error logs it,
-- and it always writes its row, which takes the error out of the RAM.
procedure Decide(r: Request; var d: Request; kind: 0..1; pick: WayId);
var s: SetId;
begin
  if r.valid & r.source = S_SCRUB then
    d := r;
    s := r.set;
    assert RowEqual(r.row, golden[s]) "scrub row is not the newest row";
    d.action := D_SCRUB;
    d.write_row := r.err;
    if r.err then
      d.new_row := r.row;
      cover "scrub writes a corrected row" true;
    endif;
    if r.covers & !r.err then
      cover "scrub decides on a newer row over the error" true;
    endif;
  else
    DecideRequest(r, d, kind, pick);
  endif;
  if r.valid & r.err then
    logs := logs + 1;
    if !d.write_row then
      d.write_row := true;
      d.new_row := r.row;
    endif;
    if r.source != S_SCRUB then
      cover "request logs the error" true;
    endif;
  endif;
  if r.valid then
    undefine d.err;
  endif;
end;

-- INGRESS
function IsHead(r: Request; l: LineId): boolean;
begin
  return r.valid & r.source = S_NEW & r.line = l;
end;

function SharedFree(): boolean;
begin
  return exists e: EntryId do e >= REQUESTERS & !buffer[e].used end;
end;

procedure Arrive(requester: RequesterId; l: LineId; grant: Request);
var e: EntryId;
var heads: 0..ENTRIES;
var h: EntryId;
begin
  e := requester;
  if buffer[requester].used then
    for f: EntryId do
      if f >= REQUESTERS & !buffer[f].used then e := f; endif;
    end;
  endif;
  assert !buffer[e].used "arrival without credit";
  buffer[e].used := true;
  buffer[e].line := l;
  buffer[e].ticket := outstanding[l];
  ListClear(chain[e]);
  outstanding[l] := outstanding[l] + 1;

  -- line CAM over chain heads that have not committed
  heads := 0;
  for p: RequesterId do
    for i := 0 to ENTRIES-1 do
      if i < arrival[p].count then
        if buffer[arrival[p].item[i]].line = l then
          h := arrival[p].item[i];
          heads := heads + 1;
        endif;
      endif;
    end;
  end;
  if IsHead(grant, l) then h := grant.entry; heads := heads + 1; endif;
  if IsHead(stage_a1, l) then h := stage_a1.entry; heads := heads + 1; endif;
  if IsHead(stage_f1, l) then h := stage_f1.entry; heads := heads + 1; endif;
  if IsHead(stage_f2, l) then h := stage_f2.entry; heads := heads + 1; endif;
  if IsHead(stage_f3, l) then h := stage_f3.entry; heads := heads + 1; endif;
  if IsHead(stage_f4, l) then h := stage_f4.entry; heads := heads + 1; endif;
  if IsHead(stage_f5, l) then h := stage_f5.entry; heads := heads + 1; endif;
  assert heads <= 1 "two queued chain heads for one line";

  if heads = 1 then
    ListPush(chain[h], e);
  else
    ListPush(arrival[requester], e);
  endif;
end;

-- START
ruleset faulty: 0..1 do
startstate "reset"
begin
  for e: EntryId do
    FreeEntry(e);
  end;
  for p: RequesterId do
    ListClear(arrival[p]);
  end;
  undefine replay;
  replay.count := 0;
  for t: TrackerId do
    FreeTracker(t);
  end;
  for b: BiId do
    FreeBi(b);
  end;
  undefine parked;
  parked.count := 0;
  for s: SetId do
    for w: WayId do
      InvalidEntry(ram[s][w]);
      InvalidEntry(golden[s][w]);
    end;
  end;
  undefine wq;
  wq.count := 0;
  ClearRequest(stage_a1);
  ClearRequest(stage_f1);
  ClearRequest(stage_f2);
  ClearRequest(stage_f3);
  ClearRequest(stage_f4);
  ClearRequest(stage_f5);
  for l: LineId do
    outstanding[l] := 0;
  end;
  for s: SetId do
    freed[s] := 0;
    ram_err[s] := false;
    scrubbed[s] := false;
  end;
  if faulty = 1 & ERRORS then
    ram_err[SCRUB_SET] := true;
  endif;
  logs := 0;
  draining := false;
  stalled := 0;
end;
end;

-- DRAIN
function EagerFinish(): 0..TRACKERS+BI_ENTRIES;
begin
  for t: TrackerId do
    if tracker[t].state = T_RUN then return t + 1; endif;
  end;
  for b: BiId do
    if bi[b].state = B_RUN then return TRACKERS + b + 1; endif;
  end;
  return 0;
end;

function Released(): 0..TRACKERS+BI_ENTRIES;
var n: 0..TRACKERS+BI_ENTRIES;
begin
  n := 0;
  for t: TrackerId do
    if tracker[t].state = T_FREE then n := n + 1; endif;
  end;
  for b: BiId do
    if bi[b].state = B_FREE then n := n + 1; endif;
  end;
  return n;
end;

function Quiescent(): boolean;
begin
  return (forall t: TrackerId do tracker[t].state = T_FREE end)
       & (forall b: BiId do bi[b].state = B_FREE end)
       & (forall e: EntryId do !buffer[e].used end)
       & !stage_a1.valid & !stage_f1.valid & !stage_f2.valid
       & !stage_f3.valid & !stage_f4.valid & !stage_f5.valid;
end;

-- Draining starts only with the pipeline empty. Idle cycles empty it, and a
-- stuck state stays stuck through them, so far fewer drain states are stored.
rule "start draining"
  !draining & !Quiescent()
  & !stage_a1.valid & !stage_f1.valid & !stage_f2.valid
  & !stage_f3.valid & !stage_f4.valid & !stage_f5.valid
==>
begin
  draining := true;
  stalled := 0;
end;

rule "stop draining"
  draining & Quiescent()
==>
begin
  draining := false;
  stalled := 0;
end;

-- ONE CLOCK CYCLE
ruleset incoming: 0..REQUESTERS*LINES do
ruleset finish: 0..TRACKERS+BI_ENTRIES do
ruleset choice: 0..1 do
ruleset kind: 0..1 do
ruleset pick: WayId do
ruleset scrub: 0..1 do
rule "cycle"
  (incoming = 0 | !buffer[(incoming - 1) / LINES].used | SharedFree())
  & (incoming = 0 | !ram_err[SCRUB_SET] | SetOf((incoming - 1) % LINES) = SCRUB_SET)
  & (finish = 0
    | (finish <= TRACKERS & tracker[finish - 1].state = T_RUN)
    | (finish > TRACKERS & bi[finish - TRACKERS - 1].state = B_RUN))
  & (choice = 0
    | (arrival[0].count > 0 & arrival[1].count > 0 & replay.count = 0
       & wq.count < WQ_ROWS & FreeTrackers() > HANDOVER_RESERVE & scrub = 0))
  & ((kind = 0 & pick = 0) | stage_f4.valid)
  & (pick = 0 | VICTIM_CHOICE)
  & (kind = 0 | DROPS | LINK_WRITES)
  & (scrub = 0 | (SCRUBS & replay.count = 0 & wq.count < WQ_ROWS & !ScrubInFlight()
                  & ScrubUseful()))
  & (!draining | (incoming = 0 & choice = 0 & kind = 0 & pick = 0 & scrub = 0
                  & finish = EagerFinish()))
==>
var hold: boolean;
var reading: boolean;
var read_set: SetId;
var grant: Request;
var view: Request;
var decision: Request;
var info: CommitInfo;
var p: RequesterId;
var t: TrackerId;
var e: EntryId;
var progress: boolean;
var released: 0..TRACKERS+BI_ENTRIES;
begin
  hold := wq.count = WQ_ROWS;
  progress := finish != 0 | (stage_f5.valid & stage_f5.action != D_PARK)
            | (stage_f5.valid & stage_f5.source != S_PARKED);
  released := Released();
  ClearRequest(grant);

  -- F2 samples the pins of its set
  if stage_f2.valid & stage_f2.source != S_SCRUB then
    for w: WayId do
      stage_f2.busy[w] := WayPinned(SetOf(stage_f2.line), w);
    end;
  endif;

  -- A0 grant, replay first
  if !hold then
    if replay.count > 0 then
      grant.valid := true;
      if replay.item[0].head then
        grant.source := S_HEAD;
        grant.entry := replay.item[0].entry;
        grant.line := buffer[grant.entry].line;
      else
        grant.source := S_PARKED;
        grant.tracker := replay.item[0].tracker;
        grant.line := tracker[grant.tracker].line;
      endif;
      ReplayPop();
    elsif scrub > 0 then
      -- a free slot, or a forced scrub in place of a new request
      grant.valid := true;
      grant.source := S_SCRUB;
      grant.set := SCRUB_SET;
    elsif (arrival[0].count > 0 | arrival[1].count > 0)
          & FreeTrackers() > HANDOVER_RESERVE then
      if arrival[0].count > 0 & arrival[1].count > 0 then
        p := choice;
      elsif arrival[0].count > 0 then
        p := 0;
      else
        p := 1;
      endif;
      e := arrival[p].item[0];
      ListPop(arrival[p]);
      t := FirstFreeTracker();
      tracker[t].state := T_RESERVED;
      grant.valid := true;
      grant.source := S_NEW;
      grant.entry := e;
      grant.tracker := t;
      grant.line := buffer[e].line;
    endif;
  endif;

  -- F1 read of the RAM row, the write queue and the line CAM
  reading := !hold & stage_f1.valid;
  ClearRequest(view);
  if reading then
    view := stage_f1;
    read_set := OpSet(stage_f1);
    view.row := ram[read_set];
    view.err := ram_err[read_set];
    if view.source = S_SCRUB then
      view.covers := ram_err[read_set];
    endif;
    for i := 0 to WQ_ROWS-1 do
      if i < wq.count then
        if wq.set[i] = read_set then
          view.row := wq.row[i];
          view.err := false;
        endif;
      endif;
    end;
    if view.source != S_SCRUB then
      view.owned := LineOwned(view.line);
      if view.owned then
        view.owner := LineOwner(view.line);
      endif;
    endif;
  else
    read_set := 0;
  endif;

  -- ingress
  if incoming > 0 then
    Arrive((incoming - 1) / LINES, (incoming - 1) % LINES, grant);
  endif;

  -- write queue drain, then F5 commit
  WqDrain(hold, reading, read_set);
  Commit(stage_f5, info);

  -- stages from F1 to F4 take the commit for their set and line
  if SNOOP_ALL_STAGES then
    Snoop(view, info, false);
    Snoop(stage_f2, info, true);
  endif;
  Snoop(stage_f3, info, true);
  Snoop(stage_f4, info, true);

  -- F4 decision
  Decide(stage_f4, decision, kind, pick);

  -- transactions that end this cycle
  if finish > 0 & finish <= TRACKERS then
    FinishTracker(finish - 1);
  elsif finish > TRACKERS then
    assert bi[finish - TRACKERS - 1].state = B_RUN "finish of an idle BI entry";
    SettleBi(finish - TRACKERS - 1, true);
  endif;

  -- drain and wake
  for s: SetId do
    if freed[s] > 0 then freed[s] := freed[s] - 1; endif;
  end;
  for u: TrackerId do
    if tracker[u].state = T_DRAIN & finish != u + 1 then
      SettleTracker(u, false);
    endif;
  end;
  for b: BiId do
    if bi[b].state = B_DRAIN & finish != TRACKERS + b + 1 then
      SettleBi(b, false);
    endif;
  end;
  Wake();

  -- a drain that stops moving is a deadlock or a livelock
  if draining then
    if progress | Released() > released | Quiescent() then
      stalled := 0;
    else
      assert stalled < DRAIN_PATIENCE "drain makes no progress";
      stalled := stalled + 1;
    endif;
  endif;

  -- Once the error is out of the RAM and no operation carries it, no log
  -- can follow, so the state joins the runs that had no error.
  if !(exists s: SetId do ram_err[s] end) then
    for s: SetId do scrubbed[s] := false; end;
    if view.valid & view.source = S_SCRUB then view.covers := false; endif;
    if stage_f2.valid & stage_f2.source = S_SCRUB then stage_f2.covers := false; endif;
    if stage_f3.valid & stage_f3.source = S_SCRUB then stage_f3.covers := false; endif;
    if decision.valid & decision.source = S_SCRUB then decision.covers := false; endif;
    if !(view.valid & view.err) & !(stage_f2.valid & stage_f2.err)
       & !(stage_f3.valid & stage_f3.err) then
      logs := 0;
    endif;
  endif;

  -- advance
  stage_f5 := decision;
  stage_f4 := stage_f3;
  stage_f3 := stage_f2;
  if hold then
    ClearRequest(stage_f2);
  else
    stage_f2 := view;
    stage_f1 := stage_a1;
    stage_a1 := grant;
  endif;
end;
end;
end;
end;
end;
end;
end;

-- CHECKS
function EntryPlaces(e: EntryId): 0..16;
var n: 0..16;
begin
  n := 0;
  for p: RequesterId do
    for i := 0 to ENTRIES-1 do
      if i < arrival[p].count then
        if arrival[p].item[i] = e then n := n + 1; endif;
      endif;
    end;
  end;
  for h: EntryId do
    if ListHas(chain[h], e) then n := n + 1; endif;
  end;
  for t: TrackerId do
    if TrackerOwns(t) then
      if ListHas(tracker[t].pending, e) then n := n + 1; endif;
    endif;
  end;
  for b: BiId do
    if BiOwns(b) then
      if ListHas(bi[b].pending, e) then n := n + 1; endif;
    endif;
  end;
  if stage_a1.valid & stage_a1.source = S_NEW & stage_a1.entry = e then n := n + 1; endif;
  if stage_f1.valid & stage_f1.source = S_NEW & stage_f1.entry = e then n := n + 1; endif;
  if stage_f2.valid & stage_f2.source = S_NEW & stage_f2.entry = e then n := n + 1; endif;
  if stage_f3.valid & stage_f3.source = S_NEW & stage_f3.entry = e then n := n + 1; endif;
  if stage_f4.valid & stage_f4.source = S_NEW & stage_f4.entry = e then n := n + 1; endif;
  if stage_f5.valid & stage_f5.source = S_NEW & stage_f5.entry = e then n := n + 1; endif;
  return n;
end;

function TicketsConsistent(): boolean;
var seen: array[LineId] of 0..(1 << (ENTRIES + TRACKERS)) - 1;
var bit: 0..(1 << (ENTRIES + TRACKERS - 1));
begin
  for l: LineId do seen[l] := 0; end;
  for e: EntryId do
    if buffer[e].used then
      bit := 1 << buffer[e].ticket;
      if (seen[buffer[e].line] & bit) != 0 then return false; endif;
      seen[buffer[e].line] := seen[buffer[e].line] | bit;
    endif;
  end;
  for t: TrackerId do
    if TrackerHolds(t) then
      bit := 1 << tracker[t].ticket;
      if (seen[tracker[t].line] & bit) != 0 then return false; endif;
      seen[tracker[t].line] := seen[tracker[t].line] | bit;
    endif;
  end;
  return forall l: LineId do seen[l] = (1 << outstanding[l]) - 1 end;
end;

function IsListHead(e: EntryId): boolean;
begin
  return (exists t: TrackerId do
            tracker[t].state = T_HANDOFF & tracker[t].pending.item[0] = e end)
       | (exists b: BiId do
            bi[b].state = B_HANDOFF & bi[b].pending.item[0] = e end);
end;

function ReplayedHeadValid(r: Request): boolean;
begin
  return !(r.valid & r.source = S_HEAD) | IsListHead(r.entry);
end;

function CommittedMatches(s: SetId): boolean;
begin
  for i := 0 to WQ_ROWS-1 do
    if i < wq.count then
      if wq.set[i] = s then return RowEqual(wq.row[i], golden[s]); endif;
    endif;
  end;
  return RowEqual(ram[s], golden[s]);
end;

invariant "every request sits in exactly one place"
  forall e: EntryId do
    (buffer[e].used -> EntryPlaces(e) = 1) & (!buffer[e].used -> EntryPlaces(e) = 0)
  end;

invariant "no request is lost or duplicated"
  TicketsConsistent();

invariant "one owner per line"
  forall l: LineId do OwnerCount(l) <= 1 end;

invariant "no tag twice in a row"
  forall s: SetId do forall v: WayId do forall w: WayId do
    v < w -> !(golden[s][v].valid & golden[s][w].valid
               & golden[s][v].line = golden[s][w].line)
  end end end;

invariant "RAM and write queue hold the committed rows"
  forall s: SetId do CommittedMatches(s) end;

invariant "write queue holds one row per set"
  forall i: 0..WQ_ROWS-1 do forall j: 0..WQ_ROWS-1 do
    (i < j & j < wq.count) -> wq.set[i] != wq.set[j]
  end end;

invariant "pinned way holds its own line"
  forall t: TrackerId do
    (TrackerPins(t) & tracker[t].state != T_DRAIN) ->
      (!golden[SetOf(tracker[t].line)][tracker[t].way].valid
       | golden[SetOf(tracker[t].line)][tracker[t].way].line = tracker[t].line)
  end;

-- A new tracker may start on the way of a draining tracker of its line, and
-- may hand that way on before the drain ends.
invariant "one live tracker per way"
  forall t: TrackerId do forall u: TrackerId do
    (t < u & TrackerPins(t) & TrackerPins(u)
     & SetOf(tracker[t].line) = SetOf(tracker[u].line) & tracker[t].way = tracker[u].way) ->
      (tracker[t].state = T_DRAIN | tracker[u].state = T_DRAIN)
  end end;

invariant "an owned line in the filter sits in its owner's way"
  forall s: SetId do forall w: WayId do
    (golden[s][w].valid & LineOwned(golden[s][w].line)) ->
      (LineOwner(golden[s][w].line) < TRACKERS
       & TrackerPins(LineOwner(golden[s][w].line))
       & tracker[LineOwner(golden[s][w].line)].way = w)
  end end;

invariant "replayed heads are list heads"
  (forall i: 0..REPLAY_SLOTS-1 do
     (i < replay.count & replay.item[i].head) -> IsListHead(replay.item[i].entry)
   end)
  & ReplayedHeadValid(stage_a1) & ReplayedHeadValid(stage_f1) & ReplayedHeadValid(stage_f2)
  & ReplayedHeadValid(stage_f3) & ReplayedHeadValid(stage_f4);

invariant "an error is logged at most once"
  logs <= 1;

invariant "an error a scrub has read is on its way out of the RAM"
  forall s: SetId do (scrubbed[s] & ram_err[s]) -> WqHasSet(s) end;
