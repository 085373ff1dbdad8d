-- Coherence protocol of one home slice with three caching agents and the I/O requester.

const
  AGENT_COUNT: 3;

  -- No rule reads the state of two lines, so two lines give exactly the
  -- product of two one-line runs. The model is written for any count.
  LINE_COUNT: 1;
  IO_ENABLED: true;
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
    READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT, ATOMIC,
    READ_ONCE, WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL, BACK_INVALIDATE
  };
  SnoopOpcode: enum { SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE, SNP_UNIQUE, SNP_UNIQUE_DATA };
  ResponseOpcode: enum { COMP, COMP_DATA, DATA_PULL };
  SnoopResponseOpcode: enum { SNP_RESP, SNP_RESP_FWD_FAILED, SNP_RESP_DATA };
  CopyBackOpcode: enum { COPY_BACK_DIRTY, COPY_BACK_CLEAN, COPY_BACK_INVALID, OPERAND };
  Source: enum { FROM_AGENT, FROM_IO, FROM_HOME };

  Requester: record
    source: Source;
    agent: Agent;                  -- FROM_AGENT only
  end;

  -- AGENT SIDE
  AgentLine: record
    state: CacheState;
    data: Value;                   -- undefined in CACHE_I
    busy: boolean;                 -- one request per line
    opcode: Opcode;
    pulled: boolean;               -- atomic operand sent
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
    grant: CacheState;
    data: Value;
  end;

  SnoopResponse: record
    opcode: SnoopResponseOpcode;
    dirty: boolean;
    data: Value;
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
    snoops: array [Agent] of boolean;   -- responses still owed
    forwarder: Agent;                   -- undefined once retired
    grant: CacheState;                  -- grant on a memory fallback or upgrade
    replied: boolean;
    waitAck: boolean;
    waitCopyBack: boolean;
    waitOperand: boolean;
    hasData: boolean;
    dirty: boolean;
    data: Value;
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

procedure Arrive(l: Line; who: Requester; opcode: Opcode);
begin
  assert queue[l].count < QUEUE_DEPTH "pending queue overflow";
  queue[l].item[queue[l].count].who := who;
  queue[l].item[queue[l].count].opcode := opcode;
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

procedure SendComp(a: Agent; l: Line; grant: CacheState);
begin
  assert isundefined(channel[a][l].response.opcode) "second response in flight";
  channel[a][l].response.opcode := COMP;
  channel[a][l].response.grant := grant;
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
    if !t.busy | !t.replied | t.waitAck | t.waitCopyBack | t.waitOperand | !SnoopsDone(l) then
      return;
    endif;
    if t.who.source = FROM_IO then
      ioBusy[l] := false;
      Complete(l, t.who);
    endif;
  endalias;
  FinishTracker(l);
end;

procedure TryComplete(l: Line);
var result: Value;
begin
  alias t: tracker[l] do
    if !t.busy | t.replied | t.waitOperand | !SnoopsDone(l) then
      return;
    endif;

    switch t.opcode
    case READ_UNIQUE:
      cover "ReadUnique takes clean data by SnpUniqueData" t.hasData & !t.dirty;
      cover "ReadUnique takes dirty data from one of several holders" t.hasData & t.dirty;
      if t.hasData then
        SendCompData(t.who.agent, l, (t.dirty ? CACHE_M : CACHE_E), t.data);
      else
        ReplyFromMemory(l, t.who.agent, CACHE_E);
      endif;

    case CLEAN_UNIQUE:
      cover "upgrade from O granted M" t.grant = CACHE_M;
      SendComp(t.who.agent, l, t.grant);

    case ATOMIC:
      if t.hasData then
        result := t.data;
      else
        assert memory[l] = golden[l] "atomic reads stale memory";
        result := memory[l];
      endif;
      assert result = golden[l] "atomic operates on stale data";
      SendCompData(t.who.agent, l, CACHE_I, result);
      result.low := Toggle(result.low);
      memory[l] := result;
      golden[l] := result;
      t.waitAck := true;

    -- Snooped data was current when the holder sent it, and the holder may
    -- have written since, so only a memory read is checked here.
    case READ_ONCE:
      cover "ReadOnce takes dirty data by SnpOnce" t.hasData & t.dirty;
      if !t.hasData then
        assert memory[l] = golden[l] "ReadOnce reads stale memory";
      endif;

    case WRITE_UNIQUE_FULL:
      cover "full I/O write drops dirty data" t.hasData & t.dirty;
      result.low := Toggle(golden[l].low);
      result.high := Toggle(golden[l].high);
      memory[l] := result;
      golden[l] := result;

    case WRITE_UNIQUE_PTL:
      cover "partial I/O write merges dirty data" t.hasData & t.dirty;
      if t.hasData & t.dirty then
        result := t.data;
      else
        result := memory[l];
      endif;
      golden[l].high := Toggle(golden[l].high);
      result.high := golden[l].high;
      memory[l] := result;
      assert memory[l] = golden[l] "partial write merge lost owner data";

    case BACK_INVALIDATE:
      cover "back-invalidation writes dirty data" t.hasData & t.dirty;
      if t.hasData & t.dirty then
        memory[l] := t.data;
      endif;

    else
      error "tracker completes an opcode with nothing to send";
    endswitch;

    t.replied := true;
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
    t.waitOperand := false;
    t.hasData := false;
    t.dirty := false;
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
      cover "ReadUnique snoops several holders under S" e.state = FILTER_S;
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

procedure DecideAtomic(l: Line; r: Agent);
begin
  InvalidateAll(l);
  SendDataPull(r, l);
  tracker[l].waitOperand := true;
end;

procedure DecideReadOnce(l: Line);
begin
  if filter[l].state = FILTER_O | filter[l].state = FILTER_U then
    SendSnoop(filter[l].owner, l, SNP_ONCE);
  endif;
end;

procedure Decide(l: Line; pick: Agent);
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
  case READ_UNIQUE:
    DecideReadUnique(l, r, pick);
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
  case ATOMIC:
    DecideAtomic(l, r);
  case READ_ONCE:
    DecideReadOnce(l);
  case WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL:
    InvalidateAll(l);
  else
    error "unknown request at the decision";
  endswitch;

  TryComplete(l);
  TryFinish(l);
end;

-- Only the sharer choice of a forward or SnpUniqueData is free. Every other
-- decision takes the same path for every value of pick.
function PickAllowed(l: Line; p: Agent): boolean;
var waiter: Waiter;
    r: Agent;
    needed: boolean;
begin
  waiter := queue[l].item[0];
  if waiter.who.source != FROM_AGENT | filter[l].state != FILTER_S then
    return true;
  endif;
  r := waiter.who.agent;
  switch waiter.opcode
  case READ_SHARED:
    needed := OtherCount(l, r) >= 1;
  case READ_UNIQUE:
    needed := OtherCount(l, r) >= 2;
  case CLEAN_UNIQUE:
    needed := !filter[l].sharers[r] & OtherCount(l, r) >= 2;
  else
    needed := false;
  endswitch;
  return !needed | (p != r & filter[l].sharers[p]);
end;

-- AGENT HANDLERS

procedure Issue(a: Agent; l: Line; opcode: Opcode);
var who: Requester;
begin
  agents[a][l].busy := true;
  agents[a][l].opcode := opcode;
  who.source := FROM_AGENT;
  who.agent := a;
  Arrive(l, who, opcode);
end;

procedure EndRequest(a: Agent; l: Line);
begin
  agents[a][l].busy := false;
  undefine agents[a][l].opcode;
  undefine agents[a][l].pulled;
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
      case READ_UNIQUE:
        assert message.grant = CACHE_E | message.grant = CACHE_M "ReadUnique granted too little";
      case CLEAN_UNIQUE:
        assert agent.state = CACHE_I "CompData for an upgrade that kept its copy";
        assert message.grant = CACHE_E | message.grant = CACHE_M "upgrade granted too little";
      case ATOMIC:
        assert agent.pulled "atomic result before its operand";
        assert agent.state = CACHE_I "atomic result while the requester holds the line";
      else
        error "unexpected CompData";
      endswitch;
      if agent.opcode != ATOMIC then
        agent.state := message.grant;
        agent.data := message.data;
      endif;
      CompleteAgent(l, a);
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
      case ATOMIC:
        assert !agent.pulled "second operand pull";
        agent.pulled := true;
        SendCopyBack(a, l, OPERAND, agent.bufferData);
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

    case SNP_ONCE:
      if holder = CACHE_I then
        SendSnoopResponse(a, l, SNP_RESP, false, value);
      else
        SendSnoopResponse(a, l, SNP_RESP_DATA, Dirty(holder), value);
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

    if !isundefined(t.forwarder) & t.forwarder = a then
      -- A holder that dropped the line leaves the home to serve from memory.
      assert message.opcode = SNP_RESP_FWD_FAILED "forwarder answered the home";
      cover "forward to a holder that dropped the line" true;
      undefine t.forwarder;
      ReplyFromMemory(l, t.who.agent, t.grant);
    elsif t.snoops[a] then
      assert message.opcode != SNP_RESP_FWD_FAILED "forward failure for a plain snoop";
      t.snoops[a] := false;
      if message.opcode = SNP_RESP_DATA then
        assert !t.hasData "two data responses";
        cover "atomic requester gives up dirty data"
          t.opcode = ATOMIC & message.dirty & t.who.agent = a;
        t.hasData := true;
        t.dirty := message.dirty;
        t.data := message.data;
      endif;
    else
      error "unexpected snoop response";
    endif;
  endalias;
  TryComplete(l);
  TryFinish(l);
end;

procedure HomeCompAck(a: Agent; l: Line);
begin
  channel[a][l].compAck := false;
  alias t: tracker[l] do
    if !t.busy then
      error "CompAck with no tracker";
    endif;
    assert t.who.source = FROM_AGENT "CompAck for an internal request";
    assert t.who.agent = a "CompAck from an agent that is not the requester";
    assert t.waitAck "CompAck that the tracker does not wait for";
    t.waitAck := false;

    -- A successful forward sends nothing to the home, so the CompAck retires it.
    cover "forward retired by the requester's CompAck" !isundefined(t.forwarder);
    undefine t.forwarder;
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
      assert message.opcode != OPERAND "operand for a WriteBack";
      if message.opcode = COPY_BACK_DIRTY then
        memory[l] := message.data;
      endif;
      t.waitCopyBack := false;
    elsif t.opcode = ATOMIC & t.waitOperand then
      assert message.opcode = OPERAND "copy-back data for an atomic";
      t.waitOperand := false;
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
    begin
      Issue(a, l, READ_SHARED);
    endrule;

    rule "ReadUnique"
      !agent.busy & agent.state = CACHE_I
    ==>
    begin
      Issue(a, l, READ_UNIQUE);
    endrule;

    rule "CleanUnique"
      !agent.busy & (agent.state = CACHE_S | agent.state = CACHE_O)
    ==>
    begin
      Issue(a, l, CLEAN_UNIQUE);
    endrule;

    rule "WriteBack"
      !agent.busy & (Dirty(agent.state) | agent.state = CACHE_E)
    ==>
    begin
      agent.bufferState := agent.state;
      agent.bufferData := agent.data;
      agent.state := CACHE_I;
      undefine agent.data;
      Issue(a, l, WRITE_BACK);
    endrule;

    rule "Evict"
      !agent.busy & (agent.state = CACHE_S | agent.state = CACHE_E)
    ==>
    begin
      agent.state := CACHE_I;
      undefine agent.data;
      Issue(a, l, EVICT);
    endrule;

    -- The requester may hold the line in any state, dirty included.
    rule "Atomic"
      !agent.busy
    ==>
    begin
      agent.pulled := false;
      Issue(a, l, ATOMIC);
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
      & (!agent.busy | agent.opcode = ATOMIC)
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
      !isundefined(channel[a][l].snoop.opcode)
    ==>
    begin
      AgentSnoop(a, l);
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

-- HOME RULES

ruleset l: Line; p: Agent do
  rule "home decides"
    !tracker[l].busy & queue[l].count > 0 & PickAllowed(l, p)
  ==>
  begin
    Decide(l, p);
  endrule;
endruleset;

-- Stands for a filter victim. It may take the line ahead of requests that
-- have arrived but not yet committed.
ruleset l: Line do
  rule "back-invalidate"
    !tracker[l].busy & filter[l].state != FILTER_I
  ==>
  var who: Requester;
  begin
    who.source := FROM_HOME;
    StartTracker(l, who, BACK_INVALIDATE);
    InvalidateAll(l);
    TryComplete(l);
    TryFinish(l);
  endrule;
endruleset;

-- I/O REQUESTER

ruleset l: Line; opcode: Opcode do
  rule "I/O request"
    IO_ENABLED & !ioBusy[l]
    & (opcode = READ_ONCE | opcode = WRITE_UNIQUE_FULL | opcode = WRITE_UNIQUE_PTL)
  ==>
  var who: Requester;
  begin
    ioBusy[l] := true;
    who.source := FROM_IO;
    Arrive(l, who, opcode);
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
-- request that no message in flight will move.
invariant "no transaction waits without a message in flight"
  forall l: Line do
    tracker[l].busy -> MessageInFlight(l)
  endforall;

invariant "every outstanding request is queued or tracked"
  forall l: Line do
    forall a: Agent do
      agents[a][l].busy
      -> exists i: QueueIndex do
           i < queue[l].count & queue[l].item[i].who.source = FROM_AGENT
           & queue[l].item[i].who.agent = a
         endexists
         | (tracker[l].busy & tracker[l].who.source = FROM_AGENT & tracker[l].who.agent = a)
    endforall
    & (ioBusy[l] -> exists i: QueueIndex do
                      i < queue[l].count & queue[l].item[i].who.source = FROM_IO
                    endexists
                    | (tracker[l].busy & tracker[l].who.source = FROM_IO))
  endforall;

invariant "memory current when the line has no owner"
  forall l: Line do
    (!tracker[l].busy & (filter[l].state = FILTER_I | filter[l].state = FILTER_S))
    -> memory[l] = golden[l]
  endforall;

