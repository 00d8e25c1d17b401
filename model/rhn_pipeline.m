const
  LINE_COUNT: 4;
  CLUSTER_COUNT: 1;
  ENTRY_COUNT: 4;
  RESERVE_COUNT: 1;
  WAY_COUNT: 2;
  DRAIN_LIMIT: 48;
  QUEUE_DEPTH: 2;

  -- 1 gives the flow one request port and the bank one queue, 2 gives a
  -- lookup port and an update port with a queue each
  REQUEST_PORTS: 2;

  -- false compares the victim only against the rows of the hazard, and not
  -- against the insertion of its own cycle
  CHECK_CURRENT_INSERTION: true;

  -- false keeps the victim candidate of the compare stage unchanged and
  -- reproduces the lost allocation of two back-to-back misses
  RECHECK_CANDIDATE: true;

type
  line_t: scalarset(LINE_COUNT);
  cluster_t: scalarset(CLUSTER_COUNT);
  entry_t: scalarset(ENTRY_COUNT);
  way_t: 0..WAY_COUNT - 1;
  reserve_t: 0..RESERVE_COUNT;
  count_t: 0..ENTRY_COUNT;
  port_t: 0..1;
  depth_t: 0..QUEUE_DEPTH;
  position_t: 0..QUEUE_DEPTH - 1;
  sharers_t: array[cluster_t] of boolean;

  way_rec_t: record
    valid: boolean;
    line: line_t;
    sharers: sharers_t;
  end;

  set_t: array[way_t] of way_rec_t;

  kind_t: enum {READ, INVALIDATE, BACK_INVALIDATE};
  slot_t: enum {FREE, LIVE, COOLING};
  filter_t: enum {
    WAITING,
    LOOKUP_PENDING,
    LOOKUP_QUEUED,
    LOOKUP,
    ALLOCATING,
    ALLOC_PENDING,
    ALLOC_QUEUED,
    REISSUE,
    READY,
    UPDATE_PENDING,
    UPDATE_QUEUED,
    UPDATE,
    DONE
  };
  flow_t: enum {FLOW_IDLE, FLOW_RUN, FLOW_DONE};
  op_kind_t: enum {OP_LOOKUP, OP_UPDATE};
  arrive_kind_t: enum {ARRIVE_NONE, ARRIVE_READ, ARRIVE_INVALIDATE};

  queue_t: record
    count: depth_t;
    slots: array[position_t] of entry_t;
  end;

  entry_rec_t: record
    slot: slot_t;
    kind: kind_t;
    line: line_t;
    requester: cluster_t;
    state: sharers_t;
    head: boolean;
    tail: boolean;
    pred: entry_t;
    filter: filter_t;
    flow: flow_t;
    way: way_t;
  end;

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    entry: entry_t;
    data: set_t;
    allocate: boolean;
    way: way_t;
    victim: boolean;
    victim_line: line_t;
    replay: boolean;
  end;

  insertion_t: record
    valid: boolean;
    line: line_t;
    entry: entry_t;
  end;

var
  ram: set_t;
  pointer: way_t;
  reserve: reserve_t;
  entries: array[entry_t] of entry_rec_t;
  queues: array[port_t] of queue_t;
  last_update: boolean;
  rd: op_t;
  cmp: op_t;
  chk: op_t;
  wr: op_t;
  holders: array[line_t] of sharers_t;

  -- inputs of one cycle, undefined between cycles
  arrive: boolean;
  arrive_kind: kind_t;
  arrive_line: line_t;
  arrive_requester: cluster_t;
  grant: array[port_t] of boolean;
  grant_entry: array[port_t] of entry_t;
  slot: boolean;
  respond: boolean;
  respond_entry: entry_t;

  -- the port grants of a cycle are chosen by a rule of their own, which keeps
  -- the number of rule instances small
  granted: boolean;

-- helpers
function FreeCount(): count_t;
var
  count: count_t;
begin
  count := 0;
  for i: entry_t do
    if entries[i].slot = FREE then
      count := count + 1;
    end;
  end;
  return count;
end;

function FirstFree(): entry_t;
begin
  for i: entry_t do
    if entries[i].slot = FREE then
      return i;
    end;
  end;
  error "no free entry";
end;

-- a stand-in for "no choice" where a ruleset ranges over a scalarset
function FirstEntry(e: entry_t): boolean;
begin
  for i: entry_t do
    return i = e;
  end;
  return false;
end;

function FirstCluster(c: cluster_t): boolean;
begin
  for i: cluster_t do
    return i = c;
  end;
  return false;
end;

function FirstLine(l: line_t): boolean;
begin
  for i: line_t do
    return i = l;
  end;
  return false;
end;

function Writes(op: op_t): boolean;
begin
  return op.valid & !op.replay & (op.kind = OP_UPDATE | op.allocate);
end;

-- the set write of this cycle, which holds the one RAM port
function WriteNow(): boolean;
begin
  return Writes(wr);
end;

function VictimInsertion(): boolean;
begin
  return Writes(wr) & wr.kind = OP_LOOKUP & wr.allocate & wr.victim;
end;

function BackInvalidateLive(line: line_t): boolean;
begin
  return exists i: entry_t do
    entries[i].slot = LIVE
    & entries[i].kind = BACK_INVALIDATE
    & entries[i].line = line
  end;
end;

function Finished(r: entry_rec_t): boolean;
begin
  return r.flow = FLOW_DONE & (r.kind = BACK_INVALIDATE | r.filter = DONE);
end;

function InFlight(r: entry_rec_t): boolean;
var
  f: filter_t;
begin
  if r.slot != LIVE | r.kind = BACK_INVALIDATE then
    return false;
  end;
  f := r.filter;
  return f = LOOKUP_QUEUED | f = LOOKUP | f = ALLOCATING | f = ALLOC_QUEUED
    | f = REISSUE | f = UPDATE_QUEUED | f = UPDATE;
end;

function Covered(line: line_t; cluster: cluster_t): boolean;
begin
  if exists w: way_t do
    ram[w].valid & ram[w].line = line & ram[w].sharers[cluster]
  end then
    return true;
  end;
  return exists i: entry_t do
    entries[i].slot = LIVE
    & entries[i].line = line
    & ((entries[i].kind = BACK_INVALIDATE & entries[i].state[cluster])
       | (entries[i].kind = READ
          & entries[i].requester = cluster
          & entries[i].flow = FLOW_DONE
          & entries[i].filter != DONE))
  end;
end;

procedure StartHead(var r: entry_rec_t);
begin
  r.head := true;
  undefine r.pred;
  if r.kind = BACK_INVALIDATE then
    r.flow := FLOW_RUN;
  else
    r.filter := LOOKUP_PENDING;
  end;
end;

-- request ports and bank queues
function QueueOf(f: filter_t): port_t;
begin
  if REQUEST_PORTS = 1 | f = LOOKUP_PENDING | f = LOOKUP_QUEUED then
    return 0;
  end;
  return 1;
end;

function PortPending(e: entry_t; p: port_t): boolean;
var
  f: filter_t;
begin
  if entries[e].slot != LIVE | entries[e].kind = BACK_INVALIDATE then
    return false;
  end;
  f := entries[e].filter;
  return (f = LOOKUP_PENDING | f = ALLOC_PENDING | f = UPDATE_PENDING)
    & QueueOf(f) = p;
end;

function PortReady(p: port_t): boolean;
begin
  return queues[p].count < QUEUE_DEPTH;
end;

function PortWants(p: port_t): boolean;
begin
  return PortReady(p) & exists i: entry_t do PortPending(i, p) end;
end;

procedure Push(var q: queue_t; e: entry_t);
begin
  assert q.count < QUEUE_DEPTH "push into a full queue";
  q.slots[q.count] := e;
  q.count := q.count + 1;
end;

procedure Pop(var q: queue_t);
begin
  assert q.count > 0 "pop from an empty queue";
  for i: position_t do
    if i + 1 < q.count then
      q.slots[i] := q.slots[i + 1];
    end;
  end;
  q.count := q.count - 1;
  undefine q.slots[q.count];
end;

-- the queue the bank takes its operation from, or -1
function IssueQueue(won: boolean): -1..1;
var
  lookup_ready: boolean;
  update_ready: boolean;
  prefer_lookup: boolean;
begin
  if WriteNow() then
    return -1;
  end;
  if REQUEST_PORTS = 1 then
    if queues[0].count = 0 then
      return -1;
    end;
    if entries[queues[0].slots[0]].filter = LOOKUP_QUEUED & !won then
      return -1;
    end;
    return 0;
  end;
  lookup_ready := queues[0].count > 0;
  update_ready := queues[1].count > 0;
  prefer_lookup := lookup_ready & (!update_ready | last_update);
  if prefer_lookup & won then
    return 0;
  end;
  if update_ready then
    return 1;
  end;
  return -1;
end;

-- a lookup that would issue if it won the issue slot
function SlotWanted(): boolean;
begin
  return IssueQueue(true) != IssueQueue(false);
end;

-- guards of the cycle inputs
function ArrivalAllowed(): boolean;
begin
  return !VictimInsertion() & FreeCount() > reserve;
end;

function CopyHolds(op: op_t; line: line_t): boolean;
begin
  return op.valid & !isundefined(op.data[0].valid)
    & exists w: way_t do op.data[w].valid & op.data[w].line = line end;
end;

function CopyLists(op: op_t; cluster: cluster_t): boolean;
begin
  return op.valid & !isundefined(op.data[0].valid)
    & exists w: way_t do op.data[w].valid & op.data[w].sharers[cluster] end;
end;

function LineUsed(line: line_t): boolean;
begin
  return (exists c: cluster_t do holders[line][c] end)
    | (exists w: way_t do ram[w].valid & ram[w].line = line end)
    | CopyHolds(cmp, line) | CopyHolds(chk, line) | CopyHolds(wr, line)
    | (exists i: entry_t do
         entries[i].slot = LIVE & entries[i].line = line
       end);
end;

function ClusterUsed(cluster: cluster_t): boolean;
begin
  return (exists l: line_t do holders[l][cluster] end)
    | (exists w: way_t do ram[w].valid & ram[w].sharers[cluster] end)
    | CopyLists(cmp, cluster) | CopyLists(chk, cluster) | CopyLists(wr, cluster)
    | (exists i: entry_t do
         entries[i].slot = LIVE
         & ((entries[i].kind = READ & entries[i].requester = cluster)
            | (!isundefined(entries[i].state[cluster]) & entries[i].state[cluster]))
       end);
end;

-- unused lines and clusters are interchangeable, so only the first of them
-- is offered
function FirstUnusedLine(line: line_t): boolean;
begin
  for l: line_t do
    if !LineUsed(l) then
      return l = line;
    end;
  end;
  return false;
end;

function FirstUnusedCluster(cluster: cluster_t): boolean;
begin
  for c: cluster_t do
    if !ClusterUsed(c) then
      return c = cluster;
    end;
  end;
  return false;
end;

function ArrivalChoice(k: arrive_kind_t; l: line_t; c: cluster_t): boolean;
begin
  switch k
  case ARRIVE_NONE:
    return FirstLine(l) & FirstCluster(c);
  case ARRIVE_READ:
    return ArrivalAllowed()
      & (LineUsed(l) | FirstUnusedLine(l))
      & (ClusterUsed(c) | FirstUnusedCluster(c));
  else
    return ArrivalAllowed() & FirstCluster(c)
      & (LineUsed(l) | FirstUnusedLine(l));
  end;
end;

-- a port grants whenever an entry waits for it and its queue has room
function GrantChoice(p: port_t; use: boolean; g: entry_t): boolean;
begin
  if use then
    return PortReady(p) & PortPending(g, p);
  end;
  return !PortWants(p) & FirstEntry(g);
end;

function RespondAllowed(e: entry_t): boolean;
begin
  return entries[e].slot = LIVE & entries[e].flow = FLOW_RUN;
end;

function ResponseChoice(use: boolean; f: entry_t): boolean;
begin
  if use then
    return RespondAllowed(f);
  end;
  return FirstEntry(f);
end;

function SlotChoice(won: boolean): boolean;
begin
  return won | SlotWanted();
end;

procedure Cycle();
var
  old: array[entry_t] of entry_rec_t;
  old_queues: array[port_t] of queue_t;
  old_cmp: op_t;
  old_chk: op_t;
  old_wr: op_t;
  old_ram: set_t;
  old_pointer: way_t;
  old_reserve: reserve_t;
  retiring: array[entry_t] of boolean;
  current: insertion_t;
  data: set_t;
  written: boolean;
  claiming: boolean;
  found: boolean;
  hit: boolean;
  hit_way: way_t;
  candidate: way_t;
  busy: boolean;
  short: boolean;
  source: -1..1;
  e: entry_t;
  p: entry_t;
  n: entry_t;
  w: way_t;
  x: line_t;
begin
  old := entries;
  old_queues := queues;
  old_cmp := cmp;
  old_chk := chk;
  old_wr := wr;
  old_ram := ram;
  old_pointer := pointer;
  old_reserve := reserve;
  source := IssueQueue(slot);

  -- retirement
  for i: entry_t do
    retiring[i] := old[i].slot = LIVE & Finished(old[i]);
  end;

  -- write stage, where a replay decided by the check stage is reported
  written := false;
  claiming := false;
  undefine current;
  current.valid := false;
  if old_wr.valid & old_wr.replay then
    entries[old_wr.entry].filter := ALLOC_PENDING;
  elsif old_wr.valid then
    e := old_wr.entry;
    w := old_wr.way;
    assert old_wr.data = old_ram "set write lost by the bypass";
    data := old_wr.data;
    if old_wr.kind = OP_UPDATE then
      assert old_ram[w].valid & old_ram[w].line = old[e].line
        "update finds its way taken by another line";
      if old[e].kind = READ then
        data[w].sharers := old[e].state;
        data[w].sharers[old[e].requester] := true;
      else
        undefine data[w];
        data[w].valid := false;
      end;
      entries[e].filter := DONE;
    else
      assert !old_ram[w].valid
        | (old_wr.victim & old_ram[w].line = old_wr.victim_line)
        "allocation overwrites a line it did not check";
      if old_wr.victim then
        n := FirstFree();
        undefine entries[n];
        entries[n].kind := BACK_INVALIDATE;
        entries[n].line := old_wr.victim_line;
        entries[n].state := data[w].sharers;
        entries[n].flow := FLOW_IDLE;
        assert reserve > 0 "victim reserve overdrawn";
        reserve := reserve - 1;
        claiming := true;
        current.valid := true;
        current.line := old_wr.victim_line;
        current.entry := n;
      end;
      undefine data[w];
      data[w].valid := true;
      data[w].line := old[e].line;
      for c: cluster_t do
        data[w].sharers[c] := false;
      end;
      data[w].sharers[old[e].requester] := true;
      entries[e].filter := READY;
      entries[e].way := w;
    end;
    ram := data;
    written := true;
  end;

  -- ingress allocation
  if arrive then
    assert !current.valid "ingress inserts in a victim cycle";
    n := FirstFree();
    undefine entries[n];
    entries[n].kind := arrive_kind;
    entries[n].line := arrive_line;
    if arrive_kind = READ then
      entries[n].requester := arrive_requester;
    end;
    entries[n].filter := WAITING;
    entries[n].flow := FLOW_IDLE;
    current.valid := true;
    current.line := arrive_line;
    current.entry := n;
  end;

  -- hazard compare and row write of this cycle's insertion
  if current.valid then
    e := current.entry;
    entries[e].slot := LIVE;
    entries[e].tail := true;
    found := false;
    for i: entry_t do
      if old[i].slot = LIVE & old[i].tail & old[i].line = current.line then
        assert !found "two tails on one line";
        found := true;
        p := i;
      end;
    end;
    if !found then
      StartHead(entries[e]);
    else
      entries[p].tail := false;
      if retiring[p] then
        cover "matched tail retired in the compare cycle" true;
        assert old[p].head "a retiring entry is not head";
        StartHead(entries[e]);
      else
        entries[e].head := false;
        entries[e].pred := p;
      end;
    end;
  end;

  -- successors of retiring heads
  for i: entry_t do
    if old[i].slot = LIVE & !old[i].head then
      if retiring[old[i].pred] then
        StartHead(entries[i]);
      end;
    end;
  end;

  -- free list, refilling the victim reserve first
  for i: entry_t do
    if old[i].slot = COOLING then
      entries[i].slot := FREE;
      if reserve < RESERVE_COUNT then
        reserve := reserve + 1;
      end;
    end;
    if retiring[i] then
      undefine entries[i];
      entries[i].slot := COOLING;
    end;
  end;

  -- check stage, whose probe sees the rows and the insertion of this cycle
  wr := old_chk;
  if old_chk.valid & old_chk.kind = OP_LOOKUP & old_chk.allocate then
    e := old_chk.entry;
    w := old_chk.way;
    if RECHECK_CANDIDATE then
      wr.victim := old_chk.data[w].valid;
      if wr.victim then
        wr.victim_line := old_chk.data[w].line;
      else
        undefine wr.victim_line;
      end;
    end;
    busy := false;
    if wr.victim then
      x := wr.victim_line;
      busy := (exists i: entry_t do old[i].slot = LIVE & old[i].line = x end)
        | (CHECK_CURRENT_INSERTION & current.valid & current.line = x);
    end;
    if RECHECK_CANDIDATE then
      -- a write to the candidate way in this cycle is not in the stage's copy yet
      if Writes(old_wr) & old_wr.way = w then
        busy := true;
      end;
    end;
    short := wr.victim & old_reserve < 1 + (claiming ? 1 : 0);
    cover "replay on a live candidate" busy;
    cover "replay on an empty victim reserve" short & !busy;
    wr.replay := busy | short;
    if busy | short | wr.victim then
      pointer := w;
    end;
  end;

  -- compare stage
  chk := old_cmp;
  if old_cmp.valid & old_cmp.kind = OP_LOOKUP then
    e := old_cmp.entry;
    x := old[e].line;
    hit := false;
    for v: way_t do
      if old_cmp.data[v].valid & old_cmp.data[v].line = x then
        assert !hit "two ways hold one line";
        hit := true;
        hit_way := v;
      end;
    end;
    chk.allocate := false;
    if old[e].filter = LOOKUP then
      assert !BackInvalidateLive(x)
        "head looks up a line whose back-invalidation is live";
      for c: cluster_t do
        assert !holders[x][c] | (hit & old_cmp.data[hit_way].sharers[c])
          "head finds a cached copy missing from the filter";
      end;
      entries[e].flow := FLOW_RUN;
      if hit then
        entries[e].state := old_cmp.data[hit_way].sharers;
        entries[e].way := hit_way;
        entries[e].filter := READY;
      else
        for c: cluster_t do
          entries[e].state[c] := false;
        end;
        if old[e].kind = INVALIDATE then
          entries[e].filter := DONE;
        else
          entries[e].filter := ALLOCATING;
          chk.allocate := true;
        end;
      end;
    else
      assert !hit "reissued allocation hits";
      entries[e].filter := ALLOCATING;
      chk.allocate := true;
    end;
    if !chk.allocate then
      undefine chk;
      chk.valid := false;
    else
      found := false;
      for v: way_t do
        if !found & !old_cmp.data[v].valid then
          found := true;
          candidate := v;
        end;
      end;
      if !found then
        candidate := (old_pointer + 1) % WAY_COUNT;
      end;
      chk.way := candidate;
      chk.victim := old_cmp.data[candidate].valid;
      if chk.victim then
        chk.victim_line := old_cmp.data[candidate].line;
      end;
      chk.replay := false;
    end;
  end;

  -- read stage, which sees the writes of every earlier cycle
  cmp := rd;
  if rd.valid then
    cmp.data := old_ram;
  end;

  -- bypass of this cycle's write into younger operations
  if written then
    if cmp.valid then
      cover "write bypassed into the read stage" true;
      cmp.data := ram;
    end;
    if chk.valid then
      cover "write bypassed into the compare stage" chk.kind = OP_LOOKUP & chk.allocate;
      chk.data := ram;
    end;
    if wr.valid then
      cover "write bypassed into the check stage" wr.kind = OP_LOOKUP & wr.allocate;
      wr.data := ram;
    end;
  end;

  -- bank arbitration
  undefine rd;
  rd.valid := false;
  if source >= 0 then
    assert !written "read and write meet on the one-port RAM";
    e := old_queues[source].slots[0];
    Pop(queues[source]);
    rd.valid := true;
    rd.entry := e;
    rd.replay := false;
    if old[e].filter = UPDATE_QUEUED then
      rd.kind := OP_UPDATE;
      rd.allocate := false;
      rd.way := old[e].way;
      entries[e].filter := UPDATE;
    elsif old[e].filter = LOOKUP_QUEUED then
      rd.kind := OP_LOOKUP;
      entries[e].filter := LOOKUP;
    else
      assert old[e].filter = ALLOC_QUEUED "bank takes an entry that is not queued";
      rd.kind := OP_LOOKUP;
      entries[e].filter := REISSUE;
    end;
    if REQUEST_PORTS = 2 then
      last_update := source = 1;
    end;
  end;
  cover "issue in the cycle before a set write" rd.valid & Writes(wr);

  -- with one port these two are hit at once
  cover "lookup taken with both queues ready"
    REQUEST_PORTS = 1 | (source = 0 & old_queues[1].count > 0);
  cover "both ports push in one cycle" REQUEST_PORTS = 1 | (grant[0] & grant[1]);

  -- request ports into the bank queues
  for q: port_t do
    if grant[q] then
      e := grant_entry[q];
      Push(queues[q], e);
      switch old[e].filter
      case LOOKUP_PENDING:
        entries[e].filter := LOOKUP_QUEUED;
      case ALLOC_PENDING:
        entries[e].filter := ALLOC_QUEUED;
      else
        entries[e].filter := UPDATE_QUEUED;
      end;
    end;
  end;

  -- snoop responses, data to the requester
  if respond then
    e := respond_entry;
    x := old[e].line;
    if old[e].kind = READ then
      cover "data sent before the allocation is done"
        entries[e].filter = ALLOCATING | entries[e].filter = ALLOC_PENDING
        | entries[e].filter = ALLOC_QUEUED | entries[e].filter = REISSUE;
      holders[x][old[e].requester] := true;
    else
      for c: cluster_t do
        if old[e].state[c] then
          holders[x][c] := false;
        end;
      end;
    end;
    entries[e].flow := FLOW_DONE;
  end;

  -- update once the flow and the allocation are done
  for i: entry_t do
    if entries[i].slot = LIVE & entries[i].kind != BACK_INVALIDATE then
      if entries[i].filter = READY & entries[i].flow = FLOW_DONE then
        entries[i].filter := UPDATE_PENDING;
      end;
    end;
  end;

  cover "allocation waits on an empty victim reserve"
    reserve = 0 & exists i: entry_t do
      entries[i].slot = LIVE & entries[i].kind != BACK_INVALIDATE
      & (entries[i].filter = ALLOC_PENDING | entries[i].filter = ALLOC_QUEUED)
    end;
  cover "request queued behind a back-invalidation"
    exists i: entry_t do
      entries[i].slot = LIVE & !entries[i].head & entries[i].kind != BACK_INVALIDATE
      & entries[entries[i].pred].kind = BACK_INVALIDATE
    end;
  cover "bank queue full" exists q: port_t do queues[q].count = QUEUE_DEPTH end;

  undefine arrive;
  undefine arrive_kind;
  undefine arrive_line;
  undefine arrive_requester;
  undefine grant;
  undefine grant_entry;
  undefine slot;
  undefine respond;
  undefine respond_entry;
end;

procedure SetGrant(q: port_t; use: boolean; g: entry_t);
begin
  grant[q] := use;
  if use then
    grant_entry[q] := g;
  end;
end;

procedure SetInputs(k: arrive_kind_t; l: line_t; c: cluster_t;
                    won: boolean; use_response: boolean; f: entry_t);
begin
  arrive := k != ARRIVE_NONE;
  if k = ARRIVE_READ then
    arrive_kind := READ;
    arrive_line := l;
    arrive_requester := c;
  elsif k = ARRIVE_INVALIDATE then
    arrive_kind := INVALIDATE;
    arrive_line := l;
  end;
  slot := won;
  respond := use_response;
  if use_response then
    respond_entry := f;
  end;
end;

-- first the port grants of the cycle, then its other inputs and the cycle
ruleset use_lookup: boolean; g_lookup: entry_t; use_update: boolean; g_update: entry_t do
  rule "ports"
    !granted
    & GrantChoice(0, use_lookup, g_lookup)
    & GrantChoice(1, use_update, g_update)
  ==>
  begin
    SetGrant(0, use_lookup, g_lookup);
    SetGrant(1, use_update, g_update);
    granted := true;
  end;
end;

ruleset use_response: boolean; f: entry_t; won: boolean;
        k: arrive_kind_t; l: line_t; c: cluster_t do
  rule "cycle"
    granted
    & ResponseChoice(use_response, f)
    & SlotChoice(won)
    & ArrivalChoice(k, l, c)
  ==>
  begin
    SetInputs(k, l, c, won, use_response, f);
    Cycle();
    granted := false;
  end;
end;

-- from every state, the slice drains once requests stop: every response
-- comes at the first chance, every port grants the first waiting entry and
-- every lookup wins the issue slot
rule "drain"
  !granted
==>
var
  saved_ram: set_t;
  saved_pointer: way_t;
  saved_reserve: reserve_t;
  saved_entries: array[entry_t] of entry_rec_t;
  saved_queues: array[port_t] of queue_t;
  saved_last_update: boolean;
  saved_rd: op_t;
  saved_cmp: op_t;
  saved_chk: op_t;
  saved_wr: op_t;
  saved_holders: array[line_t] of sharers_t;
  cycles: 0..DRAIN_LIMIT;
begin
  saved_ram := ram;
  saved_pointer := pointer;
  saved_reserve := reserve;
  saved_entries := entries;
  saved_queues := queues;
  saved_last_update := last_update;
  saved_rd := rd;
  saved_cmp := cmp;
  saved_chk := chk;
  saved_wr := wr;
  saved_holders := holders;

  cycles := 0;
  while FreeCount() < ENTRY_COUNT do
    assert cycles < DRAIN_LIMIT "entries still live after the drain limit";
    arrive := false;
    grant[0] := false;
    grant[1] := false;
    slot := true;
    respond := false;
    for i: entry_t do
      for q: port_t do
        if !grant[q] & PortReady(q) & PortPending(i, q) then
          grant[q] := true;
          grant_entry[q] := i;
        end;
      end;
      if !respond & RespondAllowed(i) then
        respond := true;
        respond_entry := i;
      end;
    end;
    Cycle();
    cycles := cycles + 1;
  end;

  ram := saved_ram;
  pointer := saved_pointer;
  reserve := saved_reserve;
  entries := saved_entries;
  queues := saved_queues;
  last_update := saved_last_update;
  rd := saved_rd;
  cmp := saved_cmp;
  chk := saved_chk;
  wr := saved_wr;
  holders := saved_holders;
end;

startstate
begin
  for v: way_t do
    undefine ram[v];
    ram[v].valid := false;
  end;
  pointer := 0;
  reserve := RESERVE_COUNT;
  for i: entry_t do
    undefine entries[i];
    entries[i].slot := FREE;
  end;
  for q: port_t do
    undefine queues[q];
    queues[q].count := 0;
  end;
  last_update := false;
  granted := false;
  undefine rd;
  rd.valid := false;
  undefine cmp;
  cmp.valid := false;
  undefine chk;
  chk.valid := false;
  undefine wr;
  wr.valid := false;
  for l: line_t do
    for c: cluster_t do
      holders[l][c] := false;
    end;
  end;
  undefine arrive;
  undefine arrive_kind;
  undefine arrive_line;
  undefine arrive_requester;
  undefine grant;
  undefine grant_entry;
  undefine slot;
  undefine respond;
  undefine respond_entry;
end;

invariant "one head per line"
  forall i: entry_t do
    forall j: entry_t do
      i = j
      | !(entries[i].slot = LIVE & entries[i].head
          & entries[j].slot = LIVE & entries[j].head
          & entries[i].line = entries[j].line)
    end
  end;

invariant "one filter operation per line in flight"
  forall i: entry_t do
    forall j: entry_t do
      i = j
      | !(InFlight(entries[i]) & InFlight(entries[j])
          & entries[i].line = entries[j].line)
    end
  end;

invariant "filter covers every cached copy"
  forall l: line_t do
    forall c: cluster_t do
      !holders[l][c] | Covered(l, c)
    end
  end;

invariant "victim reserve backed by free entries"
  reserve <= FreeCount();
