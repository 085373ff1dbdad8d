-- Stashing into a named agent's cache, on the coherence protocol of one home slice.

const
  AGENT_COUNT: 3;
  LINE_COUNT: 1;
  QUEUE_DEPTH: 4;                  -- every agent plus the I/O requester

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Bit: 0..1;
  QueueIndex: 0..QUEUE_DEPTH - 1;
  QueueCount: 0..QUEUE_DEPTH;

  -- The low half is written by agents and atomics, the high half by the I/O
  -- byte mask, so a partial-write merge that loses either side is visible.
  Value: record
    low: Bit;
    high: Bit;
  end;

  CacheState: enum { CACHE_I, CACHE_S, CACHE_E, CACHE_O, CACHE_M };
  FilterState: enum { FILTER_I, FILTER_S, FILTER_O, FILTER_U };
  Opcode: enum {
    READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT,
    STASH_ONCE_SHARED, STASH_ONCE_UNIQUE,
    WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL,
    WRITE_UNIQUE_FULL_STASH, WRITE_UNIQUE_PTL_STASH,
    STASH_FILL_SHARED, STASH_FILL_UNIQUE   -- agent side of an accepted offer
  };
  SnoopOpcode: enum {
    SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_UNIQUE, SNP_UNIQUE_DATA,
    SNP_STASH_SHARED, SNP_STASH_UNIQUE
  };
  ResponseOpcode: enum { COMP, COMP_DATA, DATA_PULL };
  SnoopResponseOpcode: enum { SNP_RESP, SNP_RESP_FWD_FAILED, SNP_RESP_DATA, SNP_RESP_STASH };
  CopyBackOpcode: enum { COPY_BACK_DIRTY, COPY_BACK_CLEAN, COPY_BACK_INVALID };
  Source: enum { FROM_AGENT, FROM_IO };

  -- Offer to the target of a stash that the decision placed
  OfferState: enum {
    OFFER_WAIT,                    -- snoop answers or line data still owed
    OFFER_OUT,                     -- SnpStash sent, answer owed
    OFFER_ACCEPTED,
    OFFER_REPLAY,                  -- declined, replay by HTID owed
    OFFER_DONE                     -- declined and replayed
  };

  Requester: record
    source: Source;
    agent: Agent;                  -- FROM_AGENT only
  end;

  -- AGENT SIDE
  AgentLine: record
    state: CacheState;
    data: Value;                   -- undefined in CACHE_I
    busy: boolean;                 -- one request or accepted stash per line
    opcode: Opcode;
    bufferState: CacheState;       -- writeback buffer while a WriteBack waits
    bufferData: Value;
  end;

  -- CHANNELS
  -- One slot per message class and agent and line. Slots are unordered with
  -- respect to each other, and a send into a full slot is an error.
  Snoop: record
    opcode: SnoopOpcode;
    forwardTo: Agent;
  end;

  Response: record
    opcode: ResponseOpcode;
    grant: CacheState;             -- undefined on a StashOnce completion
    data: Value;
  end;

  SnoopResponse: record
    opcode: SnoopResponseOpcode;
    dirty: boolean;
    data: Value;
    accept: boolean;               -- SNP_RESP_STASH only
  end;

  CopyBack: record
    opcode: CopyBackOpcode;
    data: Value;
  end;

  Channel: record
    snoop: Snoop;                  -- SNP, home to agent
    response: Response;            -- RSP or DAT, home or forwarder to agent
    snoopResponse: SnoopResponse;  -- RSP or DAT, agent to home
    compAck: boolean;              -- RSP, agent to home
    copyBack: CopyBack;            -- DAT, agent to home
  end;

  -- HOME SIDE
  Entry: record
    state: FilterState;
    owner: Agent;                  -- FILTER_O and FILTER_U only
    sharers: array [Agent] of boolean;
  end;

  Waiter: record
    who: Requester;
    opcode: Opcode;
    target: Agent;                 -- stash requests only
  end;

  LineQueue: record
    count: QueueCount;
    item: array [QueueIndex] of Waiter;
  end;

  ArrivalLog: record
    count: QueueCount;
    item: array [QueueIndex] of Requester;
  end;

  Tracker: record
    busy: boolean;
    opcode: Opcode;
    who: Requester;
    grantee: Agent;                     -- requester, or the target of a placed stash
    snoops: array [Agent] of boolean;   -- responses still owed
    forwarder: Agent;                   -- undefined once retired
    grant: CacheState;                  -- grant on a memory fallback or upgrade
    replied: boolean;
    waitAck: boolean;
    waitCopyBack: boolean;
    hasData: boolean;
    dirty: boolean;
    data: Value;
    target: Agent;                      -- placed stash only
    offer: OfferState;                  -- placed stash only
    supplier: Agent;                    -- StashOnceShared forward source, undefined for memory
    waitTargetAck: boolean;
    answered: boolean;                  -- B of an I/O write sent ahead of the replay
  end;

var
  agents: array [Agent] of array [Line] of AgentLine;
  channel: array [Agent] of array [Line] of Channel;
  filter: array [Line] of Entry;
  tracker: array [Line] of Tracker;
  queue: array [Line] of LineQueue;
  arrivals: array [Line] of ArrivalLog;
  ioBusy: array [Line] of boolean;
  memory: array [Line] of Value;
  golden: array [Line] of Value;

-- HELPERS

function Dirty(state: CacheState): boolean;
begin
  return state = CACHE_M | state = CACHE_O;
end;

function Holds(a: Agent; l: Line): boolean;
begin
  if agents[a][l].state != CACHE_I then
    return true;
  endif;
  return agents[a][l].busy & agents[a][l].opcode = WRITE_BACK
         & agents[a][l].bufferState != CACHE_I;
end;

function StashOnce(opcode: Opcode): boolean;
begin
  return opcode = STASH_ONCE_SHARED | opcode = STASH_ONCE_UNIQUE;
end;

function WriteStash(opcode: Opcode): boolean;
begin
  return opcode = WRITE_UNIQUE_FULL_STASH | opcode = WRITE_UNIQUE_PTL_STASH;
end;

function StashFill(opcode: Opcode): boolean;
begin
  return opcode = STASH_FILL_SHARED | opcode = STASH_FILL_UNIQUE;
end;

function Offer(opcode: SnoopOpcode): boolean;
begin
  return opcode = SNP_STASH_SHARED | opcode = SNP_STASH_UNIQUE;
end;

-- At most one stash is queued or open per line, to keep the run short.
function StashPending(l: Line): boolean;
begin
  if tracker[l].busy & (StashOnce(tracker[l].opcode) | WriteStash(tracker[l].opcode)) then
    return true;
  endif;
  return exists i: QueueIndex do
    i < queue[l].count & (StashOnce(queue[l].item[i].opcode) | WriteStash(queue[l].item[i].opcode))
  endexists;
end;

function Placed(l: Line): boolean;
begin
  return tracker[l].busy & !isundefined(tracker[l].offer);
end;

function SameRequester(x: Requester; y: Requester): boolean;
begin
  if x.source != y.source then
    return false;
  endif;
  if x.source = FROM_AGENT then
    return x.agent = y.agent;
  endif;
  return true;
end;

function OtherCount(l: Line; r: Agent): 0..AGENT_COUNT;
var count: 0..AGENT_COUNT;
begin
  count := 0;
  for a: Agent do
    if a != r & filter[l].sharers[a] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function SnoopsDone(l: Line): boolean;
begin
  if !isundefined(tracker[l].forwarder) then
    return false;
  endif;
  return forall a: Agent do !tracker[l].snoops[a] endforall;
end;

function MessageInFlight(l: Line): boolean;
begin
  return exists a: Agent do
    !isundefined(channel[a][l].snoop.opcode)
    | !isundefined(channel[a][l].response.opcode)
    | !isundefined(channel[a][l].snoopResponse.opcode)
    | channel[a][l].compAck
    | !isundefined(channel[a][l].copyBack.opcode)
  endexists;
end;

function Toggle(b: Bit): Bit;
begin
  return 1 - b;
end;

-- ARRIVAL ORDER

procedure Arrive(l: Line; who: Requester; opcode: Opcode; target: Agent);
begin
  assert queue[l].count < QUEUE_DEPTH "pending queue overflow";
  queue[l].item[queue[l].count].who := who;
  queue[l].item[queue[l].count].opcode := opcode;
  if StashOnce(opcode) | WriteStash(opcode) then
    queue[l].item[queue[l].count].target := target;
  endif;
  queue[l].count := queue[l].count + 1;

  assert arrivals[l].count < QUEUE_DEPTH "arrival log overflow";
  arrivals[l].item[arrivals[l].count] := who;
  arrivals[l].count := arrivals[l].count + 1;
end;

-- Observer only. A request completes when its requester sees the first
-- response that ends it, and that must follow the arrival order of the line.
procedure Complete(l: Line; who: Requester);
begin
  assert arrivals[l].count > 0 "completion with no request";
  assert SameRequester(arrivals[l].item[0], who) "completion out of arrival order";
  for i: 0..QUEUE_DEPTH - 2 do
    arrivals[l].item[i] := arrivals[l].item[i + 1];
  endfor;
  undefine arrivals[l].item[QUEUE_DEPTH - 1];
  arrivals[l].count := arrivals[l].count - 1;
end;

procedure CompleteAgent(l: Line; a: Agent);
var who: Requester;
begin
  who.source := FROM_AGENT;
  who.agent := a;
  Complete(l, who);
end;

-- MESSAGES

procedure SendSnoop(a: Agent; l: Line; opcode: SnoopOpcode);
begin
  assert isundefined(channel[a][l].snoop.opcode) "second snoop in flight";
  channel[a][l].snoop.opcode := opcode;
  tracker[l].snoops[a] := true;
end;

procedure SendForward(a: Agent; l: Line; opcode: SnoopOpcode; r: Agent);
begin
  assert isundefined(channel[a][l].snoop.opcode) "second snoop in flight";
  channel[a][l].snoop.opcode := opcode;
  channel[a][l].snoop.forwardTo := r;
  tracker[l].forwarder := a;
end;

procedure SendOffer(a: Agent; l: Line; opcode: SnoopOpcode);
begin
  assert isundefined(channel[a][l].snoop.opcode) "second snoop in flight";
  channel[a][l].snoop.opcode := opcode;
  tracker[l].offer := OFFER_OUT;
end;

procedure SendComp(a: Agent; l: Line; grant: CacheState);
begin
  assert isundefined(channel[a][l].response.opcode) "second response in flight";
  channel[a][l].response.opcode := COMP;
  channel[a][l].response.grant := grant;
end;

-- The StashOnce completion carries no grant.
procedure SendStashComp(a: Agent; l: Line);
begin
  assert isundefined(channel[a][l].response.opcode) "second response in flight";
  channel[a][l].response.opcode := COMP;
end;

procedure SendCompData(a: Agent; l: Line; grant: CacheState; data: Value);
begin
  assert isundefined(channel[a][l].response.opcode) "second response in flight";
  channel[a][l].response.opcode := COMP_DATA;
  channel[a][l].response.grant := grant;
  channel[a][l].response.data := data;
end;

procedure SendDataPull(a: Agent; l: Line);
begin
  assert isundefined(channel[a][l].response.opcode) "second response in flight";
  channel[a][l].response.opcode := DATA_PULL;
end;

procedure SendSnoopResponse(a: Agent; l: Line; opcode: SnoopResponseOpcode;
                            dirty: boolean; data: Value);
begin
  assert isundefined(channel[a][l].snoopResponse.opcode) "second snoop response in flight";
  channel[a][l].snoopResponse.opcode := opcode;
  if opcode = SNP_RESP_DATA then
    channel[a][l].snoopResponse.dirty := dirty;
    channel[a][l].snoopResponse.data := data;
  endif;
end;

procedure SendOfferResponse(a: Agent; l: Line; accept: boolean);
begin
  assert isundefined(channel[a][l].snoopResponse.opcode) "second snoop response in flight";
  channel[a][l].snoopResponse.opcode := SNP_RESP_STASH;
  channel[a][l].snoopResponse.accept := accept;
end;

procedure SendCompAck(a: Agent; l: Line);
begin
  assert !channel[a][l].compAck "second CompAck in flight";
  channel[a][l].compAck := true;
end;

procedure SendCopyBack(a: Agent; l: Line; opcode: CopyBackOpcode; data: Value);
begin
  assert isundefined(channel[a][l].copyBack.opcode) "second copy-back in flight";
  channel[a][l].copyBack.opcode := opcode;
  if opcode = COPY_BACK_DIRTY | opcode = COPY_BACK_CLEAN then
    channel[a][l].copyBack.data := data;
  endif;
end;

-- FILTER ENTRY

procedure SetUnique(l: Line; r: Agent);
begin
  filter[l].state := FILTER_U;
  filter[l].owner := r;
  for a: Agent do
    filter[l].sharers[a] := (a = r);
  endfor;
end;

procedure ClearEntry(l: Line);
begin
  filter[l].state := FILTER_I;
  undefine filter[l].owner;
  for a: Agent do
    filter[l].sharers[a] := false;
  endfor;
end;

procedure RemoveHolder(l: Line; r: Agent);
begin
  if !filter[l].sharers[r] then
    return;
  endif;
  filter[l].sharers[r] := false;
  if forall a: Agent do !filter[l].sharers[a] endforall then
    ClearEntry(l);
  elsif filter[l].state = FILTER_O & filter[l].owner = r then
    filter[l].state := FILTER_S;
    undefine filter[l].owner;
  endif;
end;

-- MEMORY

-- Every memory read for a requester must see current data, because only the
-- designated owner can be dirty and it is always snooped first.
procedure ReplyFromMemory(l: Line; r: Agent; grant: CacheState);
begin
  assert memory[l] = golden[l] "memory read returns stale data";
  SendCompData(r, l, grant, memory[l]);
  tracker[l].replied := true;
end;

-- TRACKER

procedure FinishTracker(l: Line);
begin
  undefine tracker[l];
  tracker[l].busy := false;
  for a: Agent do
    tracker[l].snoops[a] := false;
  endfor;
end;

procedure TryFinish(l: Line);
begin
  alias t: tracker[l] do
    if !t.busy | !t.replied | t.waitAck | t.waitCopyBack | !SnoopsDone(l) then
      return;
    endif;
    if !isundefined(t.offer) then
      if t.offer = OFFER_WAIT | t.offer = OFFER_OUT | t.offer = OFFER_REPLAY | t.waitTargetAck then
        return;
      endif;
    endif;
    if t.who.source = FROM_IO & !t.answered then
      ioBusy[l] := false;
      Complete(l, t.who);
    endif;
  endalias;
  FinishTracker(l);
end;

-- The line an I/O write leaves, kept in the tracker until the offer is
-- answered when the write stashes.
function WrittenLine(l: Line; partial: boolean): Value;
var result: Value;
begin
  alias t: tracker[l] do
    if partial then
      if t.hasData & t.dirty then
        result := t.data;
      else
        assert memory[l] = golden[l] "partial write reads stale memory";
        result := memory[l];
      endif;
      result.high := Toggle(golden[l].high);
    else
      result.low := Toggle(golden[l].low);
      result.high := Toggle(golden[l].high);
    endif;
  endalias;
  return result;
end;

procedure TryComplete(l: Line);
var result: Value;
begin
  alias t: tracker[l] do
    if !t.busy | t.replied | !SnoopsDone(l) then
      return;
    endif;

    switch t.opcode
    case READ_UNIQUE:
      cover "ReadUnique takes dirty data from one of several holders" t.hasData & t.dirty;
      if t.hasData then
        SendCompData(t.who.agent, l, (t.dirty ? CACHE_M : CACHE_E), t.data);
      else
        ReplyFromMemory(l, t.who.agent, CACHE_E);
      endif;

    case CLEAN_UNIQUE:
      cover "upgrade from O granted M" t.grant = CACHE_M;
      SendComp(t.who.agent, l, t.grant);

    case WRITE_UNIQUE_FULL:
      cover "full I/O write drops dirty data" t.hasData & t.dirty;
      result := WrittenLine(l, false);
      memory[l] := result;
      golden[l] := result;

    case WRITE_UNIQUE_PTL:
      cover "partial I/O write merges dirty data" t.hasData & t.dirty;
      result := WrittenLine(l, true);
      golden[l].high := result.high;
      memory[l] := result;
      assert memory[l] = golden[l] "partial write merge lost owner data";

    -- The line is whole at home. Memory is written only if the offer is
    -- declined.
    case WRITE_UNIQUE_FULL_STASH, WRITE_UNIQUE_PTL_STASH:
      cover "partial write stash merges dirty data"
        t.opcode = WRITE_UNIQUE_PTL_STASH & t.hasData & t.dirty;
      result := WrittenLine(l, t.opcode = WRITE_UNIQUE_PTL_STASH);
      if t.opcode = WRITE_UNIQUE_PTL_STASH then
        golden[l].high := result.high;
        assert result = golden[l] "partial write stash merge lost owner data";
      else
        golden[l] := result;
      endif;
      t.hasData := true;
      t.dirty := true;
      t.data := result;

    else
      error "tracker completes an opcode with nothing to send";
    endswitch;

    t.replied := true;
  endalias;
end;

-- STASH OFFER

-- The offer goes only once every other snoop of the transaction has been
-- answered and the line is whole at home.
procedure TryOffer(l: Line);
begin
  alias t: tracker[l] do
    if !Placed(l) then
      return;
    endif;
    if t.offer != OFFER_WAIT | !t.replied | !SnoopsDone(l) then
      return;
    endif;
    if t.opcode = STASH_ONCE_SHARED then
      SendOffer(t.target, l, SNP_STASH_SHARED);
    else
      SendOffer(t.target, l, SNP_STASH_UNIQUE);
    endif;
  endalias;
end;

procedure PlaceStash(l: Line);
begin
  alias t: tracker[l] do
    switch t.opcode
    case STASH_ONCE_SHARED:
      if isundefined(t.supplier) then
        cover "StashOnceShared placed from memory" true;
        ReplyFromMemory(l, t.target, t.grant);
      else
        cover "StashOnceShared forwarded by its own requester" t.supplier = t.who.agent;
        SendForward(t.supplier, l, SNP_SHARED_FWD, t.target);
      endif;

    case STASH_ONCE_UNIQUE:
      if t.hasData & t.dirty then
        cover "StashOnceUnique places dirty data" true;
        SendCompData(t.target, l, CACHE_M, t.data);
      else
        ReplyFromMemory(l, t.target, CACHE_E);
      endif;

    case WRITE_UNIQUE_FULL_STASH, WRITE_UNIQUE_PTL_STASH:
      cover "partial write stash placed" t.opcode = WRITE_UNIQUE_PTL_STASH;
      cover "full write stash placed" t.opcode = WRITE_UNIQUE_FULL_STASH;
      SendCompData(t.target, l, CACHE_M, t.data);

    else
      error "offer accepted for a request that places nothing";
    endswitch;
    t.offer := OFFER_ACCEPTED;
    t.waitTargetAck := true;
  endalias;
end;

-- The B of a declined write stash goes once memory has taken the line,
-- ahead of the replay. The tracker keeps the line until the replay.
procedure AnswerWrite(l: Line);
begin
  alias t: tracker[l] do
    ioBusy[l] := false;
    t.answered := true;
    Complete(l, t.who);
  endalias;
end;

-- Memory is made current on a decline, and the replay then removes the
-- target from the entry.
procedure DeclineStash(l: Line);
begin
  alias t: tracker[l] do
    switch t.opcode
    case STASH_ONCE_SHARED:
      -- No data has moved.
    case STASH_ONCE_UNIQUE:
      cover "declined StashOnceUnique writes dirty data" t.hasData & t.dirty;
      if t.hasData & t.dirty then
        memory[l] := t.data;
      endif;
    case WRITE_UNIQUE_FULL_STASH, WRITE_UNIQUE_PTL_STASH:
      memory[l] := t.data;
      AnswerWrite(l);
    else
      error "offer declined for a request that places nothing";
    endswitch;
    t.offer := OFFER_REPLAY;
  endalias;
end;

procedure StartTracker(l: Line; who: Requester; opcode: Opcode);
begin
  undefine tracker[l];
  alias t: tracker[l] do
    t.busy := true;
    t.opcode := opcode;
    t.who := who;
    for a: Agent do
      t.snoops[a] := false;
    endfor;
    t.replied := false;
    t.waitAck := false;
    t.waitCopyBack := false;
    t.hasData := false;
    t.dirty := false;
    t.waitTargetAck := false;
    t.answered := false;
    if who.source = FROM_AGENT then
      t.grantee := who.agent;
    endif;
  endalias;
end;

-- DECISION TABLE
-- The entry is rewritten here from the request and the old entry alone.

procedure DecideReadShared(l: Line; r: Agent; pick: Agent);
begin
  alias e: filter[l] do
    switch e.state
    case FILTER_I:
      ReplyFromMemory(l, r, CACHE_E);
      SetUnique(l, r);

    case FILTER_S:
      if OtherCount(l, r) = 0 then
        ReplyFromMemory(l, r, CACHE_E);
        SetUnique(l, r);
      else
        SendForward(pick, l, SNP_SHARED_FWD, r);
        tracker[l].grant := CACHE_S;
        tracker[l].replied := true;
        e.sharers[r] := true;
      endif;

    case FILTER_O:
      if e.owner = r then
        ReplyFromMemory(l, r, CACHE_S);
      else
        SendForward(e.owner, l, SNP_SHARED_FWD, r);
        tracker[l].grant := CACHE_S;
        tracker[l].replied := true;
        e.sharers[r] := true;
      endif;

    case FILTER_U:
      if e.owner = r then
        ReplyFromMemory(l, r, CACHE_E);
        SetUnique(l, r);
      else
        SendForward(e.owner, l, SNP_SHARED_FWD, r);
        tracker[l].grant := CACHE_S;
        tracker[l].replied := true;
        e.state := FILTER_O;
        e.sharers[r] := true;
      endif;
    endswitch;
  endalias;
  tracker[l].waitAck := true;
end;

procedure DecideReadUnique(l: Line; r: Agent; pick: Agent);
var other: Agent;
begin
  tracker[l].opcode := READ_UNIQUE;
  alias e: filter[l] do
    switch OtherCount(l, r)
    case 0:
      ReplyFromMemory(l, r, CACHE_E);

    case 1:
      for a: Agent do
        if a != r & e.sharers[a] then
          other := a;
        endif;
      endfor;
      SendForward(other, l, SNP_UNIQUE_FWD, r);
      tracker[l].grant := CACHE_E;
      tracker[l].replied := true;

    else
      for a: Agent do
        if a != r & e.sharers[a] then
          if e.state = FILTER_S & a = pick then
            SendSnoop(a, l, SNP_UNIQUE_DATA);
          else
            SendSnoop(a, l, SNP_UNIQUE);
          endif;
        endif;
      endfor;
    endswitch;
  endalias;
  SetUnique(l, r);
  tracker[l].waitAck := true;
end;

procedure DecideCleanUnique(l: Line; r: Agent);
begin
  for a: Agent do
    if a != r & filter[l].sharers[a] then
      SendSnoop(a, l, SNP_UNIQUE);
    endif;
  endfor;
  tracker[l].grant := (filter[l].state = FILTER_O ? CACHE_M : CACHE_E);
  SetUnique(l, r);
  tracker[l].waitAck := true;
end;

procedure DecideWriteBack(l: Line; r: Agent);
begin
  if filter[l].sharers[r] then
    SendDataPull(r, l);
    tracker[l].waitCopyBack := true;
    RemoveHolder(l, r);
  else
    cover "WriteBack closed without a pull" true;
    SendComp(r, l, CACHE_I);
    tracker[l].waitAck := true;
  endif;
  tracker[l].replied := true;
end;

procedure DecideEvict(l: Line; r: Agent);
begin
  SendComp(r, l, CACHE_I);
  RemoveHolder(l, r);
  tracker[l].waitAck := true;
  tracker[l].replied := true;
end;

procedure InvalidateAll(l: Line);
begin
  for a: Agent do
    if filter[l].sharers[a] then
      SendSnoop(a, l, SNP_UNIQUE);
    endif;
  endfor;
  ClearEntry(l);
end;

-- A StashOnceShared is decided as a ReadShared by the target. The forward or
-- memory read waits for the target to accept.
procedure DecideStashShared(l: Line; target: Agent; pick: Agent);
begin
  alias e: filter[l] do
    switch e.state
    case FILTER_I:
      tracker[l].grant := CACHE_E;
      SetUnique(l, target);

    case FILTER_S:
      tracker[l].supplier := pick;
      tracker[l].grant := CACHE_S;
      e.sharers[target] := true;

    case FILTER_O:
      tracker[l].supplier := e.owner;
      tracker[l].grant := CACHE_S;
      e.sharers[target] := true;

    case FILTER_U:
      tracker[l].supplier := e.owner;
      tracker[l].grant := CACHE_S;
      e.state := FILTER_O;
      e.sharers[target] := true;
    endswitch;
  endalias;
end;

-- A StashOnceUnique invalidates every holder, the requester included, and
-- collects the data at home.
procedure DecideStashUnique(l: Line; target: Agent);
begin
  cover "StashOnceUnique snoops its own requester" filter[l].sharers[tracker[l].who.agent];
  InvalidateAll(l);
  SetUnique(l, target);
end;

procedure Decide(l: Line; pick: Agent; drop: boolean);
var waiter: Waiter;
    r: Agent;
begin
  waiter := queue[l].item[0];
  for i: 0..QUEUE_DEPTH - 2 do
    queue[l].item[i] := queue[l].item[i + 1];
  endfor;
  undefine queue[l].item[QUEUE_DEPTH - 1];
  queue[l].count := queue[l].count - 1;

  StartTracker(l, waiter.who, waiter.opcode);
  if waiter.who.source = FROM_AGENT then
    r := waiter.who.agent;
  endif;

  switch waiter.opcode
  case READ_SHARED:
    DecideReadShared(l, r, pick);
  case CLEAN_UNIQUE:
    -- An upgrade whose copy was invalidated in flight is served as ReadUnique.
    if filter[l].sharers[r] then
      DecideCleanUnique(l, r);
    else
      cover "upgrade invalidated in flight" true;
      DecideReadUnique(l, r, pick);
    endif;
  case WRITE_BACK:
    DecideWriteBack(l, r);
  case EVICT:
    DecideEvict(l, r);

  -- A dropped StashOnce is its grantless completion alone. The completion is
  -- sent at the decision in every case and may overtake the stash's snoops
  -- of the requester.
  case STASH_ONCE_SHARED, STASH_ONCE_UNIQUE:
    SendStashComp(r, l);
    tracker[l].replied := true;
    tracker[l].waitAck := true;
    cover "StashOnce dropped because its target is its requester" waiter.target = r;
    cover "StashOnce dropped because the target's bit is set"
      waiter.target != r & filter[l].sharers[waiter.target];
    cover "StashOnce dropped by the home" drop;
    if !drop & waiter.target != r & !filter[l].sharers[waiter.target] then
      tracker[l].target := waiter.target;
      tracker[l].grantee := waiter.target;
      tracker[l].offer := OFFER_WAIT;
      if waiter.opcode = STASH_ONCE_SHARED then
        DecideStashShared(l, waiter.target, pick);
      else
        DecideStashUnique(l, waiter.target);
      endif;
    endif;

  -- A dropped write stash runs as the plain WriteUnique.
  case WRITE_UNIQUE_FULL_STASH, WRITE_UNIQUE_PTL_STASH:
    cover "write stash to a target that holds the line" filter[l].sharers[waiter.target];
    InvalidateAll(l);
    if drop then
      cover "write stash dropped by the home" true;
      tracker[l].opcode := (waiter.opcode = WRITE_UNIQUE_FULL_STASH
                            ? WRITE_UNIQUE_FULL : WRITE_UNIQUE_PTL);
    else
      SetUnique(l, waiter.target);
      tracker[l].target := waiter.target;
      tracker[l].grantee := waiter.target;
      tracker[l].offer := OFFER_WAIT;
    endif;

  else
    error "unknown request at the decision";
  endswitch;

  TryComplete(l);
  TryOffer(l);
  TryFinish(l);
end;

-- Only the sharer choice of a forward or SnpUniqueData and the home's drop of
-- a stash are free. Every other decision takes the same path for every value
-- of pick and drop.
function PickAllowed(l: Line; p: Agent; drop: boolean): boolean;
var waiter: Waiter;
    r: Agent;
    needed: boolean;
begin
  waiter := queue[l].item[0];
  if drop & !StashOnce(waiter.opcode) & !WriteStash(waiter.opcode) then
    return false;
  endif;
  if filter[l].state != FILTER_S then
    return true;
  endif;
  if waiter.opcode = STASH_ONCE_SHARED then
    -- The target is not a sharer, or the stash is dropped.
    needed := !drop & waiter.target != waiter.who.agent & !filter[l].sharers[waiter.target];
    return !needed | filter[l].sharers[p];
  endif;
  if waiter.who.source != FROM_AGENT then
    return true;
  endif;
  r := waiter.who.agent;
  switch waiter.opcode
  case READ_SHARED:
    needed := OtherCount(l, r) >= 1;
  case CLEAN_UNIQUE:
    needed := !filter[l].sharers[r] & OtherCount(l, r) >= 2;
  else
    needed := false;
  endswitch;
  return !needed | (p != r & filter[l].sharers[p]);
end;

-- AGENT HANDLERS

procedure Issue(a: Agent; l: Line; opcode: Opcode; target: Agent);
var who: Requester;
begin
  agents[a][l].busy := true;
  agents[a][l].opcode := opcode;
  who.source := FROM_AGENT;
  who.agent := a;
  Arrive(l, who, opcode, target);
end;

procedure EndRequest(a: Agent; l: Line);
begin
  agents[a][l].busy := false;
  undefine agents[a][l].opcode;
  undefine agents[a][l].bufferState;
  undefine agents[a][l].bufferData;
end;

procedure AgentResponse(a: Agent; l: Line);
var message: Response;
begin
  message := channel[a][l].response;
  undefine channel[a][l].response;
  alias agent: agents[a][l] do
    if !agent.busy then
      error "response with no request outstanding";
    endif;

    switch message.opcode
    case COMP_DATA:
      switch agent.opcode
      case READ_SHARED:
        assert message.grant = CACHE_S | message.grant = CACHE_E "ReadShared granted too much";
      case CLEAN_UNIQUE:
        assert agent.state = CACHE_I "CompData for an upgrade that kept its copy";
        assert message.grant = CACHE_E | message.grant = CACHE_M "upgrade granted too little";
      case STASH_FILL_SHARED:
        assert message.grant = CACHE_S | message.grant = CACHE_E "shared stash granted too much";
      case STASH_FILL_UNIQUE:
        assert message.grant = CACHE_E | message.grant = CACHE_M "unique stash granted too little";
      else
        error "unexpected CompData";
      endswitch;
      assert agent.state = CACHE_I "CompData while the line is held";
      agent.state := message.grant;
      agent.data := message.data;
      -- An accepted stash is no credited request of the target's.
      if !StashFill(agent.opcode) then
        CompleteAgent(l, a);
      endif;
      SendCompAck(a, l);
      EndRequest(a, l);

    case COMP:
      switch agent.opcode
      case CLEAN_UNIQUE:
        assert agent.state = CACHE_S | agent.state = CACHE_O "Comp for an upgrade that lost its copy";
        assert message.grant = CACHE_E | message.grant = CACHE_M "upgrade granted too little";
        agent.state := message.grant;
      case EVICT:
      case WRITE_BACK:
        assert agent.bufferState = CACHE_I "WriteBack closed without a pull while the buffer holds the line";
      -- The requester's state changes only by snoops.
      case STASH_ONCE_SHARED, STASH_ONCE_UNIQUE:
        assert isundefined(message.grant) "StashOnce completion grants a state";
      else
        error "unexpected Comp";
      endswitch;
      CompleteAgent(l, a);
      SendCompAck(a, l);
      EndRequest(a, l);

    case DATA_PULL:
      switch agent.opcode
      case WRITE_BACK:
        cover "WriteBack pulled after a snoop downgraded its copy" agent.bufferState = CACHE_S;
        switch agent.bufferState
        case CACHE_M, CACHE_O:
          SendCopyBack(a, l, COPY_BACK_DIRTY, agent.bufferData);
        case CACHE_E, CACHE_S:
          SendCopyBack(a, l, COPY_BACK_CLEAN, agent.bufferData);
        else
          SendCopyBack(a, l, COPY_BACK_INVALID, agent.bufferData);
        endswitch;
        CompleteAgent(l, a);
        EndRequest(a, l);
      else
        error "unexpected DataPull";
      endswitch;
    endswitch;
  endalias;
end;

-- A WriteBack moves the line into the writeback buffer, and snoops are then
-- answered from there.
procedure AgentSnoop(a: Agent; l: Line);
var message: Snoop;
    fromBuffer: boolean;
    holder: CacheState;
    value: Value;
begin
  message := channel[a][l].snoop;
  undefine channel[a][l].snoop;
  alias agent: agents[a][l] do
    fromBuffer := agent.busy & agent.opcode = WRITE_BACK;
    if fromBuffer then
      assert agent.state = CACHE_I "line cached while its WriteBack waits";
      cover "snoop crosses a WriteBack" agent.bufferState != CACHE_I;
      cover "dirty line forwarded from the writeback buffer"
        Dirty(agent.bufferState) & (message.opcode = SNP_SHARED_FWD | message.opcode = SNP_UNIQUE_FWD);
      holder := agent.bufferState;
      value := agent.bufferData;
    else
      holder := agent.state;
      value := agent.data;
    endif;
    cover "StashOnce requester snooped before its completion"
      agent.busy & StashOnce(agent.opcode);
    cover "dirty StashOnce requester snooped before its completion"
      agent.busy & StashOnce(agent.opcode) & Dirty(holder);
    cover "StashOnce requester snooped with its next WriteBack waiting"
      fromBuffer & tracker[l].busy & StashOnce(tracker[l].opcode) & tracker[l].who.agent = a;
    assert !(agent.busy & StashFill(agent.opcode)) "snoop to a target whose stash is open";

    switch message.opcode
    case SNP_SHARED_FWD:
      if holder = CACHE_I then
        SendSnoopResponse(a, l, SNP_RESP_FWD_FAILED, false, value);
      else
        cover "dirty owner forwards a shared copy" Dirty(holder);
        SendCompData(message.forwardTo, l, CACHE_S, value);
        if holder = CACHE_M then
          holder := CACHE_O;
        elsif holder = CACHE_E then
          holder := CACHE_S;
        endif;
      endif;

    case SNP_UNIQUE_FWD:
      if holder = CACHE_I then
        SendSnoopResponse(a, l, SNP_RESP_FWD_FAILED, false, value);
      else
        SendCompData(message.forwardTo, l, (Dirty(holder) ? CACHE_M : CACHE_E), value);
        holder := CACHE_I;
      endif;

    case SNP_UNIQUE:
      if Dirty(holder) then
        SendSnoopResponse(a, l, SNP_RESP_DATA, true, value);
      else
        SendSnoopResponse(a, l, SNP_RESP, false, value);
      endif;
      holder := CACHE_I;

    case SNP_UNIQUE_DATA:
      if holder = CACHE_I then
        SendSnoopResponse(a, l, SNP_RESP, false, value);
      else
        SendSnoopResponse(a, l, SNP_RESP_DATA, Dirty(holder), value);
      endif;
      holder := CACHE_I;

    else
      error "offer taken as a snoop";
    endswitch;

    if fromBuffer then
      agent.bufferState := holder;
      if holder = CACHE_I then
        undefine agent.bufferData;
      endif;
    else
      agent.state := holder;
      if holder = CACHE_I then
        undefine agent.data;
      endif;
    endif;
  endalias;
end;

-- The target answers an offer at once. It may accept only with the line in
-- I and no request of its own open for the line, a waiting WriteBack
-- included, and may always decline (no room or no free txn_id).
procedure TargetOffer(a: Agent; l: Line; accept: boolean);
var message: Snoop;
begin
  message := channel[a][l].snoop;
  undefine channel[a][l].snoop;
  alias agent: agents[a][l] do
    if accept then
      assert agent.state = CACHE_I & !agent.busy "target accepts while it holds the line or waits";
      agent.busy := true;
      agent.opcode := (message.opcode = SNP_STASH_SHARED ? STASH_FILL_SHARED : STASH_FILL_UNIQUE);
    else
      cover "target declines with its own ReadShared waiting"
        agent.busy & agent.opcode = READ_SHARED;
      cover "target declines with its own CleanUnique waiting"
        agent.busy & agent.opcode = CLEAN_UNIQUE;
      cover "target declines with its own WriteBack waiting"
        agent.busy & agent.opcode = WRITE_BACK;
    endif;
  endalias;
  SendOfferResponse(a, l, accept);
end;

-- HOME HANDLERS

procedure HomeSnoopResponse(a: Agent; l: Line);
var message: SnoopResponse;
begin
  message := channel[a][l].snoopResponse;
  undefine channel[a][l].snoopResponse;
  alias t: tracker[l] do
    if !t.busy then
      error "snoop response with no tracker";
    endif;

    if message.opcode = SNP_RESP_STASH then
      assert Placed(l) & t.offer = OFFER_OUT & t.target = a "offer answer that the tracker does not wait for";
      if message.accept then
        PlaceStash(l);
      else
        DeclineStash(l);
      endif;
    elsif !isundefined(t.forwarder) & t.forwarder = a then
      -- A holder that dropped the line leaves the home to serve from memory.
      assert message.opcode = SNP_RESP_FWD_FAILED "forwarder answered the home";
      cover "forward to a holder that dropped the line" true;
      cover "stash forward to a holder that dropped the line" Placed(l);
      undefine t.forwarder;
      ReplyFromMemory(l, t.grantee, t.grant);
    elsif t.snoops[a] then
      assert message.opcode != SNP_RESP_FWD_FAILED "forward failure for a plain snoop";
      t.snoops[a] := false;
      if message.opcode = SNP_RESP_DATA then
        assert !t.hasData "two data responses";
        t.hasData := true;
        t.dirty := message.dirty;
        t.data := message.data;
      endif;
    else
      error "unexpected snoop response";
    endif;
  endalias;
  TryComplete(l);
  TryOffer(l);
  TryFinish(l);
end;

-- A successful forward sends nothing to the home, so the grantee's CompAck
-- retires it. For a placed stash that is the target's CompAck.
procedure HomeCompAck(a: Agent; l: Line);
begin
  channel[a][l].compAck := false;
  alias t: tracker[l] do
    if !t.busy then
      error "CompAck with no tracker";
    endif;
    if t.who.source = FROM_AGENT & t.who.agent = a & t.waitAck then
      t.waitAck := false;
    elsif Placed(l) & t.target = a & t.waitTargetAck then
      t.waitTargetAck := false;
    else
      error "CompAck that the tracker does not wait for";
    endif;

    if t.grantee = a then
      cover "forward retired by the requester's CompAck" !isundefined(t.forwarder) & !Placed(l);
      cover "stash forward retired by the target's CompAck" !isundefined(t.forwarder) & Placed(l);
      undefine t.forwarder;
    endif;
  endalias;
  TryFinish(l);
end;

procedure HomeCopyBack(a: Agent; l: Line);
var message: CopyBack;
begin
  message := channel[a][l].copyBack;
  undefine channel[a][l].copyBack;
  alias t: tracker[l] do
    if !t.busy then
      error "copy-back with no tracker";
    endif;
    assert t.who.source = FROM_AGENT & t.who.agent = a "copy-back from an agent that is not the requester";

    if t.opcode = WRITE_BACK & t.waitCopyBack then
      if message.opcode = COPY_BACK_DIRTY then
        memory[l] := message.data;
      endif;
      t.waitCopyBack := false;
    else
      error "unexpected copy-back";
    endif;
  endalias;
  TryComplete(l);
  TryFinish(l);
end;

-- START

startstate
begin
  for l: Line do
    for a: Agent do
      undefine agents[a][l];
      agents[a][l].state := CACHE_I;
      agents[a][l].busy := false;
      undefine channel[a][l];
      channel[a][l].compAck := false;
    endfor;
    ClearEntry(l);
    FinishTracker(l);
    undefine queue[l];
    queue[l].count := 0;
    undefine arrivals[l];
    arrivals[l].count := 0;
    ioBusy[l] := false;
    memory[l].low := 0;
    memory[l].high := 0;
    golden[l] := memory[l];
  endfor;
end;

-- AGENT RULES

ruleset a: Agent; l: Line do
  alias agent: agents[a][l] do

    rule "ReadShared"
      !agent.busy & agent.state = CACHE_I
    ==>
    var none: Agent;
    begin
      Issue(a, l, READ_SHARED, none);
    endrule;

    rule "CleanUnique"
      !agent.busy & (agent.state = CACHE_S | agent.state = CACHE_O)
    ==>
    var none: Agent;
    begin
      Issue(a, l, CLEAN_UNIQUE, none);
    endrule;

    rule "WriteBack"
      !agent.busy & (Dirty(agent.state) | agent.state = CACHE_E)
    ==>
    var none: Agent;
    begin
      agent.bufferState := agent.state;
      agent.bufferData := agent.data;
      agent.state := CACHE_I;
      undefine agent.data;
      Issue(a, l, WRITE_BACK, none);
    endrule;

    rule "Evict"
      !agent.busy & (agent.state = CACHE_S | agent.state = CACHE_E)
    ==>
    var none: Agent;
    begin
      agent.state := CACHE_I;
      undefine agent.data;
      Issue(a, l, EVICT, none);
    endrule;

    rule "store"
      (agent.state = CACHE_M | agent.state = CACHE_E)
    ==>
    begin
      agent.state := CACHE_M;
      agent.data.low := Toggle(agent.data.low);
      golden[l] := agent.data;
    endrule;

    -- An upgrade must keep its copy, so only a clean line with no upgrade
    -- outstanding is dropped.
    rule "silent drop"
      (agent.state = CACHE_S | agent.state = CACHE_E)
      & (!agent.busy | StashOnce(agent.opcode))
    ==>
    begin
      agent.state := CACHE_I;
      undefine agent.data;
    endrule;

    rule "agent takes response"
      !isundefined(channel[a][l].response.opcode)
    ==>
    begin
      AgentResponse(a, l);
    endrule;

    rule "agent takes snoop"
      !isundefined(channel[a][l].snoop.opcode) & !Offer(channel[a][l].snoop.opcode)
    ==>
    begin
      AgentSnoop(a, l);
    endrule;

    rule "target accepts offer"
      !isundefined(channel[a][l].snoop.opcode) & Offer(channel[a][l].snoop.opcode)
      & agent.state = CACHE_I & !agent.busy
    ==>
    begin
      TargetOffer(a, l, true);
    endrule;

    rule "target declines offer"
      !isundefined(channel[a][l].snoop.opcode) & Offer(channel[a][l].snoop.opcode)
    ==>
    begin
      TargetOffer(a, l, false);
    endrule;

    rule "home takes snoop response"
      !isundefined(channel[a][l].snoopResponse.opcode)
    ==>
    begin
      HomeSnoopResponse(a, l);
    endrule;

    rule "home takes CompAck"
      channel[a][l].compAck
    ==>
    begin
      HomeCompAck(a, l);
    endrule;

    rule "home takes copy-back"
      !isundefined(channel[a][l].copyBack.opcode)
    ==>
    begin
      HomeCopyBack(a, l);
    endrule;

  endalias;
endruleset;

-- A StashOnce may name its own requester, which the home drops.
ruleset a: Agent; l: Line; target: Agent do
  rule "StashOnceShared"
    !agents[a][l].busy & !StashPending(l)
  ==>
  begin
    Issue(a, l, STASH_ONCE_SHARED, target);
  endrule;

  rule "StashOnceUnique"
    !agents[a][l].busy & !StashPending(l)
  ==>
  begin
    Issue(a, l, STASH_ONCE_UNIQUE, target);
  endrule;
endruleset;

-- HOME RULES

ruleset l: Line; p: Agent; drop: boolean do
  rule "home decides"
    !tracker[l].busy & queue[l].count > 0 & PickAllowed(l, p, drop)
  ==>
  begin
    Decide(l, p, drop);
  endrule;
endruleset;

-- The replay by HTID after a decline is decided as an Evict by the target.
-- The tracker keeps the line until then.
ruleset l: Line do
  rule "decline replay"
    Placed(l) & tracker[l].offer = OFFER_REPLAY
  ==>
  begin
    cover "decline replay leaves the line with its owner" filter[l].state = FILTER_O;
    cover "decline replay of a write stash with a request waiting after its B"
      tracker[l].answered & queue[l].count > 0;
    RemoveHolder(l, tracker[l].target);
    tracker[l].offer := OFFER_DONE;
    TryFinish(l);
  endrule;
endruleset;

-- I/O REQUESTER
-- The I/O requester sends only write stashes. A plain WriteUnique is what a
-- dropped write stash runs as. Its next write may follow the B of a declined
-- write stash before the replay, and then waits for it.

function Answered(l: Line): boolean;
begin
  return tracker[l].busy & tracker[l].answered;
end;

ruleset l: Line; target: Agent; partial: boolean do
  rule "I/O write stash"
    !ioBusy[l] & (!StashPending(l) | Answered(l))
  ==>
  var who: Requester;
  begin
    cover "I/O write sent between the B of a declined write stash and its replay" Answered(l);
    ioBusy[l] := true;
    who.source := FROM_IO;
    Arrive(l, who, (partial ? WRITE_UNIQUE_PTL_STASH : WRITE_UNIQUE_FULL_STASH), target);
  endrule;
endruleset;

-- INVARIANTS

invariant "single writer or many readers"
  forall l: Line do
    forall a: Agent do
      (agents[a][l].state = CACHE_M | agents[a][l].state = CACHE_E)
      -> forall b: Agent do b = a | !Holds(b, l) endforall
    endforall
  endforall;

invariant "at most one dirty copy"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        (a != b & Dirty(agents[a][l].state)) -> !Dirty(agents[b][l].state)
      endforall
    endforall
  endforall;

invariant "dirty writeback buffer excludes other dirty copies"
  forall l: Line do
    forall a: Agent do
      (agents[a][l].busy & agents[a][l].opcode = WRITE_BACK & Dirty(agents[a][l].bufferState))
      -> forall b: Agent do b = a | !Dirty(agents[b][l].state) endforall
    endforall
  endforall;

invariant "every copy holds the golden value"
  forall l: Line do
    forall a: Agent do
      (agents[a][l].state != CACHE_I -> agents[a][l].data = golden[l])
      & ((agents[a][l].busy & agents[a][l].opcode = WRITE_BACK
          & agents[a][l].bufferState != CACHE_I)
         -> agents[a][l].bufferData = golden[l])
    endforall
  endforall;

invariant "every holder is in the filter or in a live transaction"
  forall l: Line do
    forall a: Agent do
      Holds(a, l)
      -> (filter[l].sharers[a]
          | (tracker[l].busy
             & ((tracker[l].who.source = FROM_AGENT & tracker[l].who.agent = a)
                | tracker[l].snoops[a]
                | (!isundefined(tracker[l].forwarder) & tracker[l].forwarder = a))))
    endforall
  endforall;

invariant "filter entry well formed"
  forall l: Line do
    (filter[l].state = FILTER_I -> forall a: Agent do !filter[l].sharers[a] endforall)
    & (filter[l].state = FILTER_S -> exists a: Agent do filter[l].sharers[a] endexists)
    & (filter[l].state = FILTER_O -> filter[l].sharers[filter[l].owner])
    & (filter[l].state = FILTER_U
       -> forall a: Agent do filter[l].sharers[a] = (a = filter[l].owner) endforall)
  endforall;

-- Message handlers never block and a decision is always possible for an idle
-- tracker with a waiting request, so a deadlock shows as a transaction or a
-- request that no message in flight will move. A decline replay is the one
-- step a tracker takes with nothing in flight.
invariant "no transaction waits without a message in flight"
  forall l: Line do
    tracker[l].busy -> (MessageInFlight(l) | (Placed(l) & tracker[l].offer = OFFER_REPLAY))
  endforall;

invariant "every outstanding request is queued or tracked"
  forall l: Line do
    forall a: Agent do
      (agents[a][l].busy & !StashFill(agents[a][l].opcode))
      -> exists i: QueueIndex do
           i < queue[l].count & queue[l].item[i].who.source = FROM_AGENT
           & queue[l].item[i].who.agent = a
         endexists
         | (tracker[l].busy & tracker[l].who.source = FROM_AGENT & tracker[l].who.agent = a)
    endforall
    & (ioBusy[l] -> exists i: QueueIndex do
                      i < queue[l].count & queue[l].item[i].who.source = FROM_IO
                    endexists
                    | (tracker[l].busy & tracker[l].who.source = FROM_IO & !tracker[l].answered))
  endforall;

invariant "every accepted stash is tracked"
  forall l: Line do
    forall a: Agent do
      (agents[a][l].busy & StashFill(agents[a][l].opcode))
      -> (Placed(l) & tracker[l].target = a
          & (tracker[l].offer = OFFER_ACCEPTED
             | (tracker[l].offer = OFFER_OUT
                & channel[a][l].snoopResponse.opcode = SNP_RESP_STASH
                & channel[a][l].snoopResponse.accept)))
    endforall
  endforall;

invariant "memory current when the line has no owner"
  forall l: Line do
    (!tracker[l].busy & (filter[l].state = FILTER_I | filter[l].state = FILTER_S))
    -> memory[l] = golden[l]
  endforall;

-- The B of a write stash goes ahead of the tracker's finish only when memory
-- holds the written line and the replay is all that is left, so the line
-- stays with the transaction and no request is decided in between.
invariant "write answered early only ahead of its replay"
  forall l: Line do
    Answered(l)
    -> (tracker[l].who.source = FROM_IO & Placed(l) & tracker[l].offer = OFFER_REPLAY
        & memory[l] = golden[l])
  endforall;
