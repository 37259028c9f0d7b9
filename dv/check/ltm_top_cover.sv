// Cover points of the test plan seen from the top: ports, unit interfaces and a few
// unit signals that the checkers also watch
// Bound in the one-lane build only, so the two-lane build leaves the module unused
`ifdef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_top_cover
  import ltm_pkg::*;
#(
    localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_NODES + 1),
    localparam int unsigned SIDE_COUNT_W  = $clog2(NUM_REPLICAS / 2 + 1)
) (
    input logic clk,
    input logic rst_n,

    // Top ports
    input logic                            alloc_valid,
    input logic                            alloc_ready,
    input logic                            enq_valid,
    input logic                            enq_ready,
    input logic [           NUM_PORTS-1:0] egr_valid,
    input logic                            egr_eop,
    input logic [               LEN_W-1:0] egr_len,
    input logic [           NUM_PORTS-1:0] egr_credit,
    input logic [NUM_PORTS*NUM_PRIS-1:0]   pfc_xoff,
    input logic [           NUM_PORTS-1:0] pfc_send,
    input logic [NUM_PORTS*NUM_CLASSES-1:0] rx_pause,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq,
    input logic                            init_done,

    // Pops, appends and queue state
    input logic                    pop_valid,
    input queue_t                  pop_queue,
    input tier_e                   pop_tier,
    input logic                    done_valid,
    input queue_t                  done_queue,
    input logic                    done_mcast,
    input tier_e                   done_tier,
    input logic                    app_valid,
    input queue_t                  app_queue,
    input logic   [NUM_QUEUES-1:0] empty,

    // Configuration and status
    input breakout_e                  mode,
    input logic      [NUM_QUEUES-1:0] flush_done,
    input logic                       flush_valid,
    input queue_t                     flush_queue,
    input logic                       pool_empty,
    input logic                       rel_early,
    input logic      [ NUM_PORTS-1:0] credit_over,
    input logic      [ NUM_PORTS-1:0] credit_early,
    input logic                       age_event,
    input logic                       thresh_commit,

    // Ports, slots and committed cells
    input logic  [NUM_PORTS-1:0] port_up,
    input logic  [NUM_PORTS-1:0] repl_idle,
    input logic                  slot_valid,
    input port_t                 slot_port,
    input logic  [NUM_PORTS-1:0] credit_ok,
    input logic  [          7:0] committed [NUM_PORTS],

    // Aging and the watchdog
    input logic [NUM_QUEUES-1:0] due,
    input logic [NUM_QUEUES-1:0] storm,
    input logic                  storm_event,

    // Group arrivals toward the PFC generator
    input logic   arr_valid,
    input occ_t   arr_shared,
    input occ_t   arr_headroom,
    input occ_t   arr_limit,
    input ids_t   arr_ids,
    input ids_t   arr_id_room,
    input ids_t   arr_id_headroom,

    // Per-queue counter events
    input logic                 dec_valid,
    input logic [NUM_PORTS-1:0] dec_kept,
    input logic [NUM_PORTS-1:0] dec_threshold,
    input logic [NUM_PORTS-1:0] dec_lossless,
    input logic [NUM_PORTS-1:0] dec_stream,
    input logic [NUM_PORTS-1:0] dec_down,
    input logic [NUM_PORTS-1:0] dec_storm,
    input logic                 fail_valid,
    input logic [ ADM_EV_W-1:0] adm_event,

    // Replicator
    input logic                    adm_app_valid,
    input logic [   NUM_PORTS-1:0] adm_app_mask,
    input logic                    link_app_valid,
    input queue_t                  link_app_queue,
    input logic [             3:0] available,
    input logic                    side_empty,
    input logic                    side_pop,
    input logic                    side_bypass,
    input logic                    ram_read,
    input logic                    ram_write,
    input logic [SIDE_COUNT_W-1:0] ram_count,

    // Queue link manager, scheduler, admission counters and cell pool
    input logic   [QUEUE_COUNT_W-1:0] queue_count [NUM_QUEUES],
    input logic                       fill_valid,
    input queue_t                     fill_queue,
    input logic   [   NUM_QUEUES-1:0] has_packet,
    input logic   [   NUM_QUEUES-1:0] queue_open,
    input logic   [    NUM_PORTS-1:0] port_open,
    input occ_t                       g_headroom  [NUM_GROUPS],
    input logic                       egress_lane_valid,
    input logic                       egress_lane_counted,
    input logic   [              1:0] free_valid,
    input logic                       egress_free_mcast,

    // Multicast hold, of the egress tag only its multicast bit
    /* verilator lint_off UNUSEDSIGNAL */
    input tag_t egr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mcast_hold,
    input logic grant_maint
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
      bins one = {1};
      bins two = {2};
      bins three_or_more = {[3 : 32'hffff]};
    }
  endgroup

  covergroup cg_pick_tier with function sample (breakout_e value, tier_e tier);
    cp_mode: coverpoint value {
      bins m2x100g = {MODE_2X100G};
      bins m4x50g = {MODE_4X50G};
      bins m8x25g = {MODE_8X25G};
    }
    cp_pick: coverpoint tier {
      bins strict = {TIER_STRICT};
      bins guaranteed = {TIER_GUAR};
      bins dwrr = {TIER_DWRR};
    }
    cp_removal: coverpoint tier {
      bins flush_or_drain = {TIER_MAINT};
      bins aged = {TIER_AGE};
    }
    x_mode_pick: cross cp_mode, cp_pick;
  endgroup

  covergroup cg_commit_limit with function sample (breakout_e value);
    cp_mode: coverpoint value {
      bins m2x100g = {MODE_2X100G};
      bins m4x50g = {MODE_4X50G};
      bins m8x25g = {MODE_8X25G};
    }
  endgroup

  covergroup cg_line_rate with function sample (breakout_e value, bit enqueue);
    cp_mode: coverpoint value {
      bins m2x100g = {MODE_2X100G};
      bins m4x50g = {MODE_4X50G};
      bins m8x25g = {MODE_8X25G};
    }
    cp_side: coverpoint enqueue {
      bins egress = {0};
      bins enqueue = {1};
    }
    x_mode_side: cross cp_mode, cp_side;
  endgroup

  covergroup cg_pause with function sample (breakout_e value);
    cp_mode: coverpoint value {
      bins m2x100g = {MODE_2X100G};
      bins m4x50g = {MODE_4X50G};
      bins m8x25g = {MODE_8X25G};
    }
  endgroup

  covergroup cg_pfc_priority with function sample (int unsigned code);
    cp_code: coverpoint code {
      bins xoff[] = {[0 : 7]};
      bins xon[] = {[8 : 15]};
      bins refresh[] = {[16 : 23]};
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

  function automatic int unsigned commit_limit(input breakout_e value);
    case (value)
      MODE_2X100G: return 4;
      MODE_4X50G:  return 3;
      MODE_8X25G:  return 2;
      default:     return 2;
    endcase
  endfunction

  // Queue link: an append and a pop of one queue in one cycle, by packets held. An empty
  // queue has no bin, because the scheduler counts an append before it picks the queue.
  cg_same_queue u_same_queue = new();

  always_ff @(posedge clk) begin
    if (rst_n && pop_valid && app_valid && app_queue == pop_queue) begin
      u_same_queue.sample(32'(queue_count[pop_queue]));
    end
  end

  c_pop_meets_refill :
  cover property (pop_valid && fill_valid && fill_queue == pop_queue);

  // Scheduler tiers in each breakout mode, and the maintenance pops
  cg_pick_tier u_pick_tier = new();

  always_ff @(posedge clk) begin
    if (rst_n && pop_valid) u_pick_tier.sample(mode, pop_tier);
  end

  // Committed-cell limit reached on a slot of its port, per mode
  cg_commit_limit u_commit_limit = new();

  logic [NUM_CLASSES-1:0] slot_has_packet;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      slot_has_packet[c] = has_packet[{slot_port, CLASS_W'(c)}];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && slot_valid && slot_has_packet != '0 &&
        32'(committed[slot_port]) >= commit_limit(mode)) begin
      u_commit_limit.sample(mode);
    end
  end

  // Shapers holding back a queue with a packet
  logic queue_shaped;
  logic port_shaped;

  always_comb begin
    queue_shaped = 1'b0;
    port_shaped  = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (has_packet[q] && !queue_open[q]) queue_shaped = 1'b1;
      if (has_packet[q] && !port_open[q/NUM_CLASSES]) port_shaped = 1'b1;
    end
  end

  c_queue_shaper_holds :
  cover property (queue_shaped);

  c_port_shaper_holds :
  cover property (port_shaped);

  // Line rate: a cell out and a beat in every cycle for a long run, per mode
  cg_line_rate u_line_rate = new();

  int unsigned egress_run;
  int unsigned enqueue_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_run  <= 0;
      enqueue_run <= 0;
    end else begin
      egress_run  <= (egr_valid != '0) ? egress_run + 1 : 0;
      enqueue_run <= (enq_valid && enq_ready) ? enqueue_run + 1 : 0;
      if (egress_run == RUN_CYCLES) u_line_rate.sample(mode, 1'b0);
      if (enqueue_run == RUN_CYCLES) u_line_rate.sample(mode, 1'b1);
    end
  end

  c_jumbo_sent :
  cover property (egr_valid != '0 && egr_eop && egr_len > LEN_W'(MAX_PKT_BYTES - CELL_BYTES));

  c_credit_starved :
  cover property (slot_valid && !credit_ok[slot_port] && slot_has_packet != '0);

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

  c_pick_meets_aged_head :
  cover property (pop_valid && !maint_tier(pop_tier) && due_last[pop_queue]);

  c_aged_replica :
  cover property (done_valid && done_tier == TIER_AGE && done_mcast);

  c_aged_counted :
  cover property (age_event);

  // Queue flush
  c_flush_meets_pick :
  cover property (flush_valid && pop_valid && pop_queue == flush_queue && !maint_tier(pop_tier));

  c_flush_meets_append :
  cover property (app_valid && !flush_done[app_queue]);

  c_replica_flushed :
  cover property (done_valid && done_tier == TIER_MAINT && done_mcast &&
                  !flush_done[done_queue] && port_up[port_of_queue(done_queue)] &&
                  !storm[done_queue]);

  c_flush_completes :
  cover property ((flush_done & ~$past(flush_done)) != '0);

  // Port down
  logic [NUM_PORTS-1:0] mid_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_packet <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (egr_valid[p]) mid_packet[p] <= !egr_eop;
      end
    end
  end

  c_down_mid_packet :
  cover property ((mid_packet & $past(port_up) & ~port_up) != '0);

  c_down_replica_waiting :
  cover property (($past(port_up) & ~port_up & ~repl_idle) != '0);

  c_down_last_replica :
  cover property (side_pop && link_app_valid && !port_up[port_of_queue(link_app_queue)]);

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
      since_arrival <= arr_valid ? 0 : (since_arrival < 1000 ? since_arrival + 1 : since_arrival);
      since_commit  <= thresh_commit ? 0 : (since_commit < 1000 ? since_commit + 1 : since_commit);
    end
  end

  // PFC frames: XOFF, XON and refresh of each priority, XOFF on each port, and a frame
  // with an unchanged vector sent right after a commit of new quanta or refresh period
  cg_pfc_priority u_pfc_priority = new();
  cg_pfc_port     u_pfc_port = new();

  logic [NUM_PRIS-1:0] sent        [NUM_PORTS];
  logic                commit_frame;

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
  c_xoff_headroom_below_limit :
  cover property (arr_valid && arr_headroom != '0 && arr_shared < arr_limit);

  c_xoff_id_room :
  cover property (arr_valid && arr_ids != '0 && arr_id_room < IDS_W'(XOFF_ROOM) &&
                  arr_headroom == '0 && arr_shared < arr_limit && arr_id_headroom == '0);

  c_xoff_id_headroom :
  cover property (arr_valid && arr_id_headroom != '0);

  // Pause-storm watchdog
  c_storm_entry :
  cover property (storm_event);

  c_storm_restore :
  cover property (($past(storm) & ~storm) != '0);

  c_storm_drain :
  cover property (done_valid && done_tier == TIER_MAINT && storm[done_queue] &&
                  flush_done[done_queue] && port_up[port_of_queue(done_queue)]);

  // Cell pointers
  logic headroom_used;

  always_comb begin
    headroom_used = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (g_headroom[g] != '0) headroom_used = 1'b1;
    end
  end

  c_headroom_at_exhaustion :
  cover property (pool_empty && headroom_used);

  c_alloc_held :
  cover property (alloc_valid && !alloc_ready ##1 alloc_valid);

  c_release_before_init :
  cover property (rel_early);

  c_credit_before_init :
  cover property (credit_early != '0);

  c_three_frees :
  cover property (free_valid == 2'b11 && egress_free_mcast && egress_lane_valid &&
                  !egress_lane_counted);

  // Resets in mid-traffic, so these two are never disabled by reset
  c_reset_in_traffic :
  cover property (@(posedge clk) disable iff (1'b0) init_done && egr_valid != '0 ##1 !rst_n);

  c_reset_fifo_deep :
  cover property (@(posedge clk) disable iff (1'b0) rst_n && ram_count != '0 ##1 !rst_n);

  // Replicator
  c_side_fifo_deep :
  cover property (32'(ram_count) >= DEEP_FIFO);

  c_side_ram_read_write :
  cover property (ram_read && ram_write);

  c_side_bypass :
  cover property (side_bypass);

  c_unicast_beside_replicas :
  cover property (adm_app_valid && adm_app_mask == '0 && !side_empty);

  c_replica_ids_out :
  cover property (available == '0);

  // Registers
  c_slave_error :
  cover property (pready && pslverr);

  c_irq_raised :
  cover property (irq && !$past(irq));

  // Drop causes in the per-queue counters and the admission events
  cg_queue_event u_queue_event = new();
  cg_adm_event   u_adm_event = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dec_valid && dec_kept != '0) u_queue_event.sample(0);
      if (dec_valid && dec_threshold != '0) u_queue_event.sample(1);
      if (dec_valid && dec_lossless != '0) u_queue_event.sample(2);
      if (dec_valid && dec_stream != '0) u_queue_event.sample(3);
      if (dec_valid && dec_down != '0) u_queue_event.sample(4);
      if (dec_valid && dec_storm != '0) u_queue_event.sample(5);
      if (fail_valid) u_queue_event.sample(6);
      if (age_event) u_queue_event.sample(7);
      for (int unsigned e = 0; e < ADM_EV_W; e++) begin
        if (adm_event[e]) u_adm_event.sample(e);
      end
    end
  end

  c_eight_queues_one_decision :
  cover property (dec_valid && dec_kept == '1);

  // Multicast hold
  logic [NUM_PORTS-1:0] mcast_mid_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcast_mid_packet <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (egr_valid[p]) mcast_mid_packet[p] <= egr_tag.mcast && !egr_eop;
      end
    end
  end

  c_hold_rises :
  cover property (mcast_hold && !$past(mcast_hold));

  c_walker_taken_in_hold :
  cover property (mcast_hold && grant_maint);

  // A slot with credit lost by a port in the middle of a multicast packet
  c_hold_stops_mid_packet :
  cover property (mcast_hold && slot_valid && credit_ok[slot_port] && port_up[slot_port] &&
                  mcast_mid_packet[slot_port] && egr_valid == '0);

  c_unicast_in_hold :
  cover property (mcast_hold && egr_valid != '0 && !egr_tag.mcast);

endmodule
