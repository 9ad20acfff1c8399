-- Ring and home protocol model

const
  NUM_CACHE: 4;
  NUM_IO: 1;
  NUM_ADDR: 2;
  NUM_HOME_TRACKERS: 2;
  NUM_VALUES: 2;
  RETRY_LIMIT: 0;

  -- Writeback counts run modulo COUNT_MOD, and the home waits while the
  -- request's count leads its received count by 1 to COUNT_WINDOW.
  COUNT_MOD: 5;
  COUNT_WINDOW: 2;

  IO_ENABLED: true;
  STANDALONE: false;
  MODEL_CORES: true;
  DIR_ERRORS: true;
  FILTER_ERRORS: true;
  FILTER_EVICTIONS: true;
  CHECK_LIVENESS: true;

  -- Fixes that can be switched off to reproduce their counterexamples
  FIX_CLEAN_VICTIM: true;
  FIX_COMP: true;
  FIX_DIR_ERROR: true;
  FIX_STANDALONE_WAIT: true;
  FIX_PRESENT_WAIT: true;

  NUM_AGENTS: NUM_CACHE + NUM_IO;
  QUEUE_DEPTH: 2 * NUM_ADDR;

type
  Node: scalarset(NUM_CACHE);
  IoAgent: scalarset(NUM_IO);
  Addr: scalarset(NUM_ADDR);
  Value: 0..NUM_VALUES-1;
  Count: 0..COUNT_MOD-1;
  RetryCount: 0..RETRY_LIMIT;
  QueueIndex: 0..QUEUE_DEPTH-1;
  AgentIndex: 0..NUM_AGENTS-1;

  NodeState: enum {I, S, E, M};
  TrackerState: enum {Idle, Sent, Fill, Backoff};
  MsgType: enum {RdShared, RdUnique, Upgrade, RdOnce, WrFull, WrPtl,
                 SnpShared, SnpInv, Data, GrantE, Retry, Comp, SnpRsp, WB};

  Message: record
    mtype: MsgType;
    addr: Addr;
    state: NodeState;
    hasData: boolean;
    value: Value;
    count: Count;
    retry: RetryCount;
    victim: array [Addr] of boolean;
  end;

  Queue: record
    count: 0..QUEUE_DEPTH;
    msg: array [QueueIndex] of Message;
  end;

  Agent: record
    io: boolean;
    node: Node;
    ioAgent: IoAgent;
  end;

  -- Cache agent, per line
  CacheLine: record
    state: NodeState;
    value: Value;
    core: boolean;
    evicting: boolean;
    tracker: TrackerState;
    request: MsgType;
    retry: RetryCount;
    held: boolean;
    heldType: MsgType;
    wbPending: boolean;
    wbValue: Value;
    notice: boolean;
  end;

  CacheAgent: record
    line: array [Addr] of CacheLine;
    wbSent: Count;
  end;

  IoTracker: record
    tracker: TrackerState;
    request: MsgType;
    addr: Addr;
    value: Value;
    retry: RetryCount;
  end;

  -- Home, per line: memory, filter entry, home tracker and reservations
  HomeLine: record
    mem: Value;
    latest: Value;
    present: array [Node] of boolean;
    ownerValid: boolean;
    owner: Node;
    lost: boolean;

    busy: boolean;
    evict: boolean;
    agent: Agent;
    request: MsgType;
    unknown: boolean;
    readOwnerValid: boolean;
    readOwner: Node;
    readPresent: boolean;
    pending: array [Node] of boolean;
    gotData: boolean;
    data: Value;
    waitCount: boolean;
    count: Count;
    wrValue: Value;

    resvCount: 0..NUM_AGENTS;
    resv: array [AgentIndex] of Agent;
  end;

var
  cache: array [Node] of CacheAgent;
  io: array [IoAgent] of IoTracker;
  home: array [Addr] of HomeLine;
  trackersBusy: 0..NUM_HOME_TRACKERS;
  evictBusy: boolean;
  unknownSet: boolean;

  -- Network, ordered per source, destination and class
  reqCache: array [Node] of Queue;
  reqIo: array [IoAgent] of Queue;
  snoop: array [Node] of Queue;
  rspCache: array [Node] of Queue;
  rspIo: array [IoAgent] of Queue;
  upCache: array [Node] of Queue;

-- Queues

procedure Push(var q: Queue; m: Message);
begin
  assert q.count < QUEUE_DEPTH "queue overflow";
  q.msg[q.count] := m;
  q.count := q.count + 1;
end;

procedure Pop(var q: Queue);
begin
  for i: QueueIndex do
    if i < q.count - 1 then q.msg[i] := q.msg[i + 1]; end;
  end;
  undefine q.msg[q.count - 1];
  q.count := q.count - 1;
end;

function NewMsg(t: MsgType; a: Addr): Message;
var m: Message;
begin
  undefine m;
  m.mtype := t;
  m.addr := a;
  return m;
end;

function IoRequest(t: MsgType; a: Addr): Message;
var m: Message;
begin
  m := NewMsg(t, a);
  m.retry := 0;
  return m;
end;

-- Agents

function CacheAgentId(n: Node): Agent;
var g: Agent;
begin
  undefine g;
  g.io := false;
  g.node := n;
  return g;
end;

function IoAgentId(i: IoAgent): Agent;
var g: Agent;
begin
  undefine g;
  g.io := true;
  g.ioAgent := i;
  return g;
end;

function SameAgent(x: Agent; y: Agent): boolean;
begin
  if x.io != y.io then return false; end;
  if x.io then return x.ioAgent = y.ioAgent; end;
  return x.node = y.node;
end;

function HasReservation(g: Agent): boolean;
begin
  for a: Addr do
    for k: AgentIndex do
      if k < home[a].resvCount then
        if SameAgent(home[a].resv[k], g) then return true; end;
      end;
    end;
  end;
  return false;
end;

function ReservedHere(g: Agent; a: Addr): boolean;
begin
  for k: AgentIndex do
    if k < home[a].resvCount then
      if SameAgent(home[a].resv[k], g) then return true; end;
    end;
  end;
  return false;
end;

function ReservationsOpen(): 0..NUM_AGENTS;
var total: 0..NUM_AGENTS;
begin
  total := 0;
  for a: Addr do
    total := total + home[a].resvCount;
  end;
  return total;
end;

-- Writeback counts are kept relative to the home's received count, which
-- is therefore always zero. Receiving a writeback shifts every count of its
-- node down by one.

function CountDown(c: Count): Count;
begin
  return (c + COUNT_MOD - 1) % COUNT_MOD;
end;

procedure ShiftCounts(n: Node);
begin
  cache[n].wbSent := CountDown(cache[n].wbSent);
  for k: QueueIndex do
    if k < reqCache[n].count then
      reqCache[n].msg[k].count := CountDown(reqCache[n].msg[k].count);
    end;
  end;
  for a: Addr do
    if home[a].busy & home[a].waitCount & !home[a].agent.io then
      if home[a].agent.node = n then
        home[a].count := CountDown(home[a].count);
      end;
    end;
  end;
end;

function CountReached(c: Count): boolean;
begin
  return c = 0 | c > COUNT_WINDOW;
end;

-- Home

function AnyPresent(a: Addr): boolean;
begin
  return exists n: Node do home[a].present[n] end;
end;

function OthersPresent(a: Addr; n: Node): boolean;
begin
  return exists m: Node do m != n & home[a].present[m] end;
end;

function DataFrom(a: Addr; n: Node): boolean;
begin
  if STANDALONE | home[a].unknown then return true; end;
  return home[a].readOwnerValid & home[a].readOwner = n;
end;

procedure SendSnoop(a: Addr; n: Node; t: MsgType);
begin
  Push(snoop[n], NewMsg(t, a));
  home[a].pending[n] := true;
end;

procedure SendToAgent(g: Agent; m: Message);
begin
  if g.io then
    Push(rspIo[g.ioAgent], m);
  else
    Push(rspCache[g.node], m);
  end;
end;

procedure SendRetry(g: Agent; a: Addr; retry: RetryCount);
var m: Message;
begin
  m := NewMsg(Retry, a);
  if !ReservedHere(g, a) & retry >= RETRY_LIMIT & !HasReservation(g) then
    home[a].resv[home[a].resvCount] := g;
    home[a].resvCount := home[a].resvCount + 1;
  end;
  SendToAgent(g, m);
end;

-- Clean-victim address from node n
procedure ApplyVictim(n: Node; a: Addr);
begin
  if !home[a].busy & home[a].present[n] then
    home[a].present[n] := false;
    if home[a].ownerValid & home[a].owner = n then
      home[a].ownerValid := false;
      undefine home[a].owner;
    end;
  end;
end;

procedure ClearTracker(a: Addr);
begin
  home[a].busy := false;
  home[a].evict := false;
  undefine home[a].agent;
  undefine home[a].request;
  undefine home[a].unknown;
  undefine home[a].readOwnerValid;
  undefine home[a].readOwner;
  undefine home[a].readPresent;
  for n: Node do home[a].pending[n] := false; end;
  home[a].gotData := false;
  undefine home[a].data;
  home[a].waitCount := false;
  undefine home[a].count;
  undefine home[a].wrValue;
end;

procedure SetOwner(a: Addr; n: Node);
begin
  for m: Node do home[a].present[m] := (m = n); end;
  home[a].ownerValid := true;
  home[a].owner := n;
end;

procedure ClearOwner(a: Addr);
begin
  home[a].ownerValid := false;
  undefine home[a].owner;
end;

procedure GrantReservation(a: Addr);
begin
  for k: AgentIndex do
    if k < home[a].resvCount - 1 then
      home[a].resv[k] := home[a].resv[k + 1];
    end;
  end;
  undefine home[a].resv[home[a].resvCount - 1];
  home[a].resvCount := home[a].resvCount - 1;
end;

-- Start a home tracker: read the filter, decide snoops and the count wait
procedure StartTracker(g: Agent; m: Message);
var a: Addr;
var t: MsgType;
var snoopAll: boolean;
begin
  a := m.addr;
  t := m.mtype;
  home[a].busy := true;
  home[a].evict := false;
  home[a].agent := g;
  home[a].request := t;
  home[a].gotData := false;
  home[a].waitCount := false;
  trackersBusy := trackersBusy + 1;

  if STANDALONE then
    home[a].unknown := false;
    home[a].readOwnerValid := true;
    for n: Node do home[a].readOwner := n; end;
    home[a].readPresent := true;
  else
    home[a].unknown := unknownSet & !AnyPresent(a);
    home[a].readOwnerValid := home[a].ownerValid;
    if home[a].ownerValid then
      home[a].readOwner := home[a].owner;
    else
      undefine home[a].readOwner;
    end;
    if g.io then
      home[a].readPresent := false;
    else
      home[a].readPresent := home[a].present[g.node];
    end;
  end;

  if t = WrFull then
    home[a].wrValue := m.value;
  end;

  if g.io then
    -- I/O requests snoop the owner, or every holder for writes
    if STANDALONE then
      for n: Node do
        if t = RdOnce then SendSnoop(a, n, SnpShared); else SendSnoop(a, n, SnpInv); end;
      end;
    elsif home[a].unknown then
      for n: Node do
        if t = RdOnce then SendSnoop(a, n, SnpShared); else SendSnoop(a, n, SnpInv); end;
      end;
    elsif t = RdOnce then
      if home[a].ownerValid then SendSnoop(a, home[a].owner, SnpShared); end;
    else
      for n: Node do
        if home[a].present[n] then SendSnoop(a, n, SnpInv); end;
      end;
    end;

    -- Without FIX_COMP the write commits before its snoops are answered
    if !FIX_COMP & (t = WrFull | t = WrPtl) then
      if t = WrFull then
        home[a].mem := m.value;
      else
        home[a].mem := (home[a].mem + 1) % NUM_VALUES;
      end;
      home[a].latest := home[a].mem;
      Push(rspIo[g.ioAgent], NewMsg(Comp, a));
    end;
  else
    -- Cache requests never snoop the requester
    if STANDALONE then
      home[a].waitCount := FIX_STANDALONE_WAIT;
    elsif home[a].unknown then
      home[a].waitCount := true;
      for n: Node do
        if n != g.node then
          if t = RdShared then SendSnoop(a, n, SnpShared); else SendSnoop(a, n, SnpInv); end;
        end;
      end;
    else
      -- A node shown as present may have a writeback of this line in flight
      if FIX_PRESENT_WAIT then
        home[a].waitCount := home[a].present[g.node];
      else
        home[a].waitCount := home[a].ownerValid & home[a].owner = g.node;
      end;
    end;
    if !STANDALONE & !home[a].unknown then
      if home[a].ownerValid then
        if home[a].owner != g.node then
          if t = RdShared then
            SendSnoop(a, home[a].owner, SnpShared);
          else
            SendSnoop(a, home[a].owner, SnpInv);
          end;
        end;
      elsif t != RdShared then
        for n: Node do
          if n != g.node & home[a].present[n] then SendSnoop(a, n, SnpInv); end;
        end;
      end;
    end;
    if home[a].waitCount then
      home[a].count := m.count;
    end;
  end;
end;

procedure HomeRequest(g: Agent; m: Message);
var a: Addr;
var mine: boolean;
var free: 0..NUM_HOME_TRACKERS;
begin
  a := m.addr;

  -- Apply clean-victim addresses first, even if the request is retried
  if !g.io then
    for v: Addr do
      if !isundefined(m.victim[v]) then
        if m.victim[v] then ApplyVictim(g.node, v); end;
      end;
    end;
  end;

  mine := home[a].resvCount > 0;
  if mine then mine := SameAgent(home[a].resv[0], g); end;
  free := NUM_HOME_TRACKERS - trackersBusy;

  if home[a].busy then
    SendRetry(g, a, m.retry);
  elsif home[a].resvCount > 0 & !mine then
    SendRetry(g, a, m.retry);
  elsif mine & free = 0 then
    SendRetry(g, a, m.retry);
  elsif !mine & free <= ReservationsOpen() then
    SendRetry(g, a, m.retry);
  else
    -- Only the oldest reservation of a line may be granted
    assert home[a].resvCount = 0 | mine "reserved line granted out of order";
    if mine then GrantReservation(a); end;
    StartTracker(g, m);
  end;
end;

-- Finish a home tracker once every response and the count are in
procedure FinishTracker(a: Addr);
var g: Agent;
var t: MsgType;
var m: Message;
var value: Value;
var base: Value;
begin
  if home[a].gotData then value := home[a].data; else value := home[a].mem; end;

  if home[a].evict then
    if home[a].gotData then home[a].mem := home[a].data; end;
    for n: Node do home[a].present[n] := false; end;
    ClearOwner(a);
    evictBusy := false;
    ClearTracker(a);
    return;
  end;

  g := home[a].agent;
  t := home[a].request;

  if g.io then
    if t = RdOnce then
      if home[a].gotData then home[a].mem := home[a].data; end;
      assert value = home[a].latest "RdOnce returns stale data";
      if !STANDALONE then ClearOwner(a); end;
      m := NewMsg(Data, a);
      m.state := I;
      m.hasData := true;
      m.value := value;
      Push(rspIo[g.ioAgent], m);
    elsif FIX_COMP then
      if t = WrFull then
        home[a].mem := home[a].wrValue;
      else
        base := value;
        assert base = home[a].latest "partial write merged into stale data";
        home[a].mem := (base + 1) % NUM_VALUES;
      end;
      home[a].latest := home[a].mem;
      for n: Node do home[a].present[n] := false; end;
      ClearOwner(a);
      Push(rspIo[g.ioAgent], NewMsg(Comp, a));
    else
      for n: Node do home[a].present[n] := false; end;
      ClearOwner(a);
    end;
  else
    m := NewMsg(Data, a);
    m.hasData := true;
    m.value := value;
    if t = RdShared then
      if home[a].gotData then home[a].mem := home[a].data; end;
      home[a].present[g.node] := true;
      if !STANDALONE & OthersPresent(a, g.node) then
        ClearOwner(a);
        m.state := S;
      else
        SetOwner(a, g.node);
        m.state := E;
      end;
    elsif t = Upgrade & (STANDALONE | (home[a].readPresent & !home[a].readOwnerValid & !home[a].unknown)) then
      SetOwner(a, g.node);
      m := NewMsg(GrantE, a);
      m.state := E;
    else
      SetOwner(a, g.node);
      if home[a].gotData then m.state := M; else m.state := E; end;
    end;
    assert m.mtype != Data | m.value = home[a].latest "grant carries stale data";
    Push(rspCache[g.node], m);
  end;

  home[a].lost := false;
  trackersBusy := trackersBusy - 1;
  ClearTracker(a);
end;

-- Cache agent

procedure SendUp(n: Node; m: Message);
begin
  Push(upCache[n], m);
end;

procedure AnswerSnoop(n: Node; a: Addr; t: MsgType);
var m: Message;
begin
  m := NewMsg(SnpRsp, a);
  m.hasData := false;
  alias l: cache[n].line[a] do
    if l.wbPending then
      m.state := I;
      m.hasData := true;
      m.value := l.wbValue;
      l.wbPending := false;
      undefine l.wbValue;
    elsif l.state = I then
      m.state := I;
    elsif t = SnpShared then
      if l.state = M then
        m.hasData := true;
        m.value := l.value;
      end;
      l.state := S;
      m.state := S;
    else
      if l.state = M then
        m.hasData := true;
        m.value := l.value;
      end;
      l.state := I;
      undefine l.value;
      l.core := false;
      m.state := I;
    end;
  end;
  SendUp(n, m);
end;

procedure SendRequest(n: Node; a: Addr; t: MsgType);
var m: Message;
begin
  m := NewMsg(t, a);
  alias l: cache[n].line[a] do
    m.count := cache[n].wbSent;
    m.retry := l.retry;
    l.notice := false;
    for v: Addr do
      if v != a then
        m.victim[v] := cache[n].line[v].notice;
        cache[n].line[v].notice := false;
      end;
    end;
    l.tracker := Sent;
    l.request := t;
  end;
  Push(reqCache[n], m);
end;

procedure FinishEviction(n: Node; a: Addr);
begin
  alias l: cache[n].line[a] do
    if l.state = M then
      l.wbPending := true;
      l.wbValue := l.value;
    elsif !STANDALONE then
      l.notice := true;
    end;
    l.state := I;
    undefine l.value;
    l.core := false;
    l.evicting := false;
  end;
end;

procedure ClearCacheTracker(n: Node; a: Addr);
begin
  alias l: cache[n].line[a] do
    l.tracker := Idle;
    undefine l.request;
    l.retry := 0;
  end;
end;

-- Cache agent rules

ruleset n: Node; a: Addr do

  rule "cache read miss"
    cache[n].line[a].tracker = Idle & cache[n].line[a].state = I &
    !cache[n].line[a].wbPending & !cache[n].line[a].evicting
  ==>
    SendRequest(n, a, RdShared);
  end;

  rule "cache write miss"
    cache[n].line[a].tracker = Idle & cache[n].line[a].state = I &
    !cache[n].line[a].wbPending & !cache[n].line[a].evicting
  ==>
    SendRequest(n, a, RdUnique);
  end;

  rule "cache upgrade"
    cache[n].line[a].tracker = Idle & cache[n].line[a].state = S &
    !cache[n].line[a].evicting
  ==>
    SendRequest(n, a, Upgrade);
  end;

  rule "cache resend"
    cache[n].line[a].tracker = Backoff
  ==>
    alias l: cache[n].line[a] do
      if l.request = Upgrade & l.state = I then
        SendRequest(n, a, RdUnique);
      else
        SendRequest(n, a, l.request);
      end;
    end;
  end;

  rule "core store"
    (cache[n].line[a].state = E | cache[n].line[a].state = M) &
    cache[n].line[a].tracker = Idle & !cache[n].line[a].evicting
  ==>
    alias l: cache[n].line[a] do
      l.value := (l.value + 1) % NUM_VALUES;
      l.state := M;
      home[a].latest := l.value;
    end;
  end;

  rule "core takes a copy"
    MODEL_CORES & !cache[n].line[a].core & cache[n].line[a].state != I &
    cache[n].line[a].tracker = Idle & !cache[n].line[a].evicting
  ==>
    cache[n].line[a].core := true;
  end;

  rule "core drops its copy"
    MODEL_CORES & cache[n].line[a].core & cache[n].line[a].tracker = Idle &
    !cache[n].line[a].evicting
  ==>
    cache[n].line[a].core := false;
  end;

  rule "evict"
    cache[n].line[a].state != I & cache[n].line[a].tracker = Idle &
    !cache[n].line[a].evicting
  ==>
    alias l: cache[n].line[a] do
      if l.core then
        l.evicting := true;
        -- Without FIX_CLEAN_VICTIM the address leaves while cores hold the line
        if !FIX_CLEAN_VICTIM & l.state != M & !STANDALONE then
          l.notice := true;
        end;
      else
        FinishEviction(n, a);
      end;
    end;
  end;

  rule "back-invalidation done"
    cache[n].line[a].evicting
  ==>
    alias l: cache[n].line[a] do
      if !FIX_CLEAN_VICTIM & l.state != M then
        l.state := I;
        undefine l.value;
        l.core := false;
        l.evicting := false;
      else
        FinishEviction(n, a);
      end;
    end;
  end;

  rule "directory double-bit error"
    DIR_ERRORS & cache[n].line[a].state != I & cache[n].line[a].tracker = Idle &
    !cache[n].line[a].evicting
  ==>
    alias l: cache[n].line[a] do
      if FIX_DIR_ERROR then
        l.wbPending := true;
        l.wbValue := l.value;
        l.state := I;
        undefine l.value;
        l.core := false;
      else
        l.state := M;
        l.core := true;
      end;
    end;
  end;

  rule "send writeback"
    cache[n].line[a].wbPending
  ==>
    var m: Message;
    begin
      m := NewMsg(WB, a);
      m.hasData := true;
      m.value := cache[n].line[a].wbValue;
      cache[n].line[a].wbPending := false;
      undefine cache[n].line[a].wbValue;
      cache[n].wbSent := (cache[n].wbSent + 1) % COUNT_MOD;
      SendUp(n, m);
  end;

  rule "core acknowledges fill"
    cache[n].line[a].tracker = Fill
  ==>
    ClearCacheTracker(n, a);
    if cache[n].line[a].held then
      AnswerSnoop(n, a, cache[n].line[a].heldType);
      cache[n].line[a].held := false;
      undefine cache[n].line[a].heldType;
    end;
  end;

end;

ruleset n: Node do

  rule "cache agent receives"
    rspCache[n].count > 0
  ==>
    var m: Message;
    begin
      m := rspCache[n].msg[0];
      Pop(rspCache[n]);
      alias l: cache[n].line[m.addr] do
        if l.tracker != Sent then
          error "answer for a tracker that is not waiting";
        end;
        switch m.mtype
        case Data:
          l.state := m.state;
          l.value := m.value;
          l.core := MODEL_CORES;
          l.tracker := Fill;
              case GrantE:
          if l.request != Upgrade | l.state != S then
            error "GrantE without a shared copy";
          end;
          l.state := E;
          l.core := MODEL_CORES;
          l.tracker := Fill;
              case Retry:
          if l.held then
            AnswerSnoop(n, m.addr, l.heldType);
            l.held := false;
            undefine l.heldType;
          end;
          l.tracker := Backoff;
                if l.retry < RETRY_LIMIT then l.retry := l.retry + 1; end;
        else
          error "unexpected message at the cache agent";
        end;
      end;
  end;

  rule "snoop handler"
    snoop[n].count > 0 & !cache[n].line[snoop[n].msg[0].addr].evicting
  ==>
    var m: Message;
    begin
      m := snoop[n].msg[0];
      Pop(snoop[n]);
      alias l: cache[n].line[m.addr] do
        if m.mtype != SnpShared & m.mtype != SnpInv then
          error "unexpected message in the snoop class";
        end;
        if l.tracker = Sent | l.tracker = Fill then
          if l.held then error "second snoop held"; end;
          l.held := true;
          l.heldType := m.mtype;
        else
          AnswerSnoop(n, m.addr, m.mtype);
        end;
      end;
  end;

  rule "home receives from cache agent"
    upCache[n].count > 0
  ==>
    var m: Message;
    var a: Addr;
    begin
      m := upCache[n].msg[0];
      a := m.addr;
      Pop(upCache[n]);
      switch m.mtype
      case SnpRsp:
        if !home[a].busy | !home[a].pending[n] then
          error "snoop response without a snoop";
        end;
        home[a].pending[n] := false;
        if !STANDALONE then
          home[a].present[n] := (m.state = S);
        end;
        if m.hasData & DataFrom(a, n) then
          home[a].gotData := true;
          home[a].data := m.value;
        end;
      case WB:
        ShiftCounts(n);
        if home[a].busy then
          if DataFrom(a, n) then
            home[a].gotData := true;
            home[a].data := m.value;
          end;
          if !STANDALONE then home[a].present[n] := false; end;
        else
          if STANDALONE | (home[a].ownerValid & home[a].owner = n) |
             (unknownSet & !AnyPresent(a)) then
            home[a].mem := m.value;
          end;
          if !STANDALONE then
            home[a].present[n] := false;
            if home[a].ownerValid & home[a].owner = n then ClearOwner(a); end;
          end;
        end;
      else
        error "unexpected message from a cache agent";
      end;
  end;

  rule "home takes cache request"
    reqCache[n].count > 0
  ==>
    var m: Message;
    begin
      m := reqCache[n].msg[0];
      Pop(reqCache[n]);
      if m.mtype != RdShared & m.mtype != RdUnique & m.mtype != Upgrade then
        error "illegal request from a cache agent";
      end;
      HomeRequest(CacheAgentId(n), m);
  end;

end;

-- I/O agent rules

ruleset i: IoAgent; a: Addr do

  rule "I/O read"
    IO_ENABLED & io[i].tracker = Idle
  ==>
    io[i].tracker := Sent;
    io[i].request := RdOnce;
    io[i].addr := a;
    Push(reqIo[i], IoRequest(RdOnce, a));
  end;

  rule "I/O partial write"
    IO_ENABLED & io[i].tracker = Idle
  ==>
    io[i].tracker := Sent;
    io[i].request := WrPtl;
    io[i].addr := a;
    Push(reqIo[i], IoRequest(WrPtl, a));
  end;

  ruleset v: Value do
    rule "I/O full write"
      IO_ENABLED & io[i].tracker = Idle
    ==>
      var m: Message;
      begin
        io[i].tracker := Sent;
        io[i].request := WrFull;
        io[i].addr := a;
        io[i].value := v;
        m := IoRequest(WrFull, a);
        m.value := v;
        Push(reqIo[i], m);
    end;
  end;

end;

ruleset i: IoAgent do

  rule "I/O resend"
    io[i].tracker = Backoff
  ==>
    var m: Message;
    begin
      m := NewMsg(io[i].request, io[i].addr);
      m.retry := io[i].retry;
      if io[i].request = WrFull then m.value := io[i].value; end;
      io[i].tracker := Sent;
      Push(reqIo[i], m);
  end;

  rule "I/O agent receives"
    rspIo[i].count > 0
  ==>
    var m: Message;
    begin
      m := rspIo[i].msg[0];
      Pop(rspIo[i]);
      if io[i].tracker != Sent then
        error "answer for an idle I/O tracker";
      end;
      switch m.mtype
      case Data:
        if io[i].request != RdOnce then error "Data for an I/O write"; end;
        io[i].tracker := Idle;
      case Comp:
        if io[i].request = RdOnce then error "Comp for an I/O read"; end;
        io[i].tracker := Idle;
      case Retry:
        io[i].tracker := Backoff;
        if io[i].retry < RETRY_LIMIT then io[i].retry := io[i].retry + 1; end;
      else
        error "unexpected message at the I/O agent";
      end;
      if io[i].tracker = Idle then
        undefine io[i].request;
        undefine io[i].addr;
        undefine io[i].value;
        io[i].retry := 0;
      end;
  end;

  rule "home takes I/O request"
    reqIo[i].count > 0
  ==>
    var m: Message;
    begin
      m := reqIo[i].msg[0];
      Pop(reqIo[i]);
      if m.mtype != RdOnce & m.mtype != WrFull & m.mtype != WrPtl then
        error "illegal request from an I/O agent";
      end;
      HomeRequest(IoAgentId(i), m);
  end;

end;

-- Home rules

ruleset a: Addr do

  rule "home tracker finishes"
    home[a].busy & !(exists n: Node do home[a].pending[n] end) &
    (!home[a].waitCount | CountReached(home[a].count))
  ==>
    FinishTracker(a);
  end;

  rule "filter eviction"
    FILTER_EVICTIONS & !STANDALONE & !evictBusy & !home[a].busy &
    home[a].resvCount = 0 & AnyPresent(a)
  ==>
    evictBusy := true;
    home[a].busy := true;
    home[a].evict := true;
    home[a].unknown := false;
    home[a].readOwnerValid := home[a].ownerValid;
    if home[a].ownerValid then home[a].readOwner := home[a].owner; end;
    home[a].gotData := false;
    home[a].waitCount := false;
    for n: Node do
      if home[a].present[n] then SendSnoop(a, n, SnpInv); end;
    end;
  end;

  rule "filter double-bit error"
    FILTER_ERRORS & !STANDALONE & !unknownSet & !home[a].busy & AnyPresent(a)
  ==>
    unknownSet := true;
    home[a].lost := true;
    for n: Node do home[a].present[n] := false; end;
    ClearOwner(a);
  end;

end;

-- Initial state

startstate "reset"
begin
  undefine cache;
  undefine io;
  undefine home;
  for n: Node do
    cache[n].wbSent := 0;
    for a: Addr do
      alias l: cache[n].line[a] do
        l.state := I;
        l.core := false;
        l.evicting := false;
        l.tracker := Idle;
        l.retry := 0;
        l.held := false;
        l.wbPending := false;
        l.notice := false;
      end;
    end;
    reqCache[n].count := 0;
    snoop[n].count := 0;
    rspCache[n].count := 0;
    upCache[n].count := 0;
    undefine reqCache[n].msg;
    undefine snoop[n].msg;
    undefine rspCache[n].msg;
    undefine upCache[n].msg;
  end;
  for i: IoAgent do
    io[i].tracker := Idle;
    io[i].retry := 0;
    reqIo[i].count := 0;
    rspIo[i].count := 0;
    undefine reqIo[i].msg;
    undefine rspIo[i].msg;
  end;
  for a: Addr do
    home[a].mem := 0;
    home[a].latest := 0;
    for n: Node do
      home[a].present[n] := false;
      home[a].pending[n] := false;
    end;
    home[a].ownerValid := false;
    home[a].lost := false;
    home[a].busy := false;
    home[a].evict := false;
    home[a].gotData := false;
    home[a].waitCount := false;
    home[a].resvCount := 0;
  end;
  trackersBusy := 0;
  evictBusy := false;
  unknownSet := false;
end;

-- Invariants

invariant "one writer or many readers"
  forall a: Addr do
    forall n: Node do
      (cache[n].line[a].state = E | cache[n].line[a].state = M) ->
      forall m: Node do m = n | cache[m].line[a].state = I end
    end
  end;

invariant "every copy holds the latest value"
  forall a: Addr do
    forall n: Node do
      cache[n].line[a].state != I -> cache[n].line[a].value = home[a].latest
    end
  end;

-- A node has at most one writeback per line in flight, so the counts never
-- leave the window and the node needs no throttle in this model.
invariant "writebacks in flight fit the count window"
  forall n: Node do cache[n].wbSent <= COUNT_WINDOW end;

invariant "filter is a superset of the holders"
  STANDALONE |
  forall a: Addr do
    home[a].lost |
    forall n: Node do
      (cache[n].line[a].state != I -> home[a].present[n]) &
      ((cache[n].line[a].state = E | cache[n].line[a].state = M) ->
       (home[a].ownerValid & home[a].owner = n))
    end
  end;

liveness "every request can complete"
  !CHECK_LIVENESS |
  (forall n: Node do forall a: Addr do cache[n].line[a].tracker = Idle end end) &
  (forall i: IoAgent do io[i].tracker = Idle end);
