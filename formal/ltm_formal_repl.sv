// Proof harness of the multicast replicator and the replica id list of the one-lane
// build, with admission and the dequeue engine played by the harness
module ltm_formal_repl
  import ltm_pkg::*;
#(
    localparam int unsigned COUNT_INPUT_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,

    // Symbolic packet and cell, the packet picked at its append
    input logic  watch_take,
    input cell_t watch_cell,

    // Admission: appends and cell-link writes
    input logic                   link_valid,
    input cell_t                  link_cell,
    input cell_t                  link_next,
    input logic                   app_valid,
    input queue_t                 app_queue,
    input node_t                  app_node,
    input desc_t                  app_desc,
    input logic   [NUM_PORTS-1:0] app_mask,
    input logic   [NUM_PORTS-1:0] app_marks,

    // Admission: replica id reservations
    input logic                     reserve_valid,
    input logic [COUNT_INPUT_W-1:0] reserve_count,
    input logic                     cancel_valid,
    input logic [COUNT_INPUT_W-1:0] cancel_count,

    // Dequeue engine: ids of popped replicas
    input logic     return_valid,
    input replica_t return_id
);

  localparam int unsigned TALLY_W = $clog2(NUM_REPLICAS + 1) + 2;

  typedef logic [TALLY_W-1:0] tally_t;

  // One reset cycle at the start
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  ltm_link_if adm_link ();
  ltm_link_if link ();
  ltm_replica_if replica ();
  ltm_replica_take_if take[1] ();
  ltm_id_return_if ret[1] ();
  ltm_port_if port ();

  ltm_replica_ids u_ids (
      .clk    (clk),
      .rst_n  (rst_n),
      .replica(replica.repl),
      .take   (take),
      .ret    (ret)
  );

  ltm_mc_replicator u_repl (
      .clk     (clk),
      .rst_n   (rst_n),
      .adm_link(adm_link.dst),
      .link    (link.src),
      .take    (take[0].repl),
      .port    (port.repl)
  );

  assign adm_link.link_valid = link_valid;
  assign adm_link.link_cell = link_cell;
  assign adm_link.link_next = link_next;
  assign adm_link.app_valid = app_valid;
  assign adm_link.app_queue = app_queue;
  assign adm_link.app_node = app_node;
  assign adm_link.app_desc = app_desc;
  assign adm_link.app_mask = app_mask;
  assign adm_link.app_marks = app_marks;
  assign replica.reserve_valid = reserve_valid;
  assign replica.reserve_count = reserve_count;
  assign replica.cancel_valid = cancel_valid;
  assign replica.cancel_count = cancel_count;
  assign ret[0].valid = return_valid;
  assign ret[0].id = return_id;

  // Appends in and out
  logic     in_unicast;
  logic     in_mcast;
  tally_t   in_replicas;
  tally_t   in_spent;
  logic     out_replica;
  replica_t out_id;
  port_t    out_port;

  assign in_unicast = app_valid && app_mask == '0;
  assign in_mcast = app_valid && app_mask != '0;
  assign in_replicas = tally_t'($countones(app_mask));
  assign in_spent = in_mcast ? in_replicas : '0;
  assign out_replica = link.app_valid && !in_unicast;
  assign out_id = link.app_node[REPLICA_W-1:0];
  assign out_port = port_of_queue(link.app_queue);

  // Ids on loan, reserved ids not yet appended, and replicas owed to packets that
  // admission has handed over
  logic   [NUM_REPLICAS-1:0] id_out;
  tally_t                    out_count;
  tally_t                    reserved;
  tally_t                    owed;
  tally_t                    unspent;

  assign unspent = reserved - owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_out    <= '0;
      out_count <= '0;
      reserved  <= '0;
      owed      <= '0;
    end else begin
      for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
        if (out_replica && out_id == REPLICA_W'(id)) begin
          id_out[id] <= 1'b1;
        end else if (return_valid && return_id == REPLICA_W'(id)) begin
          id_out[id] <= 1'b0;
        end
      end
      out_count <= out_count + tally_t'(out_replica) - tally_t'(return_valid);
      reserved <= reserved + (reserve_valid ? tally_t'(reserve_count) : '0)
          - (cancel_valid ? tally_t'(cancel_count) : '0) - tally_t'(out_replica);
      owed <= owed + in_spent - tally_t'(out_replica);
    end
  end

  // Interface rules of admission: a reservation of two to eight ids within the ones
  // offered, a multicast append of at least two replicas on ids reserved in an earlier
  // cycle, its descriptor as admission forms it, and cancels of reserved ids only
  always_comb begin
    if (!rst_n) begin
      assume (!app_valid && !reserve_valid && !cancel_valid && !return_valid);
    end else begin
      if (reserve_valid) begin
        assume (reserve_count >= COUNT_INPUT_W'(2) && reserve_count <= COUNT_INPUT_W'(NUM_PORTS));
        assume (reserve_count <= replica.available);
      end
      if (in_mcast) begin
        assume (in_replicas >= tally_t'(2) && in_replicas <= unspent);
        assume ((app_marks & ~app_mask) == '0);
        assume (app_desc.mcast && !app_desc.ce && app_desc.resv_cells == '0);
        assume (tally_t'(app_desc.rcount_m1) == in_replicas - 1'b1);
      end
      if (in_unicast) begin
        assume (!app_desc.mcast);
      end
      if (cancel_valid) begin
        assume (tally_t'(cancel_count) + in_spent <= unspent);
      end
    end
  end

  // Interface rule of the dequeue engine: one return a cycle, of an id on loan since
  // an earlier cycle, at any time after its append (a pick, or a flush of its queue)
  always_comb begin
    if (rst_n && return_valid) begin
      assume (id_out[return_id]);
    end
  end

  // The watched packet: the replicas owed ahead of it, its ports still to come, and
  // what each replica must carry
  logic                   watch_armed;
  logic                   watch_push;
  logic                   watch_live;
  tally_t                 watch_ahead;
  logic   [NUM_PORTS-1:0] watch_mask;
  logic   [NUM_PORTS-1:0] watch_left;
  logic   [NUM_PORTS-1:0] watch_marks;
  logic   [  CLASS_W-1:0] watch_class;
  desc_t                  watch_desc;
  logic                   watch_turn;
  port_t                  expect_port;
  desc_t                  expect_desc;

  assign watch_push = in_mcast && watch_take && !watch_armed;
  assign watch_turn = watch_live && watch_ahead == '0;

  always_comb begin
    expect_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (watch_left[p]) begin
        expect_port = port_t'(p);
      end
    end
    expect_desc    = watch_desc;
    expect_desc.ce = watch_marks[expect_port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      watch_live  <= 1'b0;
      watch_left  <= '0;
      watch_ahead <= '0;
    end else if (watch_push) begin
      watch_armed <= 1'b1;
      watch_live  <= 1'b1;
      watch_left  <= app_mask;
      watch_ahead <= owed - tally_t'(out_replica);
    end else if (out_replica && watch_live) begin
      if (watch_ahead != '0) begin
        watch_ahead <= watch_ahead - 1'b1;
      end else begin
        watch_left <= watch_left & ~(NUM_PORTS'(1) << out_port);
        watch_live <= (watch_left & ~(NUM_PORTS'(1) << out_port)) != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_push) begin
      watch_mask  <= app_mask;
      watch_marks <= app_marks;
      watch_class <= app_queue[CLASS_W-1:0];
      watch_desc  <= app_desc;
    end
  end

  // The watched cell: owned by one multicast packet from its append until its last
  // replica is released, as the cell pool's release count would see it
  cell_t                    cell_held;
  logic                     cell_owned;
  logic  [      RCOUNT_W:0] cell_replicas;
  logic  [      RCOUNT_W:0] cell_appended;
  logic  [      RCOUNT_W:0] cell_released;
  logic  [NUM_REPLICAS-1:0] cell_ids;
  logic                     cell_push;
  logic                     cell_append;
  logic                     cell_release;
  logic                     cell_freed;

  assign cell_push = in_mcast && app_desc.head == watch_cell;
  assign cell_append = out_replica && link.app_desc.head == watch_cell;
  assign cell_release = return_valid && cell_ids[return_id];
  assign cell_freed = cell_release && cell_released + 1'b1 == cell_replicas;

  always_ff @(posedge clk) begin
    cell_held <= watch_cell;
  end

  // Interface rules of the cell pool: the watched cell is fixed, and heads a new packet
  // only once its last replica has been released
  always_comb begin
    if (rst_n) begin
      assume (watch_cell == cell_held);
      if (cell_push) begin
        assume (!cell_owned);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_owned    <= 1'b0;
      cell_replicas <= '0;
      cell_appended <= '0;
      cell_released <= '0;
      cell_ids      <= '0;
    end else begin
      if (cell_push) begin
        cell_owned    <= 1'b1;
        cell_replicas <= (RCOUNT_W + 1)'(in_replicas);
        cell_appended <= '0;
        cell_released <= '0;
      end else begin
        if (cell_append) begin
          cell_appended <= cell_appended + 1'b1;
        end
        if (cell_freed) begin
          cell_owned <= 1'b0;
        end else if (cell_release) begin
          cell_released <= cell_released + 1'b1;
        end
      end
      for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
        if (cell_append && out_id == REPLICA_W'(id)) begin
          cell_ids[id] <= 1'b1;
        end else if (return_valid && return_id == REPLICA_W'(id)) begin
          cell_ids[id] <= 1'b0;
        end
      end
    end
  end

  // Side FIFO in packet order, read from the replicator: the stage, the RAM read in
  // flight, then the RAM from its read address. The lemmas below tie it to the harness
  // counts, so that induction starts only from states that reset can reach.
  localparam int unsigned SIDE_DEPTH = NUM_REPLICAS / 2;
  localparam int unsigned SIDE_ADDR_W = $clog2(SIDE_DEPTH);
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned PLACES = STAGE_DEPTH + SIDE_DEPTH;

  typedef logic [SIDE_ADDR_W-1:0] side_addr_t;

  side_fields_t                 place_word  [PLACES];
  logic         [NUM_PORTS-1:0] place_marks [PLACES];
  logic         [NUM_PORTS-1:0] place_left  [PLACES];
  logic         [   PLACES-1:0] place_valid;
  tally_t                       side_count;
  tally_t                       side_owed;
  tally_t                       owed_before [PLACES];
  logic         [   PLACES-1:0] place_cell;
  tally_t                       cell_places;
  tally_t                       cell_left;

  assign side_count = tally_t'(u_repl.stage_count) + tally_t'(u_repl.read_pending)
      + tally_t'(u_repl.ram_count);

  always_comb begin
    side_owed   = '0;
    cell_places = '0;
    cell_left   = '0;
    for (int unsigned place = 0; place < PLACES; place++) begin
      side_addr_t address;
      address = u_repl.read_addr + side_addr_t'(place - u_repl.stage_count - u_repl.read_pending);
      if (place < u_repl.stage_count) begin
        place_word[place]  = u_repl.stage[place].fields;
        place_marks[place] = u_repl.stage[place].marks;
      end else if (u_repl.read_pending && place == u_repl.stage_count) begin
        place_word[place]  = u_repl.read_entry.fields;
        place_marks[place] = u_repl.read_entry.marks;
      end else begin
        place_word[place]  = u_repl.u_side_ram.g_flops.mem[address];
        place_marks[place] = u_repl.u_mark_ram.g_flops.mem[address];
      end
      place_valid[place] = tally_t'(place) < side_count;
      place_left[place] = place == 0 ? place_word[place].mask & ~u_repl.head_done
          : place_word[place].mask;
      owed_before[place] = side_owed;
      place_cell[place] = place_valid[place] && place_word[place].head == watch_cell;
      if (place_valid[place]) begin
        side_owed = side_owed + tally_t'($countones(place_left[place]));
      end
      if (place_cell[place]) begin
        cell_places = cell_places + 1'b1;
        cell_left   = cell_left + tally_t'($countones(place_left[place]));
      end
    end
  end

  // Place of the watched packet, counted down as the packets ahead of it leave
  tally_t watch_place;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_place <= '0;
    end else if (watch_push) begin
      watch_place <= side_count - tally_t'(u_repl.side_pop);
    end else if (u_repl.side_pop && watch_place != '0) begin
      watch_place <= watch_place - 1'b1;
    end
  end

  // The free list of ids: eight entries never fill its prefetch FIFO, so the spill
  // buffer and the RAM stay empty, and each id is in exactly one place
  localparam int unsigned PREFETCH_DEPTH = 16;
  localparam int unsigned PACK = 4;

  logic [NUM_REPLICAS-1:0] id_once;

  always_comb begin
    for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
      tally_t places;
      places = tally_t'(id_out[id]);
      if (id / PACK >= u_ids.g_list[0].u_list.fresh_word) begin
        places = places + 1'b1;
      end
      if (u_ids.g_list[0].u_list.refill_valid && u_ids.g_list[0].u_list.refill_word == id / PACK) begin
        places = places + 1'b1;
      end
      for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
        logic [3:0] offset;
        offset = 4'(slot) - u_ids.g_list[0].u_list.prefetch_head;
        if (5'(offset) < u_ids.g_list[0].u_list.prefetch_level
            && u_ids.g_list[0].u_list.prefetch[slot] == REPLICA_W'(id)) begin
          places = places + 1'b1;
        end
      end
      id_once[id] = places == tally_t'(1);
    end
  end


  always_comb begin
    if (rst_n) begin
      l_ids_open :
      assert (tally_t'(u_ids.id_open) + out_count + reserved == tally_t'(NUM_REPLICAS));
      l_ranges :
      assert (reserved <= tally_t'(NUM_REPLICAS) && out_count <= tally_t'(NUM_REPLICAS)
          && u_ids.id_open <= NUM_REPLICAS);
      l_owed : assert (owed <= reserved && $countones(id_out) == out_count);
      a_available :
      assert (tally_t'(replica.available) == ((tally_t'(NUM_REPLICAS) - out_count
          - reserved > tally_t'(NUM_PORTS)) ? tally_t'(NUM_PORTS) :
          tally_t'(NUM_REPLICAS) - out_count - reserved));
    end
  end

  always_comb begin
    if (rst_n) begin
      l_list_empty :
      assert (u_ids.g_list[0].u_list.spill_level == '0 && u_ids.g_list[0].u_list.ram_words == '0);
      l_list_refill :
      assert (!u_ids.g_list[0].u_list.refill_valid || (u_ids.g_list[0].u_list.refill_fresh
          && u_ids.g_list[0].u_list.refill_word == u_ids.g_list[0].u_list.fresh_word - 1'b1));
      l_list_level :
      assert (u_ids.g_list[0].u_list.prefetch_level <= NUM_REPLICAS
          && 4'(u_ids.g_list[0].u_list.prefetch_tail - u_ids.g_list[0].u_list.prefetch_head)
          == 4'(u_ids.g_list[0].u_list.prefetch_level) && u_ids.g_list[0].u_list.fresh_word <= 2);
      l_list_once : assert (id_once == '1);
    end
  end

  always_comb begin
    if (rst_n) begin
      l_side_count :
      assert (side_count <= tally_t'(SIDE_DEPTH)
          && u_repl.stage_count + u_repl.read_pending <= STAGE_DEPTH);
      l_side_addr : assert (u_repl.write_addr == u_repl.read_addr + side_addr_t'(u_repl.ram_count));
      l_side_head :
      assert (u_repl.stage_count != '0 || (!u_repl.read_pending
          && u_repl.ram_count == '0 && u_repl.head_done == '0));
      l_side_fill :
      assert (u_repl.ram_count == '0 || u_repl.stage_count + u_repl.read_pending >= 2);
      l_side_owed : assert (side_owed == owed);
      if (u_repl.stage_count != '0) begin
        l_head_done :
        assert ((u_repl.head_done & ~place_word[0].mask) == '0 && place_left[0] != '0);
      end
    end
  end

`ifdef PROVE_ORDER
  always_comb begin
    if (rst_n && watch_live) begin
      l_watch_place : assert (watch_place < side_count && watch_ahead == owed_before[watch_place]);
      l_watch_word :
      assert (place_word[watch_place] == side_fields_t
'{
          tc: watch_class,
          mask: watch_mask,
          head: watch_desc.head,
          len: watch_desc.len,
          src_port: watch_desc.src_port,
          pri: watch_desc.pri,
          timestamp: watch_desc.timestamp
      }
      && place_marks[watch_place] == watch_marks);
      l_watch_left : assert (watch_left == place_left[watch_place]);
      l_watch_desc :
      assert (watch_desc.mcast && !watch_desc.ce && watch_desc.resv_cells == '0
            && tally_t'(watch_desc.rcount_m1) + 1'b1 == tally_t'($countones(
          watch_mask
      )));
    end
  end
`endif

`ifdef PROVE_RELEASE
  always_comb begin
    if (rst_n) begin
      l_cell_ids : assert ((cell_ids & ~id_out) == '0);
      if (cell_owned) begin
        l_cell_places :
        assert (cell_places <= 1 && tally_t'(cell_appended) + cell_left == tally_t'(cell_replicas));
        l_cell_tally :
        assert (cell_released <= cell_appended && tally_t'(cell_appended)
            - tally_t'(cell_released) == tally_t'($countones(
            cell_ids
        )));
      end else begin
        l_cell_free : assert (cell_places == '0 && cell_ids == '0);
      end
    end
  end
`endif

  for (genvar place = 0; place < PLACES; place++) begin : g_place
    always_comb begin
      if (rst_n && place_valid[place]) begin
        l_place_mask :
        assert ($countones(
            place_word[place].mask
        ) >= 2 && (place_marks[place] & ~place_word[place].mask) == '0);
      end
`ifdef PROVE_RELEASE
      if (rst_n && cell_owned && place_cell[place]) begin
        l_cell_mask :
        assert (tally_t'($countones(place_word[place].mask)) == tally_t'(cell_replicas));
      end
`endif
    end
  end

`ifdef PROVE_IDS
  // Every id appended is free until its return, and every id comes back to the list
  // to be offered again
  always_comb begin
    if (rst_n) begin
      if (out_replica) begin
        a_id_node :
        assert (link.app_node >= node_t'(REPLICA_BASE) && link.app_node < node_t'(NUM_NODES));
        a_id_fresh : assert (!id_out[out_id]);
      end
      a_id_count : assert (tally_t'(u_ids.id_free_count) + out_count == tally_t'(NUM_REPLICAS));
    end
  end
`endif

`ifdef PROVE_ORDER
  // Unicast appends pass in their cycle. A replica is appended only when one is owed,
  // and in every cycle that has one owed, an id and no unicast append. The watched
  // packet's replicas come after every replica owed ahead of it, one per port of its
  // mask and lowest port first, which keeps each queue in append order.
  always_comb begin
    if (rst_n) begin
      a_link_through :
      assert (link.link_valid == link_valid
          && (!link_valid || (link.link_cell == link_cell && link.link_next == link_next)));
      if (in_unicast) begin
        a_unicast_through :
        assert (link.app_valid && link.app_queue == app_queue
            && link.app_node == app_node && link.app_desc == app_desc);
      end
      a_out_single : assert (link.app_mask == '0 && link.app_marks == '0);
      if (out_replica) begin
        a_replica_owed : assert (owed != '0);
      end
      if (owed != '0 && !in_unicast && u_repl.id_valid) begin
        a_replica_sent : assert (out_replica);
      end
      if (out_replica && watch_turn) begin
        a_watch_queue : assert (link.app_queue == {expect_port, watch_class});
        a_watch_desc : assert (link.app_desc == expect_desc);
      end
      if (watch_live) begin
        a_watch_ahead : assert (watch_ahead <= owed);
        a_watch_left : assert ((watch_left & ~watch_mask) == '0);
      end
    end
  end
`endif

`ifdef PROVE_RELEASE
  // Each replica of the watched cell carries its packet's replica count, exactly that
  // many are appended, and the count of releases reaches it once, whatever the order
  // of appends and returns
  always_comb begin
    if (rst_n) begin
      if (cell_append) begin
        a_cell_owned : assert (cell_owned);
        a_cell_count : assert ((RCOUNT_W + 1)'(link.app_desc.rcount_m1) + 1'b1 == cell_replicas);
        a_cell_extra : assert (cell_appended < cell_replicas);
      end
      if (cell_release) begin
        a_cell_release : assert (cell_owned && cell_released < cell_appended);
      end
      if (cell_owned && owed == '0) begin
        a_cell_all : assert (cell_appended == cell_replicas);
      end
    end
  end
`endif

`ifdef COVER
  // The watched packet appended in full after waiting behind another, the watched cell
  // freed after a replica came back while others were still to come, a full side FIFO,
  // and a read of the last RAM entry
  logic watch_waited;
  logic early_return;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_waited <= 1'b0;
    end else if (watch_push) begin
      watch_waited <= owed - tally_t'(out_replica) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cell_push) begin
      early_return <= 1'b0;
    end else if (cell_release && cell_appended < cell_replicas) begin
      early_return <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_watch_done :
      cover (watch_armed && !watch_live && watch_waited && $countones(watch_mask) >= 3);
      c_cell_freed : cover (cell_freed && early_return);
      c_side_full : cover (side_count == tally_t'(SIDE_DEPTH));
      c_ram_last : cover (u_repl.ram_read && u_repl.read_addr == side_addr_t'(SIDE_DEPTH - 1));
    end
  end
`endif

endmodule
