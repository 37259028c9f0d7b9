-- Cell ownership protocol of Ludza-TM, one rule per message

const
  NUM_CELLS: 2;
  NUM_PORTS: 2;
  MAX_LEN: 2;
  MAX_REPLICAS: 2;
  FIFO_DEPTH: 1;
  SIDE_DEPTH: 1;
  MAX_POPS: 2;
  COUNT_MAX: 8;
  REFS_MAX: 8;
  LANES: 2;
  -- Partial counts wrap at the largest replica count, as 3-bit counts do at R = 8
  PART_MOD: MAX_REPLICAS;

type
  cell_t: scalarset(NUM_CELLS);
  port_t: scalarset(NUM_PORTS);
  len_t: 1..MAX_LEN;
  index_t: 0..MAX_LEN-1;
  linked_t: 0..MAX_LEN;
  replicas_t: 1..MAX_REPLICAS;
  owners_t: 0..MAX_REPLICAS;
  released_t: 0..MAX_REPLICAS-1;
  resv_t: 0..MAX_LEN;
  slot_t: 0..NUM_CELLS-1;
  depth_t: 0..NUM_CELLS;
  count_t: 0..COUNT_MAX;
  refs_t: 0..REFS_MAX;
  lane_t: 0..LANES-1;
  part_t: 0..PART_MOD-1;

  -- Only the fields that decide ownership and charge
  desc_t: record
    head: cell_t;
    len: len_t;
    replicas: replicas_t;
    resv: resv_t;
  end;

  pop_kind_e: enum { POP_PICK, POP_FLUSH, POP_AGE };

  pop_t: record
    kind: pop_kind_e;
    expect: cell_t;
  end;

  queue_t: record
    count: depth_t;
    node: array [slot_t] of desc_t;
    pops: 0..MAX_POPS;
    pop: array [0..MAX_POPS-1] of pop_t;
  end;

  walk_t: record
    desc: desc_t;
    current: cell_t;
    index: index_t;
  end;

  -- One credit per port, so the egress FIFO holds one entry
  entry_t: record
    valid: boolean;
    stale: boolean;
    cell: cell_t;
    replicas: replicas_t;
    resv: boolean;
  end;

  port_state_t: record
    up: boolean;
    fifo_count: 0..FIFO_DEPTH;
    fifo: array [0..FIFO_DEPTH-1] of desc_t;
    walking: boolean;
    walker: walk_t;
    egress: entry_t;
  end;

  open_e: enum { OPEN_IDLE, OPEN_DROP, OPEN_ADMIT };

  open_t: record
    state: open_e;
    desc: desc_t;
    tail: cell_t;
    linked: linked_t;
    target: array [port_t] of boolean;
    first: port_t;
  end;

  replica_t: record
    desc: desc_t;
    port: port_t;
  end;

  maint_e: enum { MAINT_IDLE, MAINT_RESERVED, MAINT_BUSY };

  maint_t: record
    state: maint_e;
    job: walk_t;
    charged: boolean;
  end;

  chain_t: record
    valid: boolean;
    head: cell_t;
    cells: len_t;
  end;

  -- Counted release on its way through the release-count pipeline
  rel_t: record
    valid: boolean;
    cell: cell_t;
    replicas: replicas_t;
    resv: boolean;
    charge: boolean;
  end;

  write_t: record
    valid: boolean;
    cell: cell_t;
    value: part_t;
  end;

var
  -- Cell pool. The never-used counter is kept as a set, so its cells leave in any
  -- order, which covers the counter's own order and lets cells be symmetric.
  init_done: boolean;
  fresh: array [cell_t] of boolean;
  listed: array [cell_t] of boolean;
  released: array [cell_t] of released_t;

  -- Ingress side
  held: array [cell_t] of boolean;

  -- Enqueue path and queue link
  open: open_t;
  side_count: 0..SIDE_DEPTH;
  side: array [0..SIDE_DEPTH-1] of replica_t;
  chain: chain_t;
  link: array [cell_t] of cell_t;
  -- One queue per port
  queue: array [port_t] of queue_t;

  -- Dequeue engine and egress side
  port: array [port_t] of port_state_t;
  maint: maint_t;

  -- Release counts. Egress lane r and, in cycles that lane leaves free, the
  -- walker use count lane r. Each count lane reads both partial counts and writes
  -- its own one. Copies of a partial count per reading lane always hold the same
  -- value, so the model keeps one.
  rel_in: array [lane_t] of rel_t;
  walk_in: rel_t;
  upd: array [lane_t] of rel_t;
  upd_read: array [lane_t] of array [lane_t] of part_t;
  wr: array [lane_t] of write_t;
  last: array [lane_t] of write_t;
  part: array [lane_t] of array [cell_t] of part_t;

  -- Occupancy, one ingress group
  queue_cells: array [port_t] of count_t;
  group_resv: count_t;
  group_other: count_t;

  -- Ghost state: who should hold each cell and how it is charged
  owners: array [cell_t] of owners_t;
  charged: array [cell_t] of boolean;
  charged_resv: array [cell_t] of boolean;
  resets: 0..1;

-- Helpers

function PoolFree(c: cell_t): boolean;
begin
  return listed[c] | fresh[c];
end;

-- Port mask {first, second}, a single port when both are the same
function Replicas(first: port_t; second: port_t): 0..NUM_PORTS;
var n: 0..NUM_PORTS;
begin
  n := 0;
  if port[first].up then
    n := n + 1;
  end;
  if second != first & port[second].up then
    n := n + 1;
  end;
  return n;
end;

function Targets(): 0..NUM_PORTS;
var n: 0..NUM_PORTS;
begin
  n := 0;
  for p: port_t do
    if open.target[p] then
      n := n + 1;
    end;
  end;
  return n;
end;

function Picks(p: port_t): 0..MAX_POPS;
var n: 0..MAX_POPS;
begin
  n := 0;
  for i: 0..MAX_POPS-1 do
    if i < queue[p].pops then
      if queue[p].pop[i].kind = POP_PICK then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- Occurrences of c among the first n cells of a chain
function CountChain(c: cell_t; start: cell_t; n: linked_t): refs_t;
var x: cell_t;
var r: refs_t;
begin
  r := 0;
  x := start;
  for i: 1..MAX_LEN do
    if i <= n then
      if x = c then
        r := r + 1;
      end;
      if i < n then
        if isundefined(link[x]) then
          return r;
        end;
        x := link[x];
      end;
    end;
  end;
  return r;
end;

function ChainLinked(start: cell_t; n: linked_t): boolean;
var x: cell_t;
begin
  x := start;
  for i: 1..MAX_LEN do
    if i < n then
      if isundefined(link[x]) then
        return false;
      end;
      x := link[x];
    end;
  end;
  return true;
end;

-- References to c, one per replica that still has to return it
function Refs(c: cell_t): refs_t;
var r: refs_t;
begin
  r := 0;
  if held[c] then
    r := r + 1;
  end;
  if open.state = OPEN_ADMIT then
    r := r + CountChain(c, open.desc.head, open.linked) * Targets();
  end;
  for i: 0..SIDE_DEPTH-1 do
    if i < side_count then
      r := r + CountChain(c, side[i].desc.head, side[i].desc.len);
    end;
  end;
  if chain.valid then
    r := r + CountChain(c, chain.head, chain.cells);
  end;
  for p: port_t do
    for i: slot_t do
      if i < queue[p].count then
        r := r + CountChain(c, queue[p].node[i].head, queue[p].node[i].len);
      end;
    end;
    for i: 0..FIFO_DEPTH-1 do
      if i < port[p].fifo_count then
        r := r + CountChain(c, port[p].fifo[i].head, port[p].fifo[i].len);
      end;
    end;
    if port[p].walking then
      r := r + CountChain(c, port[p].walker.current, port[p].walker.desc.len - port[p].walker.index);
    end;
    if port[p].egress.valid & !port[p].egress.stale then
      if port[p].egress.cell = c then
        r := r + 1;
      end;
    end;
  end;
  if maint.state = MAINT_BUSY then
    r := r + CountChain(c, maint.job.current, maint.job.desc.len - maint.job.index);
  end;
  for l: lane_t do
    if rel_in[l].valid & rel_in[l].cell = c then
      r := r + 1;
    end;
    if upd[l].valid & upd[l].cell = c then
      r := r + 1;
    end;
  end;
  if walk_in.valid & walk_in.cell = c then
    r := r + 1;
  end;
  return r;
end;

-- Partial count of lane w as the next read will see it once forwarded
function Part(w: lane_t; c: cell_t): part_t;
begin
  if wr[w].valid & wr[w].cell = c then
    return wr[w].value;
  end;
  return part[w][c];
end;

function ChainsLinked(): boolean;
begin
  if open.state = OPEN_ADMIT then
    if !ChainLinked(open.desc.head, open.linked) then
      return false;
    end;
  end;
  for i: 0..SIDE_DEPTH-1 do
    if i < side_count then
      if !ChainLinked(side[i].desc.head, side[i].desc.len) then
        return false;
      end;
    end;
  end;
  if chain.valid then
    if !ChainLinked(chain.head, chain.cells) then
      return false;
    end;
  end;
  for p: port_t do
    for i: slot_t do
      if i < queue[p].count then
        if !ChainLinked(queue[p].node[i].head, queue[p].node[i].len) then
          return false;
        end;
      end;
    end;
    for i: 0..FIFO_DEPTH-1 do
      if i < port[p].fifo_count then
        if !ChainLinked(port[p].fifo[i].head, port[p].fifo[i].len) then
          return false;
        end;
      end;
    end;
    if port[p].walking then
      if !ChainLinked(port[p].walker.current, port[p].walker.desc.len - port[p].walker.index) then
        return false;
      end;
    end;
  end;
  if maint.state = MAINT_BUSY then
    if !ChainLinked(maint.job.current, maint.job.desc.len - maint.job.index) then
      return false;
    end;
  end;
  return true;
end;

function ExpectedQueueCells(p: port_t): count_t;
var s: count_t;
begin
  s := 0;
  for i: slot_t do
    if i < queue[p].count then
      s := s + queue[p].node[i].len;
    end;
  end;
  for i: 0..SIDE_DEPTH-1 do
    if i < side_count then
      if side[i].port = p then
        s := s + side[i].desc.len;
      end;
    end;
  end;
  if open.state = OPEN_ADMIT then
    if open.target[p] then
      s := s + open.desc.len;
    end;
  end;
  return s;
end;

-- Charged cells of the group, reserved or not, including beats still to come
function ExpectedGroup(resv: boolean): count_t;
var s: count_t;
begin
  s := 0;
  for c: cell_t do
    if charged[c] & charged_resv[c] = resv then
      s := s + 1;
    end;
  end;
  if open.state = OPEN_ADMIT then
    for k: index_t do
      if k >= open.linked & k < open.desc.len & (k < open.desc.resv) = resv then
        s := s + 1;
      end;
    end;
  end;
  return s;
end;

function Drained(p: port_t): boolean;
begin
  for i: 0..SIDE_DEPTH-1 do
    if i < side_count then
      if side[i].port = p then
        return false;
      end;
    end;
  end;
  if open.state = OPEN_ADMIT then
    if open.target[p] then
      return false;
    end;
  end;
  return queue[p].count = 0 & queue[p].pops = 0 & port[p].fifo_count = 0
         & !port[p].walking & !port[p].egress.valid;
end;

-- A beat that fails an admitted packet needs the partial-chain register
function ChainRoom(sop: boolean; eop: boolean): boolean;
begin
  if !chain.valid | open.state != OPEN_ADMIT then
    return true;
  end;
  if sop then
    return false;
  end;
  return (open.linked + 1 = open.desc.len) = eop;
end;

-- Cell pool

procedure Free(c: cell_t);
begin
  listed[c] := true;
  owners[c] := 0;
  charged[c] := false;
  charged_resv[c] := false;
  undefine link[c];
end;

procedure Release(c: cell_t; replicas: replicas_t; resv: boolean; charge: boolean);
begin
  assert !PoolFree(c) "cell freed twice";
  assert owners[c] = replicas "release tag has a replica count the cell does not have";
  assert charged[c] = charge "release charged flag differs from the cell's charge";
  if charge then
    assert charged_resv[c] = resv "release reserved tag differs from the cell's charge";
  end;

  if replicas > 1 & released[c] + 1 < replicas then
    released[c] := released[c] + 1;
    return;
  end;
  released[c] := 0;

  if charge then
    if resv then
      assert group_resv > 0 "group reserved count underflows";
      group_resv := group_resv - 1;
    else
      assert group_other > 0 "group shared count underflows";
      group_other := group_other - 1;
    end;
  end;
  Free(c);
end;

-- Enqueue path

procedure ClearOpen();
begin
  undefine open;
  open.state := OPEN_IDLE;
end;

procedure Append(d: desc_t; p: port_t);
begin
  assert queue[p].count < NUM_CELLS "queue table overflows";
  queue[p].node[queue[p].count] := d;
  queue[p].count := queue[p].count + 1;
end;

procedure LinkCell(c: cell_t);
var k: index_t;
begin
  k := open.linked;
  link[open.tail] := c;
  open.tail := c;
  open.linked := open.linked + 1;
  owners[c] := open.desc.replicas;
  charged[c] := true;
  charged_resv[c] := k < open.desc.resv;
end;

-- First replica at the last beat, the others through the side FIFO
procedure Complete();
begin
  Append(open.desc, open.first);
  for p: port_t do
    if open.target[p] & p != open.first then
      assert side_count < SIDE_DEPTH "replica side FIFO overflows";
      side[side_count].desc := open.desc;
      side[side_count].port := p;
      side_count := side_count + 1;
    end;
  end;
  ClearOpen();
end;

-- Admitted packet fails: reverse the whole charge, linked cells become a chain
procedure FailOpen();
var x: cell_t;
begin
  for p: port_t do
    if open.target[p] then
      assert queue_cells[p] >= open.desc.len "queue count underflows on reversal";
      queue_cells[p] := queue_cells[p] - open.desc.len;
    end;
  end;
  assert group_resv >= open.desc.resv "group reserved count underflows on reversal";
  assert group_other >= open.desc.len - open.desc.resv "group shared count underflows on reversal";
  group_resv := group_resv - open.desc.resv;
  group_other := group_other - (open.desc.len - open.desc.resv);

  x := open.desc.head;
  for i: 1..MAX_LEN do
    if i <= open.linked then
      owners[x] := 1;
      charged[x] := false;
      charged_resv[x] := false;
      if i < open.linked then
        x := link[x];
      end;
    end;
  end;

  assert !chain.valid "partial chain finds its register full";
  chain.valid := true;
  chain.head := open.desc.head;
  chain.cells := open.linked;
  ClearOpen();
end;

procedure DropFirst(c: cell_t; eop: boolean);
begin
  if open.state = OPEN_ADMIT then
    FailOpen();
  end;
  ClearOpen();
  Release(c, 1, false, false);
  if !eop then
    open.state := OPEN_DROP;
  end;
end;

procedure StartPacket(c: cell_t; eop: boolean; len: len_t; first: port_t;
                      second: port_t; resv: resv_t);
var replicas: 0..NUM_PORTS;
begin
  replicas := Replicas(first, second);
  if replicas = 0 | replicas - 1 > SIDE_DEPTH - side_count then
    DropFirst(c, eop);
    return;
  end;

  if open.state = OPEN_ADMIT then
    FailOpen();
  end;
  ClearOpen();

  -- Wrong count at the first beat: charge and reversal cancel
  if (len = 1) != eop then
    Release(c, 1, false, false);
    return;
  end;

  -- Charge the whole packet
  open.state := OPEN_ADMIT;
  open.desc.head := c;
  open.desc.len := len;
  open.desc.replicas := replicas;
  open.desc.resv := resv;
  open.tail := c;
  open.linked := 1;
  for p: port_t do
    open.target[p] := (p = first | p = second) & port[p].up;
    if open.target[p] then
      queue_cells[p] := queue_cells[p] + len;
    end;
  end;
  if port[first].up then
    open.first := first;
  else
    open.first := second;
  end;
  group_resv := group_resv + resv;
  group_other := group_other + (len - resv);
  owners[c] := replicas;
  charged[c] := true;
  charged_resv[c] := 0 < resv;

  if eop then
    Complete();
  end;
end;

procedure ContinuePacket(c: cell_t; eop: boolean; own: boolean);
var complete: boolean;
begin
  switch open.state
  case OPEN_IDLE:
    Release(c, 1, false, false);
  case OPEN_DROP:
    Release(c, 1, false, false);
    if eop then
      ClearOpen();
    end;
  case OPEN_ADMIT:
    complete := open.linked + 1 = open.desc.len;
    if complete = eop then
      LinkCell(c);
      if complete then
        Complete();
      end;
    elsif own then
      LinkCell(c);
      FailOpen();
    else
      FailOpen();
      Release(c, 1, false, false);
    end;
  end;
end;

-- Block reset, the ingress side drops what it holds

procedure ResetBlock();
begin
  init_done := false;
  for c: cell_t do
    fresh[c] := true;
    listed[c] := false;
    released[c] := 0;
    held[c] := false;
    owners[c] := 0;
    charged[c] := false;
    charged_resv[c] := false;
  end;
  undefine link;

  ClearOpen();
  side_count := 0;
  undefine side;
  undefine chain;
  chain.valid := false;

  for p: port_t do
    queue[p].count := 0;
    undefine queue[p].node;
    queue[p].pops := 0;
    undefine queue[p].pop;
    port[p].up := false;
    port[p].fifo_count := 0;
    undefine port[p].fifo;
    port[p].walking := false;
    undefine port[p].walker;
    queue_cells[p] := 0;
  end;

  undefine maint;
  maint.state := MAINT_IDLE;
  group_resv := 0;
  group_other := 0;

  -- The sweep clears every copy before init_done
  undefine rel_in;
  undefine walk_in;
  undefine upd;
  undefine upd_read;
  undefine wr;
  undefine last;
  for l: lane_t do
    rel_in[l].valid := false;
    upd[l].valid := false;
    wr[l].valid := false;
    last[l].valid := false;
    for c: cell_t do
      part[l][c] := 0;
    end;
  end;
  walk_in.valid := false;
end;

-- While a counted release is in the pipeline only releases and the clock
-- move, which keeps the interleavings of the rest of the block out of the
-- pipeline's cycles
function Busy(): boolean;
begin
  return walk_in.valid | exists l: lane_t do
    rel_in[l].valid | upd[l].valid | wr[l].valid | last[l].valid
  end;
end;

function Counted(replicas: replicas_t; charge: boolean): boolean;
begin
  return replicas > 1 & charge;
end;

procedure Hold(var r: rel_t; c: cell_t; replicas: replicas_t; resv: boolean; charge: boolean);
begin
  r.valid := true;
  r.cell := c;
  r.replicas := replicas;
  r.resv := resv;
  r.charge := charge;
end;

procedure ClearEntry(p: port_t);
begin
  undefine port[p].egress;
  port[p].egress.valid := false;
  port[p].egress.stale := false;
end;

startstate "after reset"
begin
  ResetBlock();
  for p: port_t do
    ClearEntry(p);
  end;
  resets := 0;
end;

-- Only one reset is taken, because the block is in the same state after every reset.
-- More would also let every state reach an empty buffer through a reset, which would
-- hide a lost cell from the liveness check.
rule "block reset"
  resets = 0
==>
begin
  resets := 1;
  ResetBlock();
  for p: port_t do
    if port[p].egress.valid then
      port[p].egress.stale := true;
      undefine port[p].egress.replicas;
      undefine port[p].egress.resv;
    end;
  end;
end;

rule "initialisation ends"
  !Busy() & !init_done & forall p: port_t do !port[p].egress.valid end
==>
begin
  init_done := true;
end;

-- Allocation

ruleset c: cell_t do
  rule "allocate a cell"
    !Busy() & init_done & PoolFree(c)
  ==>
  begin
    assert !held[c] & owners[c] = 0 "free cell is owned";
    fresh[c] := false;
    listed[c] := false;
    held[c] := true;
    owners[c] := 1;
  end;
end;

-- Enqueue

ruleset c: cell_t; eop: boolean; len: len_t; first: port_t; second: port_t;
        resv: 0..1 do
  rule "ingress sends a first beat"
    !Busy() & init_done & held[c] & resv <= len & (resv = 0 | Replicas(first, second) = 1)
    & ChainRoom(true, eop)
  ==>
  begin
    held[c] := false;
    StartPacket(c, eop, len, first, second, resv);
  end;
end;

-- Bad length, empty mask, discard or a threshold
ruleset c: cell_t; eop: boolean do
  rule "ingress sends a first beat that admission drops"
    !Busy() & init_done & held[c] & ChainRoom(true, eop)
  ==>
  begin
    held[c] := false;
    DropFirst(c, eop);
  end;
end;

-- The failing beat's own cell goes into the chain or straight to release
ruleset c: cell_t; eop: boolean; own: boolean do
  rule "ingress sends a later beat"
    !Busy() & init_done & held[c] & ChainRoom(false, eop) & (!own | open.state = OPEN_ADMIT)
  ==>
  begin
    held[c] := false;
    ContinuePacket(c, eop, own);
  end;
end;

rule "replicator appends a waiting replica"
  !Busy() & side_count > 0
==>
begin
  Append(side[0].desc, side[0].port);
  for i: 0..SIDE_DEPTH-1 do
    if i + 1 < side_count then
      side[i] := side[i + 1];
    end;
  end;
  side_count := side_count - 1;
  undefine side[side_count];
end;

-- Ports, pops and emission

ruleset p: port_t do
  rule "port enabled"
    !Busy() & init_done & !port[p].up & Drained(p)
  ==>
  begin
    port[p].up := true;
  end;

  rule "port disabled"
    !Busy() & port[p].up
  ==>
  begin
    port[p].up := false;
  end;

  rule "scheduler picks a queue"
    !Busy() & port[p].up & queue[p].count > queue[p].pops & queue[p].pops < MAX_POPS
    & port[p].fifo_count + Picks(p) < FIFO_DEPTH
  ==>
  begin
    queue[p].pop[queue[p].pops].kind := POP_PICK;
    queue[p].pops := queue[p].pops + 1;
  end;

  -- Port down, or a queue flush on a port that is up
  rule "maintenance flushes a queue"
    !Busy() & maint.state = MAINT_IDLE & queue[p].count > queue[p].pops & queue[p].pops < MAX_POPS
  ==>
  begin
    queue[p].pop[queue[p].pops].kind := POP_FLUSH;
    queue[p].pops := queue[p].pops + 1;
    maint.state := MAINT_RESERVED;
  end;

  -- Aging acts only on a queue with no pops in flight (DR-3)
  rule "maintenance pops an aged head"
    !Busy() & port[p].up & maint.state = MAINT_IDLE & queue[p].count > 0 & queue[p].pops = 0
  ==>
  begin
    queue[p].pop[0].kind := POP_AGE;
    queue[p].pop[0].expect := queue[p].node[0].head;
    queue[p].pops := 1;
    maint.state := MAINT_RESERVED;
  end;

  rule "pop reaches the queue table"
    !Busy() & queue[p].pops > 0
  ==>
  var pop: pop_t;
  var node: desc_t;
  begin
    pop := queue[p].pop[0];
    for i: 0..MAX_POPS-1 do
      if i + 1 < queue[p].pops then
        queue[p].pop[i] := queue[p].pop[i + 1];
      end;
    end;
    queue[p].pops := queue[p].pops - 1;
    undefine queue[p].pop[queue[p].pops];

    assert queue[p].count > 0 "pop reaches an empty queue";
    node := queue[p].node[0];
    if pop.kind = POP_AGE then
      assert node.head = pop.expect "aging pop removes a packet it did not judge";
    end;
    for i: slot_t do
      if i + 1 < queue[p].count then
        queue[p].node[i] := queue[p].node[i + 1];
      end;
    end;
    queue[p].count := queue[p].count - 1;
    undefine queue[p].node[queue[p].count];

    -- Egress discharge at the pop
    assert queue_cells[p] >= node.len "queue count underflows at a pop";
    queue_cells[p] := queue_cells[p] - node.len;

    if pop.kind = POP_PICK then
      assert port[p].fifo_count < FIFO_DEPTH "descriptor FIFO overflows";
      port[p].fifo[port[p].fifo_count] := node;
      port[p].fifo_count := port[p].fifo_count + 1;
    else
      assert maint.state = MAINT_RESERVED "maintenance pop finds the walker taken";
      maint.state := MAINT_BUSY;
      maint.job.desc := node;
      maint.job.current := node.head;
      maint.job.index := 0;
      maint.charged := true;
    end;
  end;

  rule "walker takes a descriptor"
    !Busy() & port[p].up & !port[p].walking & port[p].fifo_count > 0
  ==>
  begin
    port[p].walking := true;
    port[p].walker.desc := port[p].fifo[0];
    port[p].walker.current := port[p].fifo[0].head;
    port[p].walker.index := 0;
    for i: 0..FIFO_DEPTH-1 do
      if i + 1 < port[p].fifo_count then
        port[p].fifo[i] := port[p].fifo[i + 1];
      end;
    end;
    port[p].fifo_count := port[p].fifo_count - 1;
    undefine port[p].fifo[port[p].fifo_count];
  end;

  -- The next cell's link is read in the slot that emits the cell
  rule "walker issues a read address"
    !Busy() & port[p].up & port[p].walking & !port[p].egress.valid
  ==>
  begin
    port[p].egress.valid := true;
    port[p].egress.stale := false;
    port[p].egress.cell := port[p].walker.current;
    port[p].egress.replicas := port[p].walker.desc.replicas;
    port[p].egress.resv := port[p].walker.index < port[p].walker.desc.resv;
    if port[p].walker.index + 1 < port[p].walker.desc.len then
      assert !isundefined(link[port[p].walker.current]) "walker finds no next cell";
      port[p].walker.current := link[port[p].walker.current];
      port[p].walker.index := port[p].walker.index + 1;
    else
      port[p].walking := false;
      undefine port[p].walker;
    end;
  end;

  rule "egress side returns an address"
    !Busy() & port[p].egress.valid & !port[p].egress.stale & !Counted(port[p].egress.replicas, true)
  ==>
  begin
    Release(port[p].egress.cell, port[p].egress.replicas, port[p].egress.resv, true);
    ClearEntry(p);
  end;

  -- Any multicast address on either lane, one release per lane and cycle
  ruleset l: lane_t do
    rule "egress side returns a multicast address"
      port[p].egress.valid & !port[p].egress.stale & Counted(port[p].egress.replicas, true)
      & !rel_in[l].valid
    ==>
    begin
      Hold(rel_in[l], port[p].egress.cell, port[p].egress.replicas, port[p].egress.resv, true);
      ClearEntry(p);
    end;
  end;

  -- Returned on the release port before init_done, where it is ignored, or discarded
  rule "egress side drops a pre-reset entry"
    !Busy() & port[p].egress.valid & port[p].egress.stale
  ==>
  begin
    ClearEntry(p);
  end;

  rule "maintenance takes a descriptor of a port that is down"
    !Busy() & !port[p].up & port[p].fifo_count > 0 & maint.state = MAINT_IDLE
  ==>
  begin
    maint.state := MAINT_BUSY;
    maint.job.desc := port[p].fifo[0];
    maint.job.current := port[p].fifo[0].head;
    maint.job.index := 0;
    maint.charged := true;
    for i: 0..FIFO_DEPTH-1 do
      if i + 1 < port[p].fifo_count then
        port[p].fifo[i] := port[p].fifo[i + 1];
      end;
    end;
    port[p].fifo_count := port[p].fifo_count - 1;
    undefine port[p].fifo[port[p].fifo_count];
  end;

  -- The walker hands over its place in the packet, not just the next cell
  rule "maintenance takes the rest of a half-sent packet"
    !Busy() & !port[p].up & port[p].walking & maint.state = MAINT_IDLE
  ==>
  begin
    maint.state := MAINT_BUSY;
    maint.job := port[p].walker;
    maint.charged := true;
    port[p].walking := false;
    undefine port[p].walker;
  end;
end;

-- Maintenance walker

rule "maintenance takes a partial chain"
  !Busy() & chain.valid & maint.state = MAINT_IDLE
==>
begin
  maint.state := MAINT_BUSY;
  maint.job.desc.head := chain.head;
  maint.job.desc.len := chain.cells;
  maint.job.desc.replicas := 1;
  maint.job.desc.resv := 0;
  maint.job.current := chain.head;
  maint.job.index := 0;
  maint.charged := false;
  undefine chain;
  chain.valid := false;
end;

-- The link is read before the cell is freed
rule "maintenance frees a cell"
  maint.state = MAINT_BUSY & !walk_in.valid
==>
var c: cell_t;
var replicas: replicas_t;
var resv: boolean;
var charge: boolean;
begin
  c := maint.job.current;
  replicas := maint.job.desc.replicas;
  resv := maint.job.index < maint.job.desc.resv;
  charge := maint.charged;
  if maint.job.index + 1 < maint.job.desc.len then
    assert !isundefined(link[c]) "maintenance walker finds no next cell";
    maint.job.current := link[c];
    maint.job.index := maint.job.index + 1;
  else
    undefine maint;
    maint.state := MAINT_IDLE;
  end;
  if Counted(replicas, charge) then
    Hold(walk_in, c, replicas, resv, charge);
  else
    Release(c, replicas, resv, charge);
  end;
end;

-- One clock edge of the release-count pipeline: update stage in lane order,
-- then the reads of the new inputs, then the RAM writes.
rule "release counts clock"
  Busy()
==>
var next_wr: array [lane_t] of write_t;
var next_upd: array [lane_t] of rel_t;
var next_read: array [lane_t] of array [lane_t] of part_t;
var old: array [lane_t] of part_t;
var c: cell_t;
var complete: boolean;
begin
  undefine next_wr;
  undefine next_upd;
  undefine next_read;

  -- Update stage, lane 0 first
  for r: lane_t do
    next_wr[r].valid := false;
    if upd[r].valid then
      c := upd[r].cell;
      for w: lane_t do
        if w < r & upd[w].valid & upd[w].cell = c then
          old[w] := next_wr[w].value;
        elsif wr[w].valid & wr[w].cell = c then
          old[w] := wr[w].value;
        elsif last[w].valid & last[w].cell = c then
          old[w] := last[w].value;
        else
          assert !isundefined(upd_read[r][w]) "count read collided with its write and was not forwarded";
          old[w] := upd_read[r][w];
        end;
      end;
      complete := (old[0] + old[1]) % PART_MOD = (upd[r].replicas - 1) % PART_MOD;
      next_wr[r].valid := true;
      next_wr[r].cell := c;
      if complete then
        next_wr[r].value := (PART_MOD - old[1 - r]) % PART_MOD;
      else
        next_wr[r].value := (old[r] + 1) % PART_MOD;
      end;
      Release(c, upd[r].replicas, upd[r].resv, upd[r].charge);
      assert PoolFree(c) = complete "release count frees a cell at the wrong release";
    end;
  end;

  -- Read stage. The walker takes count lane 0 when egress lane 0 leaves it free.
  for r: lane_t do
    next_upd[r].valid := false;
    if rel_in[r].valid then
      next_upd[r] := rel_in[r];
    elsif r = 0 & walk_in.valid then
      next_upd[r] := walk_in;
      undefine walk_in;
      walk_in.valid := false;
    end;
    if next_upd[r].valid then
      for w: lane_t do
        if !(wr[w].valid & wr[w].cell = next_upd[r].cell) then
          next_read[r][w] := part[w][next_upd[r].cell];
        end;
      end;
    end;
  end;

  -- Write stage
  for w: lane_t do
    if wr[w].valid then
      part[w][wr[w].cell] := wr[w].value;
    end;
  end;

  last := wr;
  wr := next_wr;
  upd := next_upd;
  upd_read := next_read;
  undefine rel_in;
  for l: lane_t do
    rel_in[l].valid := false;
    if !wr[l].valid then
      undefine wr[l];
      wr[l].valid := false;
    end;
    if !last[l].valid then
      undefine last[l];
      last[l].valid := false;
    end;
  end;
end;

-- Properties

invariant "every cell is in exactly one place"
  forall c: cell_t do
    (PoolFree(c) -> (owners[c] = 0 & Refs(c) = 0 & released[c] = 0))
    & (!PoolFree(c) -> (owners[c] > 0 & Refs(c) + released[c] = owners[c]))
    & (released[c] > 0 -> owners[c] > 1)
    & !(listed[c] & fresh[c])
  end;

-- Releases still in the update stage are not yet taken
invariant "partial counts add up to the releases taken"
  forall c: cell_t do
    (Part(0, c) + Part(1, c)) % PART_MOD = released[c] % PART_MOD
  end;

invariant "every chain is linked"
  ChainsLinked();

invariant "queue counts equal their contents"
  forall p: port_t do
    queue_cells[p] = ExpectedQueueCells(p)
  end;

invariant "group counts equal the charged cells"
  group_resv = ExpectedGroup(true) & group_other = ExpectedGroup(false);

liveness "every cell can return to the free list"
  forall c: cell_t do
    PoolFree(c)
  end;
