// Decision stage of admission, which holds the open packet and acts on each beat.
// A first beat is admitted and charged for the whole packet, or dropped with its event.
// A multicast packet keeps the ports whose queues passed and whose ECN draws did not drop
// them, lowest port first as far as the egress pool takes them, goes as unicast with one
// port kept, and with two or more charges its replica ids to its group and reserves them.
// Later beats of an admitted packet write cell links and the last one appends the packet.
// A packet that breaks the stream rules after admission is reversed whole, its linked
// cells leave as a partial chain and its ids are given back.
module ltm_adm_decide
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(NUM_PORTS + 1),
    parameter int unsigned LANE    = 0
) (
    input logic clk,
    input logic rst_n,

    // Beat from the threshold stage
    input  logic                    beat_valid,
    input  cell_t                   beat_cell,
    input  logic                    beat_sop,
    input  logic                    beat_eop,
    input  logic  [    CLASS_W-1:0] beat_class,
    input  port_t                   beat_src_port,
    input  logic  [      PRI_W-1:0] beat_pri,
    input  logic  [      LEN_W-1:0] beat_len,
    input  logic  [PKT_CELLS_W-1:0] beat_cells,
    input  logic  [   ADM_EV_W-1:0] beat_drop_event,
    input  logic                    beat_fits,
    input  logic                    beat_lossless,
    input  logic  [PKT_CELLS_W-1:0] beat_resv,
    input  logic  [PKT_CELLS_W-1:0] beat_over,
    input  logic                    beat_headroom,
    input  logic  [  NUM_PORTS-1:0] beat_ecn_mark,
    input  logic  [  NUM_PORTS-1:0] beat_ecn_drop,
    input  logic  [  NUM_PORTS-1:0] beat_ports,
    input  logic  [  NUM_PORTS-1:0] beat_down,
    input  logic                    beat_mcast,
    input  logic  [  NUM_PORTS-1:0] beat_queue_ok,
    input  logic  [  NUM_PORTS-1:0] beat_replica_fits,
    input  logic  [  NUM_PORTS-1:0][PKT_CELLS_W+3:0] beat_replica_cells,
    input  logic                    beat_group_fits,
    input  logic  [  NUM_PORTS-1:0] beat_storm,
    input  logic  [    COUNT_W-1:0] beat_id_room,
    input  logic  [    COUNT_W-1:0] beat_id_headroom_room,
    input  logic  [       TS_W-1:0] now,
    input  logic  [    COUNT_W-1:0] replica_available,
    // Lanes advance together: ready_own says this lane could take its beat, and advance that
    // every lane can
    output logic                    ready_own,
    input  logic                    advance,
    output logic                    commit,

    // Charge of the new packet and reversal of the failed one, both on commit
    output logic                   charge_valid,
    output logic [  NUM_PORTS-1:0] charge_ports,
    output logic [    CLASS_W-1:0] charge_class,
    output logic [    GROUP_W-1:0] charge_group,
    output logic [PKT_CELLS_W-1:0] charge_resv,
    output logic [PKT_CELLS_W-1:0] charge_over,
    output logic                   charge_headroom,
    output logic [PKT_CELLS_W+3:0] charge_egress,
    output logic [    COUNT_W-1:0] charge_ids,
    output logic                   charge_id_headroom,
    output logic                   reverse_valid,
    output logic [  NUM_PORTS-1:0] reverse_ports,
    output logic [    CLASS_W-1:0] reverse_class,
    output logic [NUM_CLASSES-1:0] reverse_class_sel,
    output logic [    GROUP_W-1:0] reverse_group,
    output logic [PKT_CELLS_W-1:0] reverse_cells,
    output logic [PKT_CELLS_W-1:0] reverse_resv,
    output logic [PKT_CELLS_W-1:0] reverse_over,
    output logic [    COUNT_W-1:0] reverse_ids,

    ltm_link_if.src    link,
    ltm_release_if.src drop_rel,
    ltm_chain_if.src   chain,
    // Halves that took the cell links of the failed packet on chain
    output logic [HALVES-1:0] chain_halves,
    ltm_qevent_if.adm  qevent,

    // Replica ids reserved at the decision and given back after a failure
    output logic               reserve_valid,
    output logic [COUNT_W-1:0] reserve_count,
    output logic               cancel_valid,
    output logic [COUNT_W-1:0] cancel_count,

    output logic [ ADM_EV_W-1:0] event_pulse,
    // A first-beat failure waiting one cycle for its report
    output logic                 failure_held,
    // Ports with an admitted packet open here or being appended
    output logic [NUM_PORTS-1:0] busy_ports
);

  localparam int unsigned DROP_W = CELL_W + TAG_W;
  localparam int unsigned CHAIN_W = HALVES + CELL_W + PKT_CELLS_W + TAG_W;

  typedef logic [PKT_CELLS_W-1:0] cells_t;
  typedef logic [PKT_CELLS_W+3:0] pool_cells_t;
  typedef logic [COUNT_W-1:0] replica_count_t;

  function automatic port_t lowest_port(input logic [NUM_PORTS-1:0] ports);
    lowest_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (ports[p]) lowest_port = port_t'(p);
    end
  endfunction

  function automatic replica_count_t ones(input logic [NUM_PORTS-1:0] ports);
    ones = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ones = ones + replica_count_t'(ports[p]);
    end
  endfunction

  // Open packet record
  logic                           open;
  logic                           admitted;
  queue_t                         rec_queue;
  logic           [NUM_PORTS-1:0] rec_ports;
  logic                           rec_multi;
  replica_count_t                 rec_count;
  port_t                          rec_src_port;
  logic           [    PRI_W-1:0] rec_pri;
  logic           [    LEN_W-1:0] rec_len;
  cells_t                         rec_cells;
  cells_t                         rec_beats;
  logic                           rec_at_last;
  cells_t                         rec_resv;
  cells_t                         rec_over;
  cell_t                          rec_head;
  cell_t                          rec_prev;
  logic           [     TS_W-1:0] rec_timestamp;
  logic           [NUM_PORTS-1:0] rec_marks;
  logic           [NUM_CLASSES-1:0] rec_class_sel;
  logic           [   HALVES-1:0] rec_halves;

  // Ports, storm drops and replica checks of a first beat
  logic           [NUM_PORTS-1:0] storm_ports;
  logic           [NUM_PORTS-1:0] open_ports;
  logic                           storm_all;
  logic           [NUM_PORTS-1:0] mc_checked;
  logic           [NUM_PORTS-1:0] mc_drawn;
  logic           [NUM_PORTS-1:0] mc_kept;
  replica_count_t                 mc_drawn_count;
  replica_count_t                 mc_fit_count;
  replica_count_t                 mc_count;
  logic                           mc_single;
  logic                           mc_room;
  logic                           id_shared;
  logic                           id_headroom;
  logic                           id_ok;
  logic                           mc_pass;
  logic                           uc_pass;
  logic           [NUM_PORTS-1:0] kept_ports;
  queue_t                         kept_queue;
  logic                           multi;
  pool_cells_t                    mc_egress;
  logic                           uc_ecn_drop;
  logic           [NUM_PORTS-1:0] kept_marks;

  assign storm_ports = beat_ports & beat_storm;
  assign open_ports = beat_ports & ~beat_storm;
  assign storm_all = open_ports == '0;
  assign mc_checked = open_ports & (beat_lossless ? '1 : beat_queue_ok);
  assign mc_drawn = mc_checked & ~beat_ecn_drop;

  // A lossy packet keeps its drawn replicas lowest port first while the egress pool takes
  // them. The count is formed beside the mask, as the smaller of the two counts, because
  // it feeds the charge that S2 forwards.
  always_comb begin
    replica_count_t rank;
    rank = '0;
    mc_kept = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (mc_drawn[p]) begin
        mc_kept[p] = beat_lossless || beat_replica_fits[rank[COUNT_W-2:0]];
        rank = rank + 1'b1;
      end
    end
  end

  // The kept count is min(drawn, fitting). The fitting count comes from S2 registers alone,
  // and a lossy packet with a drawn replica always fits one, so the compares below take
  // the two counts side by side instead of waiting for the minimum.
  assign mc_drawn_count = ones(mc_drawn);
  assign mc_fit_count = beat_lossless ? replica_count_t'(NUM_PORTS) : ones(beat_replica_fits);
  assign mc_count = (mc_drawn_count <= mc_fit_count) ? mc_drawn_count : mc_fit_count;
  assign mc_single = mc_drawn_count == replica_count_t'(1) ||
      (mc_fit_count == replica_count_t'(1) && mc_drawn_count != '0);
  assign mc_room = mc_drawn_count <= replica_available || mc_fit_count <= replica_available;
  assign mc_pass = beat_group_fits && mc_drawn_count != '0 && (mc_single || (id_ok && mc_room));
  assign uc_ecn_drop = (beat_ecn_drop & beat_ports) != '0;
  assign uc_pass = beat_fits && !uc_ecn_drop;
  assign kept_ports = beat_mcast ? mc_kept : open_ports;
  assign kept_queue = {lowest_port(kept_ports), beat_class};
  assign kept_marks = beat_ecn_mark & kept_ports;
  assign multi = beat_mcast && !mc_single;

  // Halves whose cell link RAMs take the packet's links
  logic [HALVES-1:0] kept_halves;

  always_comb begin
    if (multi) begin
      kept_halves = halves_of_mask(kept_ports);
    end else begin
      kept_halves = '0;
      kept_halves[half_of_queue(kept_queue)] = 1'b1;
    end
  end

  // Replica ids: the group's shared ids, else for a lossless packet the group's id headroom
  assign id_shared = mc_drawn_count <= beat_id_room || mc_fit_count <= beat_id_room;
  assign id_headroom = !id_shared && beat_lossless && mc_drawn_count <= beat_id_headroom_room;
  assign id_ok = id_shared || id_headroom;

  // Egress pool charge of every kept queue, the packet's cells times the replica count
  assign mc_egress = (mc_count == '0) ? '0 : beat_replica_cells[PORT_W'(mc_count-1'b1)];

  // Beat classification
  logic   checked;
  logic   reached;
  logic   admit;
  logic   first_fail;
  logic   sop_inside;
  logic   more;
  logic   more_admitted;
  cells_t beats_next;
  logic   last_beat;
  logic   complete;
  logic   count_fail;
  logic   no_sop;
  logic   append;
  logic   need_drop;
  logic   need_chain;

  logic   drop_ready;
  logic   chain_ready;

  assign checked = beat_sop && beat_drop_event == '0;
  assign reached = checked && !storm_all;
  assign admit = reached && (beat_mcast ? mc_pass : uc_pass);
  assign first_fail = admit && (beat_eop != (beat_cells == PKT_CELLS_W'(1'b1)));
  assign sop_inside = beat_sop && open && admitted;

  assign more = !beat_sop && open;
  assign more_admitted = more && admitted;
  assign beats_next = rec_beats + 1'b1;
  assign last_beat = rec_at_last;
  assign complete = more_admitted && beat_eop && last_beat;
  assign count_fail = more_admitted && (beat_eop != last_beat);
  assign no_sop = !beat_sop && !open;

  assign append = (admit && !first_fail && beat_eop) || complete;
  assign need_drop = (beat_sop && !admit) || first_fail || no_sop || (more && !admitted);
  assign need_chain = sop_inside || count_fail;

  assign ready_own = (drop_ready || !need_drop) && (chain_ready || !need_chain);
  assign commit = beat_valid && advance;

  // Charge and reversal
  assign charge_valid = beat_valid && admit && !first_fail;
  assign charge_ports = kept_ports;
  assign charge_class = beat_class;
  assign charge_group = {beat_src_port, beat_pri};
  assign charge_resv = beat_resv;
  assign charge_over = beat_over;
  assign charge_headroom = beat_headroom;
  assign charge_egress = beat_mcast ? mc_egress : pool_cells_t'(beat_over);
  assign charge_ids = multi ? mc_count : '0;
  assign charge_id_headroom = id_headroom;

  assign reverse_valid = beat_valid && need_chain;
  assign reverse_ports = rec_ports;
  assign reverse_class = rec_queue[CLASS_W-1:0];
  assign reverse_class_sel = rec_class_sel;
  assign reverse_group = {rec_src_port, rec_pri};
  assign reverse_cells = rec_cells;
  assign reverse_resv = rec_resv;
  assign reverse_over = rec_over;
  assign reverse_ids = rec_multi ? rec_count : '0;

  // Open packet state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open     <= 1'b0;
      admitted <= 1'b0;
    end else if (commit) begin
      if (beat_sop) begin
        open     <= !beat_eop && !first_fail;
        admitted <= admit;
      end else if (open) begin
        open <= admitted ? !(beat_eop || last_beat) : !beat_eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      if (beat_sop) begin
        rec_queue     <= kept_queue;
        rec_ports     <= kept_ports;
        rec_multi     <= multi;
        rec_count     <= mc_count;
        rec_src_port  <= beat_src_port;
        rec_pri       <= beat_pri;
        rec_len       <= beat_len;
        rec_cells     <= beat_cells;
        rec_beats     <= PKT_CELLS_W'(1'b1);
        rec_at_last   <= beat_cells == PKT_CELLS_W'(2'd2);
        rec_resv      <= beat_resv;
        rec_over      <= beat_over;
        rec_head      <= beat_cell;
        rec_prev      <= beat_cell;
        rec_timestamp <= now;
        rec_marks     <= kept_marks;
        rec_class_sel <= NUM_CLASSES'(1'b1) << beat_class;
        rec_halves    <= kept_halves;
      end else begin
        rec_beats   <= beats_next;
        rec_at_last <= beats_next + 1'b1 == rec_cells;
        rec_prev    <= beat_cell;
      end
    end
  end

  // Link writes and appends. A multicast append names its kept ports in the mask, their
  // marks beside it and its class in the queue.
  desc_t                 append_desc;
  logic  [NUM_PORTS-1:0] append_mask;
  logic  [NUM_PORTS-1:0] append_marks;

  always_comb begin
    append_desc  = '0;
    append_mask  = '0;
    append_marks = '0;
    if (beat_sop) begin
      append_desc.head       = beat_cell;
      append_desc.len        = beat_len;
      append_desc.src_port   = beat_src_port;
      append_desc.pri        = beat_pri;
      append_desc.mcast      = multi;
      append_desc.rcount_m1  = multi ? RCOUNT_W'(mc_count - 1'b1) : '0;
      append_desc.resv_cells = beat_resv;
      append_desc.ce         = !multi && kept_marks != '0;
      append_desc.timestamp  = now;
      if (multi) begin
        append_mask  = kept_ports;
        append_marks = kept_marks;
      end
    end else begin
      append_desc.head       = rec_head;
      append_desc.len        = rec_len;
      append_desc.src_port   = rec_src_port;
      append_desc.pri        = rec_pri;
      append_desc.mcast      = rec_multi;
      append_desc.rcount_m1  = rec_multi ? RCOUNT_W'(rec_count - 1'b1) : '0;
      append_desc.resv_cells = rec_resv;
      append_desc.ce         = !rec_multi && rec_marks != '0;
      append_desc.timestamp  = rec_timestamp;
      if (rec_multi) begin
        append_mask  = rec_ports;
        append_marks = rec_marks;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link.link_valid <= 1'b0;
      link.app_valid  <= 1'b0;
    end else begin
      link.link_valid <= commit && more_admitted;
      link.app_valid  <= commit && append;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      link.link_cell <= rec_prev;
      link.link_next <= beat_cell;
      link.link_halves <= (HALVES > 1) ? rec_halves : '1;
      link.app_queue <= beat_sop ? kept_queue : rec_queue;
      link.app_node  <= {1'b0, append_desc.head};
      link.app_desc  <= append_desc;
      link.app_mask  <= append_mask;
      link.app_marks <= append_marks;
    end
  end

  // Replica reservation at the decision, and its cancel one cycle after a failure
  assign reserve_valid = commit && charge_valid && multi;
  assign reserve_count = mc_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid <= 1'b0;
    end else begin
      cancel_valid <= commit && reverse_valid && rec_multi;
    end
  end

  always_ff @(posedge clk) begin
    cancel_count <= rec_count;
  end

  // Uncharged releases of dropped beats
  tag_t drop_tag;
  logic drop_out_valid;
  logic [DROP_W-1:0] drop_out_data;

  always_comb begin
    drop_tag = '0;
    if (beat_sop) begin
      drop_tag.src_port = beat_src_port;
      drop_tag.pri      = beat_pri;
    end else if (open) begin
      drop_tag.src_port = rec_src_port;
      drop_tag.pri      = rec_pri;
    end
  end

  ltm_skid #(
      .WIDTH(DROP_W)
  ) u_drop_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit && need_drop),
      .in_ready (drop_ready),
      .in_data  ({beat_cell, drop_tag}),
      .out_valid(drop_out_valid),
      .out_ready(drop_rel.ready),
      .out_data (drop_out_data)
  );

  assign drop_rel.valid = drop_out_valid;
  assign {drop_rel.ptr, drop_rel.tag} = drop_out_data;
  assign drop_rel.charged = 1'b0;

  // Partial chains of failed packets, the failing beat's own cell included when linked
  tag_t chain_tag;
  cells_t chain_cells;
  logic chain_out_valid;
  logic [CHAIN_W-1:0] chain_out_data;

  always_comb begin
    chain_tag = '0;
    chain_tag.src_port = rec_src_port;
    chain_tag.pri = rec_pri;
  end

  assign chain_cells = count_fail ? beats_next : rec_beats;

  ltm_skid #(
      .WIDTH(CHAIN_W)
  ) u_chain_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit && need_chain),
      .in_ready (chain_ready),
      .in_data  ({rec_halves, rec_head, chain_cells, chain_tag}),
      .out_valid(chain_out_valid),
      .out_ready(chain.ready),
      .out_data (chain_out_data)
  );

  assign chain.valid = chain_out_valid;
  assign {chain_halves, chain.head, chain.cells, chain.tag} = chain_out_data;
  assign chain.lane = lane_t'(LANE);

  // Events, one bit per cause
  logic [ADM_EV_W-1:0] event_next;

  logic                lossless_drop;
  logic                threshold_drop;
  logic                mcast_drop;
  logic                ecn_drop;
  logic                ids_needed;

  // A lossless packet short of ids in its group is a lossless drop before the block's free
  // ids are looked at, a lossy one is a multicast drop either way
  assign ids_needed = beat_group_fits && mc_drawn_count != '0 && !mc_single;

  always_comb begin
    if (beat_mcast) begin
      lossless_drop = reached && beat_lossless && (!beat_group_fits || (ids_needed && !id_ok));
      threshold_drop = reached && !beat_lossless && (!beat_group_fits || mc_checked == '0);
      ecn_drop = reached && !beat_lossless && beat_group_fits && mc_checked != '0 &&
          mc_drawn == '0;
      mcast_drop = reached && ids_needed && (beat_lossless ? id_ok && !mc_room : !(id_ok && mc_room));
    end else begin
      lossless_drop  = reached && !beat_fits && beat_lossless;
      threshold_drop = reached && !beat_fits && !beat_lossless;
      ecn_drop       = reached && beat_fits && uc_ecn_drop;
      mcast_drop     = 1'b0;
    end
  end

  always_comb begin
    event_next = beat_sop ? beat_drop_event : '0;
    event_next[EV_ADMIT] = admit;
    event_next[EV_WD_DROP] = checked && storm_ports != '0;
    event_next[EV_THRESHOLD] = threshold_drop;
    event_next[EV_LOSSLESS] = lossless_drop;
    event_next[EV_MCAST] = mcast_drop;
    event_next[EV_ECN_DROP] = ecn_drop;
    event_next[EV_ECN_MARK] = admit && kept_marks != '0;
    event_next[EV_SOP_INSIDE] = sop_inside;
    event_next[EV_CELL_COUNT] = first_fail || count_fail;
    event_next[EV_NO_SOP] = no_sop;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pulse <= '0;
    end else begin
      event_pulse <= commit ? event_next : '0;
    end
  end

  // Per-queue counter events, in the cycle of the packet's event pulse. A first beat that
  // fails its cell count counts as admitted and then as failed, like a later failure.
  typedef struct packed {
    logic [CLASS_W-1:0]   class_of;
    logic [NUM_PORTS-1:0] ports;
    logic [LEN_W-1:0]     len;
  } failure_t;

  // Every port of the packet's mask lands in one cause. Ports that are down count as such
  // whatever else is wrong, and stream errors come before storms and thresholds.
  logic [NUM_PORTS-1:0] live_ports;
  logic                 stream_drop;
  logic [NUM_PORTS-1:0] decided_kept;
  logic [NUM_PORTS-1:0] decided_rest;

  assign live_ports   = beat_ports & ~beat_down;
  assign stream_drop  = beat_drop_event[EV_BAD_LEN] || beat_drop_event[EV_DISCARD] ||
      beat_drop_event[EV_WRONG_LANE];
  assign decided_kept = admit ? kept_ports : '0;
  assign decided_rest = stream_drop ? '0 : live_ports & ~beat_storm & ~decided_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qevent.dec_valid <= 1'b0;
    end else begin
      qevent.dec_valid <= commit && beat_sop && beat_ports != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit && beat_sop) begin
      qevent.dec_class     <= beat_class;
      qevent.dec_kept      <= decided_kept;
      qevent.dec_threshold <= lossless_drop ? '0 : decided_rest;
      qevent.dec_lossless  <= lossless_drop ? decided_rest : '0;
      qevent.dec_stream    <= stream_drop ? live_ports : '0;
      qevent.dec_down      <= beat_down;
      qevent.dec_storm     <= stream_drop ? '0 : live_ports & beat_storm;
      qevent.dec_len       <= beat_len;
      qevent.dec_ce        <= admit ? kept_marks : '0;
    end
  end

  // Failures. A first beat that fails while it also ends the open packet gives two in one
  // cycle, so its own report waits one cycle. No packet is open after it, so the next
  // cycle brings no failure of an open packet and the wait never grows.
  logic     open_fail;
  logic     first_fail_on;
  logic     fail_waiting;
  failure_t fail_waiting_record;
  failure_t open_record;
  failure_t first_record;
  failure_t fail_record;

  assign open_fail = commit && need_chain;
  assign failure_held = fail_waiting;
  assign first_fail_on = commit && first_fail;
  assign open_record = '{class_of: rec_queue[CLASS_W-1:0], ports: rec_ports, len: rec_len};
  assign first_record = '{class_of: beat_class, ports: kept_ports, len: beat_len};

  always_comb begin
    if (fail_waiting) begin
      fail_record = fail_waiting_record;
    end else if (open_fail) begin
      fail_record = open_record;
    end else begin
      fail_record = first_record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_waiting      <= 1'b0;
      qevent.fail_valid <= 1'b0;
    end else begin
      fail_waiting      <= first_fail_on && (fail_waiting || open_fail);
      qevent.fail_valid <= fail_waiting || open_fail || first_fail_on;
    end
  end

  always_ff @(posedge clk) begin
    if (first_fail_on) begin
      fail_waiting_record <= first_record;
    end
    if (fail_waiting || open_fail || first_fail_on) begin
      qevent.fail_class <= fail_record.class_of;
      qevent.fail_ports <= fail_record.ports;
      qevent.fail_len   <= fail_record.len;
    end
  end

  // Busy ports for the idle report, every port of a multicast packet
  always_comb begin
    busy_ports = '0;
    if (open && admitted) begin
      busy_ports = rec_ports;
    end
    if (link.app_valid) begin
      if (link.app_mask != '0) begin
        busy_ports = busy_ports | link.app_mask;
      end else begin
        busy_ports[port_of_queue(link.app_queue)] = 1'b1;
      end
    end
  end

endmodule
