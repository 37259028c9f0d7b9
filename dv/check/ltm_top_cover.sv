// Cover points of the test plan seen from the top: ports, unit interfaces and a few
// unit signals that the checkers also watch

// Mode bins of each build, named after its own modes
`ifdef LTM_TWO_LANE
`define LTM_MODE_BINS bins m4x100g = {MODE_4X100G}; bins m8x50g = {MODE_8X50G};
`else
`define LTM_MODE_BINS \
      bins m2x100g = {MODE_2X100G}; bins m4x50g = {MODE_4X50G}; bins m8x25g = {MODE_8X25G};
`endif

module ltm_top_cover
  import ltm_pkg::*;
#(
    localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_NODES + 1),
    localparam int unsigned SIDE_COUNT_W  = $clog2(NUM_REPLICAS / 2 + 1),
    localparam int unsigned LOCAL_W       = $clog2(HALF_QUEUES),
    localparam int unsigned TIER_W        = $bits(tier_e),
    localparam int unsigned AVAILABLE_W   = $clog2(LANES * NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Top ports
    input logic  [                LANES-1:0]            alloc_valid,
    input logic  [                LANES-1:0]            alloc_ready,
    input logic  [                LANES-1:0]            enq_valid,
    input logic  [                LANES-1:0]            enq_ready,
    input logic  [            NUM_PORTS-1:0]            egr_valid,
    input logic  [               HALVES-1:0]            egr_eop,
    input logic  [               HALVES-1:0][LEN_W-1:0] egr_len,
    input logic  [            NUM_PORTS-1:0]            egr_credit,
    // Releases of both lanes meet on one cell in the two-lane build only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic  [                LANES-1:0]            rel_valid,
    input cell_t [                LANES-1:0]            rel_cell,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [   NUM_PORTS*NUM_PRIS-1:0]            pfc_xoff,
    input logic  [            NUM_PORTS-1:0]            pfc_send,
    input logic  [NUM_PORTS*NUM_CLASSES-1:0]            rx_pause,
    input logic                                         pready,
    input logic                                         pslverr,
    input logic                                         irq,
    input logic                                         init_done,

    // Pops, appends and queue state of each half
    input logic   [              HALVES-1:0] pop_valid,
    input queue_t [              HALVES-1:0] pop_queue,
    input logic   [       HALVES*TIER_W-1:0] pop_tier,
    input logic   [              HALVES-1:0] done_valid,
    input queue_t [              HALVES-1:0] done_queue,
    input logic   [              HALVES-1:0] done_mcast,
    input logic   [       HALVES*TIER_W-1:0] done_tier,
    input logic   [        HALVES*LANES-1:0] app_valid,
    input logic   [HALVES*LANES*QUEUE_W-1:0] app_queue,
    input logic   [          NUM_QUEUES-1:0] empty,

    // Configuration and status, merged over the halves
    input breakout_e                    mode,
    input logic      [  NUM_QUEUES-1:0] flush_done,
    input logic                         flush_valid,
    input queue_t                       flush_queue,
    input logic                         pool_empty,
    input logic      [LANE_COUNT_W-1:0] rel_early,
    input logic      [   NUM_PORTS-1:0] credit_over,
    input logic      [   NUM_PORTS-1:0] credit_early,
    input logic      [      HALVES-1:0] age_event,
    input logic                         thresh_commit,

    // Ports, and the slots and committed cells of each half
    input logic  [NUM_PORTS-1:0]                port_up,
    input logic  [NUM_PORTS-1:0]                repl_idle,
    input logic  [   HALVES-1:0]                slot_valid,
    input port_t [   HALVES-1:0]                slot_port,
    input logic  [   HALVES-1:0][NUM_PORTS-1:0] credit_ok,
    input logic  [   HALVES-1:0][          7:0] slot_committed,

    // Aging and the watchdog
    input logic [NUM_QUEUES-1:0] due,
    input logic [NUM_QUEUES-1:0] storm,
    input logic                  storm_event,

    // Group arrivals toward the PFC generator, per lane
    input logic [LANES-1:0] arr_valid,
    input occ_t [LANES-1:0] arr_shared,
    input occ_t [LANES-1:0] arr_headroom,
    input occ_t [LANES-1:0] arr_limit,
    input ids_t [LANES-1:0] arr_ids,
    input ids_t [LANES-1:0] arr_id_room,
    input ids_t [LANES-1:0] arr_id_headroom,

    // Per-queue counter events and admission events, per lane
    input logic [LANES-1:0]                dec_valid,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_kept,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_threshold,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_lossless,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_stream,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_down,
    input logic [LANES-1:0][NUM_PORTS-1:0] dec_storm,
    input logic [LANES-1:0]                fail_valid,
    input logic [LANES-1:0][ ADM_EV_W-1:0] adm_event,

    // Replicators, per lane
    input logic   [      LANES-1:0]                   adm_app_valid,
    input logic   [      LANES-1:0][   NUM_PORTS-1:0] adm_app_mask,
    input logic   [      LANES-1:0]                   link_app_valid,
    input queue_t [      LANES-1:0]                   link_app_queue,
    input logic   [AVAILABLE_W-1:0]                   available,
    input logic   [      LANES-1:0]                   side_empty,
    input logic   [      LANES-1:0]                   side_pop,
    input logic   [      LANES-1:0]                   side_bypass,
    input logic   [      LANES-1:0]                   ram_read,
    input logic   [      LANES-1:0]                   ram_write,
    input logic   [      LANES-1:0][SIDE_COUNT_W-1:0] ram_count,

    // Queue link managers and schedulers of each half, in local queue numbers
    input logic [QUEUE_COUNT_W-1:0]                  queue_count[HALVES][LANES][HALF_QUEUES],
    input logic [       HALVES-1:0][      LANES-1:0] fill_valid,
    input logic [      LOCAL_W-1:0]                  fill_queue [HALVES][LANES],
    input logic [       HALVES-1:0][HALF_QUEUES-1:0] has_packet,
    input logic [       HALVES-1:0][HALF_QUEUES-1:0] queue_open,
    input logic [       HALVES-1:0][ HALF_PORTS-1:0] port_open,

    // Admission counters and the cell pool's release ports
    input occ_t                 g_headroom         [NUM_GROUPS],
    input logic [    LANES-1:0] egress_lane_valid,
    input logic [    LANES-1:0] egress_lane_counted,
    input logic [REL_PORTS-1:0] free_valid,
    input logic [    LANES-1:0] egress_free_mcast,

    // Multicast hold, of the egress tags only their multicast bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [HALVES-1:0][TAG_W-1:0] egr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         mcast_hold,
    input logic [HALVES-1:0]            grant_maint
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned RUN_CYCLES = 1000;
  localparam int unsigned DEEP_FIFO = 256;
  localparam int unsigned XOFF_ROOM = 8;

  // Lint takes the members added to every covergroup for unused signals, and each sample
  // argument for one that hides itself.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_same_queue with function sample (int unsigned packets);
    cp_packets: coverpoint packets {
      bins one = {1}; bins two = {2}; bins three_or_more = {[3 : 32'hffff]};
    }
  endgroup

  covergroup cg_pick_tier with function sample (breakout_e value, tier_e tier);
    cp_mode: coverpoint value {
      `LTM_MODE_BINS
    }
    cp_pick: coverpoint tier {
      bins strict = {TIER_STRICT}; bins guaranteed = {TIER_GUAR}; bins dwrr = {TIER_DWRR};
    }
    cp_removal: coverpoint tier {bins flush_or_drain = {TIER_MAINT}; bins aged = {TIER_AGE};}
    x_mode_pick: cross cp_mode, cp_pick;
  endgroup

  covergroup cg_commit_limit with function sample (breakout_e value);
    cp_mode: coverpoint value {
      `LTM_MODE_BINS
    }
  endgroup

  covergroup cg_line_rate with function sample (breakout_e value, bit enqueue);
    cp_mode: coverpoint value {
      `LTM_MODE_BINS
    }
    cp_side: coverpoint enqueue {bins egress = {0}; bins enqueue = {1};}
    x_mode_side: cross cp_mode, cp_side;
  endgroup

  covergroup cg_pause with function sample (breakout_e value);
    cp_mode: coverpoint value {
      `LTM_MODE_BINS
    }
  endgroup

  covergroup cg_pfc_priority with function sample (int unsigned code);
    cp_code: coverpoint code {
      bins xoff[] = {[0 : 7]}; bins xon[] = {[8 : 15]}; bins refresh[] = {[16 : 23]};
    }
  endgroup

  covergroup cg_pfc_port with function sample (int unsigned port);
    cp_port: coverpoint port {bins xoff[] = {[0 : 7]};}
  endgroup

  covergroup cg_queue_event with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins admitted = {0};
      bins threshold = {1};
      bins lossless = {2};
      bins stream = {3};
      bins port_down = {4};
      bins storm = {5};
      bins failed = {6};
      bins aged = {7};
    }
  endgroup

  covergroup cg_adm_event with function sample (int unsigned event_bit);
    cp_event: coverpoint event_bit {
      bins admit = {EV_ADMIT};
      bins no_sop = {EV_NO_SOP};
      bins sop_inside = {EV_SOP_INSIDE};
      bins cell_count = {EV_CELL_COUNT};
      bins bad_len = {EV_BAD_LEN};
      bins empty_mask = {EV_EMPTY_MASK};
      bins port_down = {EV_PORT_DOWN};
      bins discard = {EV_DISCARD};
      bins mcast = {EV_MCAST};
      bins threshold = {EV_THRESHOLD};
      bins lossless = {EV_LOSSLESS};
      bins ecn_mark = {EV_ECN_MARK};
      bins ecn_drop = {EV_ECN_DROP};
      bins wd_drop = {EV_WD_DROP};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // The two-lane modes keep the limits of the one-lane sequences they run, 4 in 4x100G
  // and 3 in 8x50G
  function automatic int unsigned commit_limit(input breakout_e value);
    if (LANES > 1) return value == MODE_4X100G ? 4 : 3;
    case (value)
      MODE_2X100G: return 4;
      MODE_4X50G:  return 3;
      MODE_8X25G:  return 2;
      default:     return 2;
    endcase
  endfunction

  // Ports of a half, and the packets a half holds for a queue over its sub-queues
  function automatic logic [NUM_PORTS-1:0] half_ports(input half_t half);
    logic [NUM_PORTS-1:0] ports;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ports[p] = half_of_port(port_t'(p)) == half;
    end
    return ports;
  endfunction

  function automatic int unsigned held_packets(input half_t half, input queue_t queue_id);
    int unsigned packets;
    packets = 0;
    for (int unsigned l = 0; l < LANES; l++) begin
      packets += 32'(queue_count[half][l][queue_in_half(queue_id)]);
    end
    return packets;
  endfunction

  function automatic queue_t appended(input int unsigned half, input int unsigned lane);
    return queue_t'(app_queue[(half*LANES+lane)*QUEUE_W+:QUEUE_W]);
  endfunction

  // Per half: emitting, and the slot port's classes with a packet
  logic [HALVES-1:0]                  emitting;
  logic [HALVES-1:0][NUM_CLASSES-1:0] slot_has_packet;

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      emitting[h] = (egr_valid & half_ports(half_t'(h))) != '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        slot_has_packet[h][c] = has_packet[h][queue_in_half({slot_port[h], CLASS_W'(c)})];
      end
    end
  end

  // Queue link: an append and a pop of one queue in one cycle, by packets held. An empty
  // queue has no bin, because the scheduler counts an append before it picks the queue.
  cg_same_queue              u_same_queue = new();

  logic         [HALVES-1:0] pop_meets_append;
  logic                      pop_meets_refill;

  always_comb begin
    pop_meets_refill = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      pop_meets_append[h] = 1'b0;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (pop_valid[h] && app_valid[h*LANES+l] && appended(h, l) == pop_queue[h]) begin
          pop_meets_append[h] = 1'b1;
        end
        if (pop_valid[h] && fill_valid[h][l] && fill_queue[h][l] == LOCAL_W'(queue_in_half(
                pop_queue[h]
            ))) begin
          pop_meets_refill = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (rst_n && pop_meets_append[h]) begin
        u_same_queue.sample(held_packets(half_t'(h), pop_queue[h]));
      end
    end
  end

  c_pop_meets_refill :
  cover property (pop_meets_refill);

  // Scheduler tiers in each breakout mode, and the maintenance pops
  cg_pick_tier u_pick_tier = new();

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (rst_n && pop_valid[h]) u_pick_tier.sample(mode, tier_e'(pop_tier[h*TIER_W+:TIER_W]));
    end
  end

  // Committed-cell limit reached on a slot of its port, per mode
  cg_commit_limit u_commit_limit = new();

  always_ff @(posedge clk) begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (rst_n && slot_valid[h] && slot_has_packet[h] != '0 &&
          32'(slot_committed[h]) >= commit_limit(
              mode
          )) begin
        u_commit_limit.sample(mode);
      end
    end
  end

  // Shapers holding back a queue with a packet
  logic queue_shaped;
  logic port_shaped;

  always_comb begin
    queue_shaped = 1'b0;
    port_shaped  = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      for (int unsigned q = 0; q < HALF_QUEUES; q++) begin
        if (has_packet[h][q] && !queue_open[h][q]) queue_shaped = 1'b1;
        if (has_packet[h][q] && !port_open[h][q/NUM_CLASSES]) port_shaped = 1'b1;
      end
    end
  end

  c_queue_shaper_holds :
  cover property (queue_shaped);

  c_port_shaper_holds :
  cover property (port_shaped);

  // Line rate: a cell out of every half and a beat into every lane in every cycle for a
  // long run, per mode
  cg_line_rate u_line_rate = new();

  int unsigned egress_run;
  int unsigned enqueue_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_run  <= 0;
      enqueue_run <= 0;
    end else begin
      egress_run  <= (&emitting) ? egress_run + 1 : 0;
      enqueue_run <= (&(enq_valid & enq_ready)) ? enqueue_run + 1 : 0;
      if (egress_run == RUN_CYCLES) u_line_rate.sample(mode, 1'b0);
      if (enqueue_run == RUN_CYCLES) u_line_rate.sample(mode, 1'b1);
    end
  end

  logic jumbo_sent;
  logic credit_starved;

  always_comb begin
    jumbo_sent = 1'b0;
    credit_starved = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (emitting[h] && egr_eop[h] && egr_len[h] > LEN_W'(MAX_PKT_BYTES - CELL_BYTES)) begin
        jumbo_sent = 1'b1;
      end
      if (slot_valid[h] && !credit_ok[h][slot_port[h]] && slot_has_packet[h] != '0) begin
        credit_starved = 1'b1;
      end
    end
  end

  c_jumbo_sent :
  cover property (jumbo_sent);

  c_credit_starved :
  cover property (credit_starved);

  c_credit_meets_emission :
  cover property ((egr_credit & egr_valid) != '0);

  c_credit_over :
  cover property (credit_over != '0);

  // Aging. A pop request clears due at once, so a pick of an aged head shows as a pick
  // of a queue that was due in the cycle before.
  logic [NUM_QUEUES-1:0] due_last;

  always_ff @(posedge clk) begin
    due_last <= due;
  end

  logic pick_meets_aged_head;
  logic aged_replica;
  logic flush_meets_pick;
  logic flush_meets_append;
  logic replica_flushed;
  logic storm_drain;

  always_comb begin
    pick_meets_aged_head = 1'b0;
    aged_replica = 1'b0;
    flush_meets_pick = 1'b0;
    flush_meets_append = 1'b0;
    replica_flushed = 1'b0;
    storm_drain = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (pop_valid[h] && !maint_tier(
              tier_e'(pop_tier[h*TIER_W+:TIER_W])
          ) && due_last[pop_queue[h]]) begin
        pick_meets_aged_head = 1'b1;
      end
      if (done_valid[h] && tier_e'(done_tier[h*TIER_W+:TIER_W]) == TIER_AGE && done_mcast[h]) begin
        aged_replica = 1'b1;
      end
      if (flush_valid && pop_valid[h] && pop_queue[h] == flush_queue && !maint_tier(
              tier_e'(pop_tier[h*TIER_W+:TIER_W])
          )) begin
        flush_meets_pick = 1'b1;
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        if (app_valid[h*LANES+l] && !flush_done[appended(h, l)]) flush_meets_append = 1'b1;
      end
      if (done_valid[h] && tier_e'(done_tier[h*TIER_W+:TIER_W]) == TIER_MAINT && done_mcast[h] &&
          !flush_done[done_queue[h]] && port_up[port_of_queue(
              done_queue[h]
          )] && !storm[done_queue[h]]) begin
        replica_flushed = 1'b1;
      end
      if (done_valid[h] && tier_e'(done_tier[h*TIER_W+:TIER_W]) == TIER_MAINT && storm[done_queue[h]] &&
          flush_done[done_queue[h]] && port_up[port_of_queue(
              done_queue[h]
          )]) begin
        storm_drain = 1'b1;
      end
    end
  end

  c_pick_meets_aged_head :
  cover property (pick_meets_aged_head);

  c_aged_replica :
  cover property (aged_replica);

  c_aged_counted :
  cover property (age_event != '0);

  // Queue flush
  c_flush_meets_pick :
  cover property (flush_meets_pick);

  c_flush_meets_append :
  cover property (flush_meets_append);

  c_replica_flushed :
  cover property (replica_flushed);

  c_flush_completes :
  cover property ((flush_done & ~$past(flush_done)) != '0);

  // Port down
  logic [NUM_PORTS-1:0] mid_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_packet <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (egr_valid[p]) mid_packet[p] <= !egr_eop[half_of_port(port_t'(p))];
      end
    end
  end

  logic down_last_replica;

  always_comb begin
    down_last_replica = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (side_pop[l] && link_app_valid[l] && !port_up[port_of_queue(link_app_queue[l])]) begin
        down_last_replica = 1'b1;
      end
    end
  end

  c_down_mid_packet :
  cover property ((mid_packet & $past(port_up) & ~port_up) != '0);

  c_down_replica_waiting :
  cover property (($past(port_up) & ~port_up & ~repl_idle) != '0);

  c_down_last_replica :
  cover property (down_last_replica);

  // Pause raised on a class with packets queued, per mode
  cg_pause u_pause = new();

  logic [NUM_QUEUES-1:0] pause_last;

  always_ff @(posedge clk) begin
    pause_last <= rx_pause;
    if (rst_n && (rx_pause & ~pause_last & ~empty) != '0) u_pause.sample(mode);
  end

  // Cycles since the last group arrival and the last commit
  int unsigned since_arrival;
  int unsigned since_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_arrival <= 1000;
      since_commit  <= 1000;
    end else begin
      since_arrival <= (arr_valid != '0) ? 0 :
          (since_arrival < 1000 ? since_arrival + 1 : since_arrival);
      since_commit <= thresh_commit ? 0 : (since_commit < 1000 ? since_commit + 1 : since_commit);
    end
  end

  // PFC frames: XOFF, XON and refresh of each priority, XOFF on each port, and a frame
  // with an unchanged vector sent right after a commit of new quanta or refresh period
  cg_pfc_priority                u_pfc_priority = new();
  cg_pfc_port                    u_pfc_port = new();

  logic           [NUM_PRIS-1:0] sent                   [NUM_PORTS];
  logic                          commit_frame;

  always_comb begin
    commit_frame = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pfc_send[p] && pfc_xoff[p*NUM_PRIS+:NUM_PRIS] == sent[p] && sent[p] != '0 &&
          since_commit <= 1) begin
        commit_frame = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) sent[p] <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (pfc_send[p]) begin
          logic [NUM_PRIS-1:0] vector;
          vector = pfc_xoff[p*NUM_PRIS+:NUM_PRIS];
          sent[p] <= vector;
          if ((vector & ~sent[p]) != '0) u_pfc_port.sample(p);
          for (int unsigned i = 0; i < NUM_PRIS; i++) begin
            if (vector[i] && !sent[p][i]) u_pfc_priority.sample(i);
            if (!vector[i] && sent[p][i]) u_pfc_priority.sample(8 + i);
            if (vector == sent[p] && vector[i] && since_commit > 1) u_pfc_priority.sample(16 + i);
          end
        end
      end
    end
  end

  c_commit_frame :
  cover property (commit_frame);

  // XOFF of a group without an arrival, within 72 cycles of a commit
  c_xoff_after_commit :
  cover property ((pfc_xoff & ~$past(pfc_xoff)) != '0 && since_arrival > 8 && since_commit <= 72);

  // Arrivals that hold XOFF by headroom with shared below its limit, and by replica ids
  logic xoff_headroom_below_limit;
  logic xoff_id_room;
  logic xoff_id_headroom;

  always_comb begin
    xoff_headroom_below_limit = 1'b0;
    xoff_id_room = 1'b0;
    xoff_id_headroom = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (arr_valid[l] && arr_headroom[l] != '0 && arr_shared[l] < arr_limit[l]) begin
        xoff_headroom_below_limit = 1'b1;
      end
      if (arr_valid[l] && arr_ids[l] != '0 && arr_id_room[l] < IDS_W'(XOFF_ROOM) &&
          arr_headroom[l] == '0 && arr_shared[l] < arr_limit[l] && arr_id_headroom[l] == '0) begin
        xoff_id_room = 1'b1;
      end
      if (arr_valid[l] && arr_id_headroom[l] != '0) xoff_id_headroom = 1'b1;
    end
  end

  c_xoff_headroom_below_limit :
  cover property (xoff_headroom_below_limit);

  c_xoff_id_room :
  cover property (xoff_id_room);

  c_xoff_id_headroom :
  cover property (xoff_id_headroom);

  // Pause-storm watchdog
  c_storm_entry :
  cover property (storm_event);

  c_storm_restore :
  cover property (($past(storm) & ~storm) != '0);

  c_storm_drain :
  cover property (storm_drain);

  // Cell pointers
  logic             headroom_used;
  logic [LANES-1:0] alloc_waited;
  logic             three_frees;

  always_comb begin
    headroom_used = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (g_headroom[g] != '0) headroom_used = 1'b1;
    end
    three_frees = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (free_valid[l] && free_valid[LANES+l] && egress_free_mcast[l] && egress_lane_valid[l]
          && !egress_lane_counted[l]) begin
        three_frees = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_waited <= '0;
    end else begin
      alloc_waited <= alloc_valid & ~alloc_ready;
    end
  end

  c_headroom_at_exhaustion :
  cover property (pool_empty && headroom_used);

  c_alloc_held :
  cover property ((alloc_waited & alloc_valid) != '0);

  c_release_before_init :
  cover property (rel_early != '0);

  c_credit_before_init :
  cover property (credit_early != '0);

  c_three_frees :
  cover property (three_frees);

  // Resets in mid-traffic, so these two are never disabled by reset
  c_reset_in_traffic :
  cover property (@(posedge clk) disable iff (1'b0) init_done && egr_valid != '0 ##1 !rst_n);

  c_reset_fifo_deep :
  cover property (@(posedge clk) disable iff (1'b0) rst_n && ram_count != '0 ##1 !rst_n);

  // Replicator
  logic side_fifo_deep;
  logic side_ram_read_write;
  logic unicast_beside_replicas;

  always_comb begin
    side_fifo_deep = 1'b0;
    side_ram_read_write = 1'b0;
    unicast_beside_replicas = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (32'(ram_count[l]) >= DEEP_FIFO) side_fifo_deep = 1'b1;
      if (ram_read[l] && ram_write[l]) side_ram_read_write = 1'b1;
      if (adm_app_valid[l] && adm_app_mask[l] == '0 && !side_empty[l]) begin
        unicast_beside_replicas = 1'b1;
      end
    end
  end

  c_side_fifo_deep :
  cover property (side_fifo_deep);

  c_side_ram_read_write :
  cover property (side_ram_read_write);

  c_side_bypass :
  cover property (side_bypass != '0);

  c_unicast_beside_replicas :
  cover property (unicast_beside_replicas);

  c_replica_ids_out :
  cover property (available == '0);

  // Registers
  c_slave_error :
  cover property (pready && pslverr);

  c_irq_raised :
  cover property (irq && !$past(irq));

  // Drop causes in the per-queue counters and the admission events, each lane's
  cg_queue_event u_queue_event = new();
  cg_adm_event   u_adm_event = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (dec_valid[l] && dec_kept[l] != '0) u_queue_event.sample(0);
        if (dec_valid[l] && dec_threshold[l] != '0) u_queue_event.sample(1);
        if (dec_valid[l] && dec_lossless[l] != '0) u_queue_event.sample(2);
        if (dec_valid[l] && dec_stream[l] != '0) u_queue_event.sample(3);
        if (dec_valid[l] && dec_down[l] != '0) u_queue_event.sample(4);
        if (dec_valid[l] && dec_storm[l] != '0) u_queue_event.sample(5);
        if (fail_valid[l]) u_queue_event.sample(6);
      end
      if (age_event != '0) u_queue_event.sample(7);
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned e = 0; e < ADM_EV_W; e++) begin
          if (adm_event[l][e]) u_adm_event.sample(e);
        end
      end
    end
  end

  logic eight_queues_one_decision;

  always_comb begin
    eight_queues_one_decision = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (dec_valid[l] && dec_kept[l] == '1) eight_queues_one_decision = 1'b1;
    end
  end

  c_eight_queues_one_decision :
  cover property (eight_queues_one_decision);

  // Multicast hold
  logic [NUM_PORTS-1:0] mcast_mid_packet;
  logic [   HALVES-1:0] mcast_sent;

  always_comb begin
    for (int unsigned h = 0; h < HALVES; h++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      tag_t tag;
      /* verilator lint_on UNUSEDSIGNAL */
      tag = tag_t'(egr_tag[h]);
      mcast_sent[h] = tag.mcast;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcast_mid_packet <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (egr_valid[p]) begin
          mcast_mid_packet[p] <= mcast_sent[half_of_port(port_t'(p))] &&
              !egr_eop[half_of_port(port_t'(p))];
        end
      end
    end
  end

  logic hold_stops_mid_packet;
  logic unicast_in_hold;

  always_comb begin
    hold_stops_mid_packet = 1'b0;
    unicast_in_hold = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (mcast_hold && slot_valid[h] && credit_ok[h][slot_port[h]] && port_up[slot_port[h]] &&
          mcast_mid_packet[slot_port[h]] && !emitting[h]) begin
        hold_stops_mid_packet = 1'b1;
      end
      if (mcast_hold && emitting[h] && !mcast_sent[h]) unicast_in_hold = 1'b1;
    end
  end

  c_hold_rises :
  cover property (mcast_hold && !$past(mcast_hold));

  c_walker_taken_in_hold :
  cover property (mcast_hold && grant_maint != '0);

  // A slot with credit lost by a port in the middle of a multicast packet
  c_hold_stops_mid_packet :
  cover property (hold_stops_mid_packet);

  c_unicast_in_hold :
  cover property (unicast_in_hold);

  // Cases of the two-lane build: lanes and halves meeting in one cycle
  if (LANES > 1) begin : g_two_lane
    logic two_appends_one_queue;
    logic two_appends_meet_pop;
    logic merge_two_heads;

    always_comb begin
      two_appends_one_queue = 1'b0;
      two_appends_meet_pop = 1'b0;
      merge_two_heads = 1'b0;
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (app_valid[h*LANES] && app_valid[h*LANES+1] && appended(h, 0) == appended(h, 1)) begin
          two_appends_one_queue = 1'b1;
          if (pop_valid[h] && pop_queue[h] == appended(
                  h, 0
              ) && held_packets(
                  half_t'(h), pop_queue[h]
              ) == 1) begin
            two_appends_meet_pop = 1'b1;
          end
        end
        if (pop_valid[h] && queue_count[h][0][queue_in_half(
                pop_queue[h]
            )] != '0 && queue_count[h][1][queue_in_half(
                pop_queue[h]
            )] != '0) begin
          merge_two_heads = 1'b1;
        end
      end
    end

    c_two_appends_one_queue :
    cover property (two_appends_one_queue);

    c_two_appends_meet_pop :
    cover property (two_appends_meet_pop);

    c_merge_two_heads :
    cover property (merge_two_heads);

    c_both_halves_emit :
    cover property (&emitting);

    c_both_streams_taken :
    cover property (&(alloc_valid & alloc_ready));

    c_last_offer_on_lane_0 :
    cover property (init_done && alloc_valid[0] && !alloc_valid[1]);

    c_release_one_cell_both_lanes :
    cover property (&rel_valid && rel_cell[0] == rel_cell[1]);

    c_two_arrivals :
    cover property (&arr_valid);

    c_two_decisions_one_port :
    cover property (&dec_valid && (dec_kept[0] & dec_kept[1]) != '0);

    c_wrong_lane :
    cover property (adm_event[0][EV_WRONG_LANE] || adm_event[1][EV_WRONG_LANE]);
  end

endmodule

`undef LTM_MODE_BINS
