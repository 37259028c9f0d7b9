-- Queue link manager pipeline of one dequeue half, one rule firing per clock cycle

const
  NUM_QUEUES: 1;
  NUM_LANES: 2;
  NUM_NODES: 6;
  NUM_DESCS: 1;
  -- Stamps are one bit wider than a node id, so the heads of one queue never
  -- lie half the stamp range apart
  NUM_STAMPS: 16;
  HALF_STAMPS: 8;

type
  queue_t: scalarset(NUM_QUEUES);
  lane_t: 0..NUM_LANES-1;
  node_t: scalarset(NUM_NODES);
  desc_t: 0..NUM_DESCS-1;
  stamp_t: 0..NUM_STAMPS-1;
  count_t: 0..NUM_NODES;
  slot_t: 0..NUM_NODES-1;

  -- A queue table slot and a packet link RAM word have the same shape
  packet_t: record
    node: node_t;
    desc: desc_t;
    stamp: stamp_t;
  end;

  entry_t: record
    count: count_t;
    head: packet_t;
    second: packet_t;
    tail: node_t;
  end;

  -- Reference entry: the packet and the lane that appended it
  item_t: record
    node: node_t;
    desc: desc_t;
    lane: lane_t;
  end;

  fifo_t: record
    len: count_t;
    item: array [slot_t] of item_t;
  end;

  read_t: record
    valid: boolean;
    queue: queue_t;
    addr: node_t;
  end;

  fill_t: record
    valid: boolean;
    queue: queue_t;
    defined: boolean;
    data: packet_t;
  end;

  write_t: record
    valid: boolean;
    addr: node_t;
    data: packet_t;
  end;

  append_t: record
    valid: boolean;
    queue: queue_t;
    node: node_t;
    desc: desc_t;
  end;

  appends_t: array [lane_t] of append_t;

var
  -- Design state: sub-queue (q, l) and the packet link RAM of lane l
  queue_table: array [queue_t] of array [lane_t] of entry_t;
  next_stamp: array [queue_t] of stamp_t;
  packet_link: array [lane_t] of array [node_t] of packet_t;
  read: array [lane_t] of read_t;
  fill: array [lane_t] of fill_t;
  write: array [lane_t] of write_t;

  -- Environment and reference
  expect: array [queue_t] of fifo_t;
  busy: array [node_t] of boolean;
  popped_last: array [queue_t] of boolean;

  -- Inputs of the cycle being taken, undefined between cycles
  input: record
    app: appends_t;
    pop_valid: boolean;
    pop_queue: queue_t;
  end;

-- Reference FIFOs

procedure Push(q: queue_t; n: node_t; d: desc_t; l: lane_t);
begin
  expect[q].item[expect[q].len].node := n;
  expect[q].item[expect[q].len].desc := d;
  expect[q].item[expect[q].len].lane := l;
  expect[q].len := expect[q].len + 1;
end;

procedure PopFront(q: queue_t);
begin
  for i: slot_t do
    if i + 1 < expect[q].len then
      expect[q].item[i] := expect[q].item[i + 1];
    end;
  end;
  expect[q].len := expect[q].len - 1;
  undefine expect[q].item[expect[q].len];
end;

-- Stamp a is older than stamp b
function Older(a: stamp_t; b: stamp_t): boolean;
begin
  return (a + NUM_STAMPS - b) % NUM_STAMPS >= HALF_STAMPS;
end;

-- Sub-queue a pop of q takes: the older table head, else the staged append of
-- the lowest lane, because a staged append is younger than every table entry
function PickLane(q: queue_t; app: appends_t): lane_t;
var
  best: lane_t;
  found: boolean;
begin
  found := false;
  for l: lane_t do
    if queue_table[q][l].count > 0 then
      if !found then
        best := l;
        found := true;
      elsif Older(queue_table[q][l].head.stamp, queue_table[q][best].head.stamp) then
        best := l;
      end;
    end;
  end;
  if found then
    return best;
  end;
  for l: lane_t do
    if !found & app[l].valid & app[l].queue = q then
      best := l;
      found := true;
    end;
  end;
  assert found "pop of an empty queue";
  return best;
end;

-- One clock cycle with the staged appends and the pop request of the inputs

procedure Cycle();
var
  app: appends_t;
  staged: array [lane_t] of packet_t;
  pop_valid: boolean;
  pop_queue: queue_t;
  pop_lane: lane_t;
  done: packet_t;
  done_lane: lane_t;
  old: array [queue_t] of array [lane_t] of entry_t;
  next_read: array [lane_t] of read_t;
  next_write: array [lane_t] of write_t;
  remaining: -1..NUM_NODES;
  fill_hit: boolean;
  pop_hit: boolean;
  app_hit: boolean;
  count: count_t;
begin
  app := input.app;
  pop_valid := input.pop_valid;
  if pop_valid then
    pop_queue := input.pop_queue;
  end;
  undefine input;

  -- Append stamps: consecutive per queue, lane 0 first
  for l: lane_t do
    if app[l].valid then
      staged[l].node := app[l].node;
      staged[l].desc := app[l].desc;
      staged[l].stamp := next_stamp[app[l].queue];
      next_stamp[app[l].queue] := (next_stamp[app[l].queue] + 1) % NUM_STAMPS;
    else
      undefine staged[l];
    end;
  end;

  old := queue_table;

  -- Pop: merge the sub-queue heads, then hand out the head or the staged append
  for l: lane_t do
    next_read[l].valid := false;
    undefine next_read[l].queue;
    undefine next_read[l].addr;
  end;
  if pop_valid then
    pop_lane := PickLane(pop_queue, app);
    done_lane := pop_lane;
    if old[pop_queue][pop_lane].count = 0 then
      assert app[pop_lane].valid & app[pop_lane].queue = pop_queue "pop of an empty sub-queue";
      done := staged[pop_lane];
    else
      done := old[pop_queue][pop_lane].head;
    end;

    -- Refill the second slot from the packet link of the new head
    if old[pop_queue][pop_lane].count >= 3 then
      next_read[pop_lane].valid := true;
      next_read[pop_lane].queue := pop_queue;
      if fill[pop_lane].valid & fill[pop_lane].queue = pop_queue then
        assert fill[pop_lane].defined "new head from undefined packet link data";
        next_read[pop_lane].addr := fill[pop_lane].data.node;
      else
        next_read[pop_lane].addr := old[pop_queue][pop_lane].second.node;
      end;
    end;
  end;

  -- Append: link behind the tail once two packets stay in the sub-queue
  for l: lane_t do
    next_write[l].valid := false;
    undefine next_write[l].addr;
    undefine next_write[l].data;
    if app[l].valid then
      remaining := old[app[l].queue][l].count;
      if pop_valid & pop_queue = app[l].queue & pop_lane = l then
        remaining := remaining - 1;
      end;
      if remaining >= 2 then
        next_write[l].valid := true;
        next_write[l].addr := old[app[l].queue][l].tail;
        next_write[l].data := staged[l];
      end;
    end;
  end;

  -- Queue table update, each sub-queue as in the one-lane design
  for q: queue_t do
    for l: lane_t do
      pop_hit := pop_valid & pop_queue = q & pop_lane = l;
      app_hit := app[l].valid & app[l].queue = q;
      fill_hit := fill[l].valid & fill[l].queue = q;
      if fill_hit then
        assert fill[l].defined "fill of undefined packet link data";
      end;

      if pop_hit then
        if old[q][l].count <= 1 then
          if app_hit then
            queue_table[q][l].head := staged[l];
          end;
        elsif fill_hit then
          queue_table[q][l].head := fill[l].data;
        else
          queue_table[q][l].head := old[q][l].second;
        end;
        if old[q][l].count = 2 & app_hit then
          queue_table[q][l].second := staged[l];
        elsif old[q][l].count >= 3 then
          undefine queue_table[q][l].second;
        end;
      elsif fill_hit then
        queue_table[q][l].second := fill[l].data;
      elsif app_hit & old[q][l].count = 0 then
        queue_table[q][l].head := staged[l];
      elsif app_hit & old[q][l].count = 1 then
        queue_table[q][l].second := staged[l];
      end;

      if app_hit then
        queue_table[q][l].tail := app[l].node;
      end;

      count := old[q][l].count;
      if app_hit & !pop_hit then
        queue_table[q][l].count := count + 1;
      elsif pop_hit & !app_hit then
        queue_table[q][l].count := count - 1;
      end;

      -- Idle fields
      if queue_table[q][l].count = 0 then
        undefine queue_table[q][l].head;
        undefine queue_table[q][l].second;
        undefine queue_table[q][l].tail;
      elsif queue_table[q][l].count = 1 then
        undefine queue_table[q][l].second;
      end;
    end;
  end;

  -- Packet link RAMs: a read sees the old word, a same-word write makes it undefined
  for l: lane_t do
    if read[l].valid then
      fill[l].valid := true;
      fill[l].queue := read[l].queue;
      if (write[l].valid & write[l].addr = read[l].addr)
         | isundefined(packet_link[l][read[l].addr].node) then
        fill[l].defined := false;
        undefine fill[l].data;
      else
        fill[l].defined := true;
        fill[l].data := packet_link[l][read[l].addr];
      end;
    else
      fill[l].valid := false;
      undefine fill[l].queue;
      undefine fill[l].defined;
      undefine fill[l].data;
    end;
    if write[l].valid then
      packet_link[l][write[l].addr] := write[l].data;
    end;

    read[l].valid := next_read[l].valid;
    undefine read[l].queue;
    undefine read[l].addr;
    if next_read[l].valid then
      read[l].queue := next_read[l].queue;
      read[l].addr := next_read[l].addr;
    end;
    write[l].valid := next_write[l].valid;
    undefine write[l].addr;
    undefine write[l].data;
    if next_write[l].valid then
      write[l].addr := next_write[l].addr;
      write[l].data := next_write[l].data;
    end;
  end;

  -- Reference: appends enter in lane order, pops leave in FIFO order
  for l: lane_t do
    if app[l].valid then
      Push(app[l].queue, app[l].node, app[l].desc, l);
      busy[app[l].node] := true;
    end;
  end;
  for q: queue_t do
    popped_last[q] := pop_valid & pop_queue = q;
  end;
  if pop_valid then
    assert done.node = expect[pop_queue].item[0].node
         & done.desc = expect[pop_queue].item[0].desc "popped packet is not the queue's oldest";
    assert done_lane = expect[pop_queue].item[0].lane "popped packet reports the wrong lane";
    PopFront(pop_queue);
    busy[done.node] := false;
    undefine packet_link[done_lane][done.node];
  end;
end;

startstate "reset"
begin
  for q: queue_t do
    for l: lane_t do
      queue_table[q][l].count := 0;
      undefine queue_table[q][l].head;
      undefine queue_table[q][l].second;
      undefine queue_table[q][l].tail;
    end;
    next_stamp[q] := 0;
    expect[q].len := 0;
    undefine expect[q].item;
    popped_last[q] := false;
  end;
  for l: lane_t do
    for n: node_t do
      undefine packet_link[l][n];
    end;
    read[l].valid := false;
    undefine read[l].queue;
    undefine read[l].addr;
    fill[l].valid := false;
    undefine fill[l].queue;
    undefine fill[l].defined;
    undefine fill[l].data;
    write[l].valid := false;
    undefine write[l].addr;
    undefine write[l].data;
  end;
  for n: node_t do
    busy[n] := false;
  end;
  undefine input;
end;

-- Inputs of one cycle, each under the contracts. A lane offers no append, or one
-- of a node that no queue holds and the other lane does not take this cycle. A
-- pop asks for a queue that holds a packet, counting the appends staged with it,
-- and not popped in the cycle before.

function PopAllowed(pop_valid: boolean; pop_queue: queue_t; held: boolean): boolean;
begin
  return !pop_valid | (!popped_last[pop_queue] & (expect[pop_queue].len > 0 | held));
end;

procedure Take(pop_valid: boolean; pop_queue: queue_t);
begin
  input.pop_valid := pop_valid;
  if pop_valid then
    input.pop_queue := pop_queue;
  end;
  Cycle();
end;

ruleset pop_valid: boolean; pop_queue: queue_t do
  rule "no append"
    PopAllowed(pop_valid, pop_queue, false)
    ==>
  begin
    input.app[0].valid := false;
    input.app[1].valid := false;
    Take(pop_valid, pop_queue);
  end;

  ruleset lane: lane_t; queue: queue_t; node: node_t; desc: desc_t do
    rule "one append"
      !busy[node] & PopAllowed(pop_valid, pop_queue, queue = pop_queue)
      ==>
    begin
      input.app[lane].valid := true;
      input.app[lane].queue := queue;
      input.app[lane].node := node;
      input.app[lane].desc := desc;
      input.app[1 - lane].valid := false;
      Take(pop_valid, pop_queue);
    end;
  end;

  ruleset queue0: queue_t; node0: node_t; desc0: desc_t;
          queue1: queue_t; node1: node_t; desc1: desc_t do
    rule "two appends"
      !busy[node0] & !busy[node1] & node0 != node1
      & PopAllowed(pop_valid, pop_queue, queue0 = pop_queue | queue1 = pop_queue)
      ==>
    begin
      input.app[0].valid := true;
      input.app[0].queue := queue0;
      input.app[0].node := node0;
      input.app[0].desc := desc0;
      input.app[1].valid := true;
      input.app[1].queue := queue1;
      input.app[1].node := node1;
      input.app[1].desc := desc1;
      Take(pop_valid, pop_queue);
    end;
  end;
end;

-- The table, the second-slot refills in flight and the packet links rebuild
-- every sub-queue exactly as the reference holds its lane's packets
function LinkWord(l: lane_t; n: node_t): packet_t;
begin
  if write[l].valid & write[l].addr = n then
    return write[l].data;
  end;
  return packet_link[l][n];
end;

function LinkDefined(l: lane_t; n: node_t): boolean;
begin
  return !isundefined(packet_link[l][n].node) | (write[l].valid & write[l].addr = n);
end;

function SubQueueMatches(q: queue_t; l: lane_t): boolean;
var
  current: packet_t;
  seen: count_t;
  prior: stamp_t;
  started: boolean;
begin
  seen := 0;
  started := false;
  for i: slot_t do
    if i < expect[q].len then
      if expect[q].item[i].lane = l then
        if seen >= queue_table[q][l].count then
          return false;
        end;
        if seen = 0 then
          current := queue_table[q][l].head;
        elsif seen = 1 then
          if !isundefined(queue_table[q][l].second.node) then
            current := queue_table[q][l].second;
          elsif fill[l].valid & fill[l].queue = q then
            if !fill[l].defined then
              return false;
            end;
            current := fill[l].data;
          elsif read[l].valid & read[l].queue = q then
            if !LinkDefined(l, read[l].addr) then
              return false;
            end;
            current := LinkWord(l, read[l].addr);
          else
            return false;
          end;
        else
          if !LinkDefined(l, current.node) then
            return false;
          end;
          current := LinkWord(l, current.node);
        end;
        if current.node != expect[q].item[i].node | current.desc != expect[q].item[i].desc then
          return false;
        end;
        -- Stamps rise along the sub-queue
        if started & !Older(prior, current.stamp) then
          return false;
        end;
        prior := current.stamp;
        started := true;
        seen := seen + 1;
      end;
    end;
  end;
  if seen != queue_table[q][l].count then
    return false;
  end;
  if seen > 0 & queue_table[q][l].tail != current.node then
    return false;
  end;
  return true;
end;

invariant "every sub-queue rebuilds to its lane's packets in reference order"
  forall q: queue_t do forall l: lane_t do SubQueueMatches(q, l) end end;

invariant "a node is busy exactly while some queue holds it"
  forall n: node_t do
    busy[n] = exists q: queue_t do
      exists i: slot_t do i < expect[q].len & expect[q].item[i].node = n end
    end
  end;

liveness "every queue can drain"
  forall q: queue_t do forall l: lane_t do queue_table[q][l].count = 0 end end;
