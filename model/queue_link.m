-- Queue link manager pipeline, one rule firing per clock cycle

const
  NUM_QUEUES: 2;
  NUM_NODES: 5;
  NUM_DESCS: 2;

type
  queue_t: scalarset(NUM_QUEUES);
  node_t: scalarset(NUM_NODES);
  desc_t: 0..NUM_DESCS-1;
  count_t: 0..NUM_NODES;
  slot_t: 0..NUM_NODES-1;

  -- A queue table slot and a packet link RAM word have the same shape
  packet_t: record
    node: node_t;
    desc: desc_t;
  end;

  entry_t: record
    count: count_t;
    head: packet_t;
    second: packet_t;
    tail: node_t;
  end;

  fifo_t: record
    len: count_t;
    item: array [slot_t] of packet_t;
  end;

var
  -- Design state
  queue_table: array [queue_t] of entry_t;
  packet_link: array [node_t] of packet_t;
  read: record
    valid: boolean;
    queue: queue_t;
    addr: node_t;
  end;
  fill: record
    valid: boolean;
    queue: queue_t;
    defined: boolean;
    data: packet_t;
  end;
  write: record
    valid: boolean;
    addr: node_t;
    data: packet_t;
  end;

  -- Environment and reference
  expect: array [queue_t] of fifo_t;
  busy: array [node_t] of boolean;
  popped_last: array [queue_t] of boolean;

  -- Inputs of the cycle being taken, undefined between cycles
  input: record
    app_valid: boolean;
    app_queue: queue_t;
    app_node: node_t;
    app_desc: desc_t;
    pop_valid: boolean;
    pop_queue: queue_t;
  end;

-- Reference FIFOs

procedure Push(q: queue_t; p: packet_t);
begin
  expect[q].item[expect[q].len] := p;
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

function PopAllowed(pop_queue: queue_t; app_valid: boolean; app_queue: queue_t): boolean;
begin
  return !popped_last[pop_queue]
         & (expect[pop_queue].len > 0 | (app_valid & app_queue = pop_queue));
end;

-- One clock cycle with the staged append and the pop request of the inputs

procedure Cycle();
var
  app_valid: boolean;
  app_queue: queue_t;
  app_node: node_t;
  app_desc: desc_t;
  pop_valid: boolean;
  pop_queue: queue_t;
  app: packet_t;
  done: packet_t;
  old: array [queue_t] of entry_t;
  next_read_valid: boolean;
  next_read_queue: queue_t;
  next_read_addr: node_t;
  next_write_valid: boolean;
  next_write_addr: node_t;
  next_write_data: packet_t;
  remaining: -1..NUM_NODES;
  fill_hit: boolean;
  pop_hit: boolean;
  app_hit: boolean;
begin
  app_valid := input.app_valid;
  pop_valid := input.pop_valid;
  if app_valid then
    app_queue := input.app_queue;
    app_node := input.app_node;
    app_desc := input.app_desc;
  end;
  if pop_valid then
    pop_queue := input.pop_queue;
  end;
  undefine input;

  old := queue_table;
  if app_valid then
    app.node := app_node;
    app.desc := app_desc;
  else
    undefine app;
  end;

  -- Pop: hand out the head, or the staged append of an empty queue
  next_read_valid := false;
  undefine next_read_queue;
  undefine next_read_addr;
  if pop_valid then
    if old[pop_queue].count = 0 then
      assert app_valid & app_queue = pop_queue "pop of an empty queue";
      done := app;
    else
      done := old[pop_queue].head;
    end;

    -- Refill the second slot from the packet link of the new head
    if old[pop_queue].count >= 3 then
      next_read_valid := true;
      next_read_queue := pop_queue;
      if fill.valid & fill.queue = pop_queue then
        assert fill.defined "new head from undefined packet link data";
        next_read_addr := fill.data.node;
      else
        next_read_addr := old[pop_queue].second.node;
      end;
    end;
  end;

  -- Append: link behind the tail once two packets stay in the queue
  next_write_valid := false;
  undefine next_write_addr;
  undefine next_write_data;
  if app_valid then
    remaining := old[app_queue].count;
    if pop_valid & pop_queue = app_queue then
      remaining := remaining - 1;
    end;
    if remaining >= 2 then
      next_write_valid := true;
      next_write_addr := old[app_queue].tail;
      next_write_data := app;
    end;
  end;

  -- Queue table update
  for q: queue_t do
    pop_hit := pop_valid & pop_queue = q;
    app_hit := app_valid & app_queue = q;
    fill_hit := fill.valid & fill.queue = q;
    if fill_hit then
      assert fill.defined "fill of undefined packet link data";
    end;

    if pop_hit then
      if old[q].count <= 1 then
        if app_hit then
          queue_table[q].head := app;
        end;
      elsif fill_hit then
        queue_table[q].head := fill.data;
      else
        queue_table[q].head := old[q].second;
      end;
      if old[q].count = 2 & app_hit then
        queue_table[q].second := app;
      elsif old[q].count >= 3 then
        undefine queue_table[q].second;
      end;
    elsif fill_hit then
      queue_table[q].second := fill.data;
    elsif app_hit & old[q].count = 0 then
      queue_table[q].head := app;
    elsif app_hit & old[q].count = 1 then
      queue_table[q].second := app;
    end;

    if app_hit then
      queue_table[q].tail := app_node;
    end;

    if app_hit & !pop_hit then
      queue_table[q].count := old[q].count + 1;
    elsif pop_hit & !app_hit then
      queue_table[q].count := old[q].count - 1;
    end;

    -- Idle fields
    if queue_table[q].count = 0 then
      undefine queue_table[q].head;
      undefine queue_table[q].second;
      undefine queue_table[q].tail;
    elsif queue_table[q].count = 1 then
      undefine queue_table[q].second;
    end;
  end;

  -- Packet link RAM: read sees the old word, same-word write makes it undefined
  if read.valid then
    fill.valid := true;
    fill.queue := read.queue;
    if (write.valid & write.addr = read.addr) | isundefined(packet_link[read.addr].node) then
      fill.defined := false;
      undefine fill.data;
    else
      fill.defined := true;
      fill.data := packet_link[read.addr];
    end;
  else
    fill.valid := false;
    undefine fill.queue;
    undefine fill.defined;
    undefine fill.data;
  end;
  if write.valid then
    packet_link[write.addr] := write.data;
  end;

  read.valid := next_read_valid;
  undefine read.queue;
  undefine read.addr;
  if next_read_valid then
    read.queue := next_read_queue;
    read.addr := next_read_addr;
  end;
  write.valid := next_write_valid;
  undefine write.addr;
  undefine write.data;
  if next_write_valid then
    write.addr := next_write_addr;
    write.data := next_write_data;
  end;

  -- Reference: appends enter at the staged cycle, pops leave in FIFO order
  if app_valid then
    Push(app_queue, app);
    busy[app_node] := true;
  end;
  for q: queue_t do
    popped_last[q] := pop_valid & pop_queue = q;
  end;
  if pop_valid then
    assert done = expect[pop_queue].item[0] "popped packet is not the queue's oldest";
    PopFront(pop_queue);
    busy[done.node] := false;
    undefine packet_link[done.node];
  end;
end;

startstate "reset"
begin
  for q: queue_t do
    queue_table[q].count := 0;
    undefine queue_table[q].head;
    undefine queue_table[q].second;
    undefine queue_table[q].tail;
    expect[q].len := 0;
    undefine expect[q].item;
    popped_last[q] := false;
  end;
  for n: node_t do
    undefine packet_link[n];
    busy[n] := false;
  end;
  read.valid := false;
  undefine read.queue;
  undefine read.addr;
  fill.valid := false;
  undefine fill.queue;
  undefine fill.defined;
  undefine fill.data;
  write.valid := false;
  undefine write.addr;
  undefine write.data;
  undefine input;
end;

-- Inputs of one cycle, each under the contracts
rule "idle"
  true ==>
begin
  input.app_valid := false;
  input.pop_valid := false;
  Cycle();
end;

ruleset app_queue: queue_t; app_node: node_t; app_desc: desc_t do
  rule "append"
    !busy[app_node] ==>
  begin
    input.app_valid := true;
    input.app_queue := app_queue;
    input.app_node := app_node;
    input.app_desc := app_desc;
    input.pop_valid := false;
    Cycle();
  end;
end;

ruleset pop_queue: queue_t do
  rule "pop"
    PopAllowed(pop_queue, false, pop_queue) ==>
  begin
    input.app_valid := false;
    input.pop_valid := true;
    input.pop_queue := pop_queue;
    Cycle();
  end;
end;

ruleset app_queue: queue_t; app_node: node_t; app_desc: desc_t; pop_queue: queue_t do
  rule "append and pop"
    !busy[app_node] & PopAllowed(pop_queue, true, app_queue) ==>
  begin
    input.app_valid := true;
    input.app_queue := app_queue;
    input.app_node := app_node;
    input.app_desc := app_desc;
    input.pop_valid := true;
    input.pop_queue := pop_queue;
    Cycle();
  end;
end;

-- The table, the second-slot refill in flight and the packet links rebuild
-- every queue exactly as the reference holds it
function LinkWord(n: node_t): packet_t;
var
  word: packet_t;
begin
  if write.valid & write.addr = n then
    return write.data;
  end;
  word := packet_link[n];
  return word;
end;

function QueueMatches(q: queue_t): boolean;
var
  current: packet_t;
  pending: boolean;
begin
  if queue_table[q].count != expect[q].len then
    return false;
  end;
  if queue_table[q].count = 0 then
    return true;
  end;
  if queue_table[q].head != expect[q].item[0] then
    return false;
  end;
  if queue_table[q].tail != expect[q].item[queue_table[q].count - 1].node then
    return false;
  end;
  for i: slot_t do
    if i >= 1 & i < queue_table[q].count then
      if i = 1 then
        pending := isundefined(queue_table[q].second.node);
        if !pending then
          current := queue_table[q].second;
        elsif fill.valid & fill.queue = q then
          if !fill.defined then
            return false;
          end;
          current := fill.data;
        elsif read.valid & read.queue = q then
          if isundefined(packet_link[read.addr].node) & !(write.valid & write.addr = read.addr) then
            return false;
          end;
          current := LinkWord(read.addr);
        else
          return false;
        end;
      else
        if isundefined(packet_link[current.node].node) & !(write.valid & write.addr = current.node) then
          return false;
        end;
        current := LinkWord(current.node);
      end;
      if current != expect[q].item[i] then
        return false;
      end;
    end;
  end;
  return true;
end;

invariant "every queue rebuilds to its reference order"
  forall q: queue_t do QueueMatches(q) end;

invariant "a node is busy exactly while some queue holds it"
  forall n: node_t do
    busy[n] = exists q: queue_t do
      exists i: slot_t do i < expect[q].len & expect[q].item[i].node = n end
    end
  end;

liveness "every queue can drain"
  forall q: queue_t do queue_table[q].count = 0 end;
