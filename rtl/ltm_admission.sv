// Admission and accounting, a three-stage pipeline with one beat per cycle.
// S1 parses a beat and finds its queue, group and the drop causes of the first beat, S2
// makes the threshold checks on counts that already include this cycle's updates, and S3
// decides, charges and drives the outputs. While S3 stalls, S2 rereads the counts every cycle.
module ltm_admission
  import ltm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enq_valid,
    output logic                                enq_ready,
    input  cell_t                               enq_cell,
    input  logic                                enq_sop,
    input  logic                                enq_eop,
    input  logic                [    LEN_W-1:0] enq_len,
    input  port_t                               enq_src_port,
    input  logic                [    PRI_W-1:0] enq_pri,
    input  logic                [  CLASS_W-1:0] enq_tc,
    input  logic                [NUM_PORTS-1:0] enq_port_mask,
    // No ECN marking is made yet, so the ECN-capable flag is not looked at
    (* maybe_unused *)
    input  logic                                enq_ect,
    input  logic                                enq_discard,
           ltm_link_if.src                      link,
           ltm_release_if.src                   drop_rel,
           ltm_chain_if.src                     chain,
           ltm_discharge_if.adm                 discharge,
           ltm_queue_if.adm                     queue,
           ltm_port_if.adm                      port,
           ltm_thresh_if.adm                    thresh,
           ltm_pfc_if.adm                       pfc,
           ltm_age_if.adm                       age,
           ltm_cfg_if.adm                       cfg
);

  typedef logic [PKT_CELLS_W-1:0] cells_t;

  // The limits are constants until the threshold registers exist. With no reserved
  // minimum, no headroom and shared limits of the whole buffer, every check passes.
  localparam occ_t QUEUE_MIN = '0;
  localparam occ_t QUEUE_SHARED_MAX = occ_t'(NUM_CELLS);
  localparam occ_t GROUP_SHARED_MAX = occ_t'(NUM_CELLS);
  localparam occ_t GROUP_HEADROOM_MAX = '0;

  typedef struct packed {
    cell_t                ptr;
    logic                 sop;
    logic                 eop;
    logic [LEN_W-1:0]     len;
    port_t                src_port;
    logic [PRI_W-1:0]     pri;
    logic [CLASS_W-1:0]   tc;
    logic [NUM_PORTS-1:0] port_mask;
    logic                 discard;
  } raw_beat_t;

  typedef struct packed {
    cell_t               ptr;
    logic                sop;
    logic                eop;
    queue_t              dest;
    port_t               src_port;
    logic [PRI_W-1:0]    pri;
    logic [LEN_W-1:0]    len;
    cells_t              cells;
    logic [ADM_EV_W-1:0] drop_event;
  } parsed_beat_t;

  typedef struct packed {
    parsed_beat_t beat;
    logic         fits;
    cells_t       resv;
    cells_t       over;
    logic         headroom;
  } checked_beat_t;

  // Input skid, closed until the cell pool has finished its sweep
  logic      accept_en;
  logic      in_ready;
  logic      raw_valid;
  logic      raw_ready;
  raw_beat_t raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_en <= 1'b0;
    end else begin
      accept_en <= cfg.init_done;
    end
  end

  assign enq_ready = rst_n && accept_en && in_ready;

  // First-beat fields are don't-care on later beats, so they are zeroed there
  raw_beat_t enq_beat;

  always_comb begin
    enq_beat     = '0;
    enq_beat.ptr = enq_cell;
    enq_beat.sop = enq_sop;
    enq_beat.eop = enq_eop;
    if (enq_sop) begin
      enq_beat.len       = enq_len;
      enq_beat.src_port  = enq_src_port;
      enq_beat.pri       = enq_pri;
      enq_beat.tc        = enq_tc;
      enq_beat.port_mask = enq_port_mask;
      enq_beat.discard   = enq_discard;
    end
  end

  ltm_skid #(
      .WIDTH($bits(raw_beat_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enq_valid && accept_en),
      .in_ready (in_ready),
      .in_data  (enq_beat),
      .out_valid(raw_valid),
      .out_ready(raw_ready),
      .out_data (raw)
  );

  // S1 parse
  parsed_beat_t parsed;
  port_t        mask_port;
  logic         mask_multi;

  always_comb begin
    mask_port = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (raw.port_mask[p]) mask_port = mask_port | port_t'(p);
    end
  end

  assign mask_multi = (raw.port_mask & (raw.port_mask - 1'b1)) != '0;

  always_comb begin
    parsed          = '0;
    parsed.ptr      = raw.ptr;
    parsed.sop      = raw.sop;
    parsed.eop      = raw.eop;
    parsed.dest     = {mask_port, raw.tc};
    parsed.src_port = raw.src_port;
    parsed.pri      = raw.pri;
    parsed.len      = raw.len;
    parsed.cells    = cells_of_len(raw.len);
    if (raw.sop) begin
      if (raw.len == '0 || raw.len > LEN_W'(MAX_PKT_BYTES)) begin
        parsed.drop_event[EV_BAD_LEN] = 1'b1;
      end else if (raw.port_mask == '0) begin
        parsed.drop_event[EV_EMPTY_MASK] = 1'b1;
      end else if (mask_multi) begin
        parsed.drop_event[EV_MCAST] = 1'b1;
      end else if (!port.up[mask_port]) begin
        parsed.drop_event[EV_PORT_DOWN] = 1'b1;
      end else if (raw.discard) begin
        parsed.drop_event[EV_DISCARD] = 1'b1;
      end
    end
  end

  // S1 register
  logic         s1_valid;
  logic         s1_ready;
  parsed_beat_t s1;
  logic         s2_valid;
  logic         s2_ready;
  logic         commit;

  assign s2_ready  = !s2_valid || commit;
  assign s1_ready  = !s1_valid || s2_ready;
  assign raw_ready = s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (s1_ready) begin
      s1_valid <= raw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready) begin
      s1 <= parsed;
    end
  end

  // S2 threshold checks
  typedef logic [PKT_CELLS_W:0] leave_t;
  typedef logic [OCC_W+1:0] sum_t;

  occ_t ahead_q_resv;
  occ_t ahead_q_shared;
  leave_t ahead_q_leave;
  cells_t ahead_q_add_resv;
  cells_t ahead_q_add_shared;
  occ_t ahead_g_shared;
  occ_t ahead_g_headroom;
  leave_t ahead_g_leave;
  cells_t ahead_g_add_shared;
  cells_t ahead_g_add_headroom;
  occ_t hold_q_resv;
  occ_t hold_q_shared;
  leave_t hold_q_leave;
  occ_t hold_g_shared;
  occ_t hold_g_headroom;
  leave_t hold_g_leave;

  checked_beat_t s2;
  checked_beat_t ahead_checked;
  checked_beat_t hold_checked;

  // We never form the counts after this cycle. A pool whose leaving cells exceed it borrows
  // from the next one, so each limit is checked for both outcomes of that borrow, each with
  // one sum, and only one carry chain follows the counter read.
  function automatic checked_beat_t check_beat(
      input parsed_beat_t beat, input occ_t q_resv, input occ_t q_shared, input leave_t q_leave,
      input cells_t q_add_resv, input cells_t q_add_shared, input occ_t g_shared,
      input occ_t g_headroom, input leave_t g_leave, input cells_t g_add_shared,
      input cells_t g_add_headroom);
    logic   queue_borrow;
    logic   group_borrow;
    occ_t   resv_after;
    logic   short_of_min;
    occ_t   room;
    cells_t over_cells;
    sum_t   over;
    logic   queue_ok;
    logic   group_ok;
    logic   headroom_ok;

    queue_borrow = q_shared < occ_t'(q_leave);
    group_borrow = g_headroom < occ_t'(g_leave);

    // Reserved minimum
    if (queue_borrow) begin
      resv_after = q_resv + q_shared - occ_t'(q_leave) + occ_t'(q_add_resv);
    end else begin
      resv_after = q_resv + occ_t'(q_add_resv);
    end
    {short_of_min, room} = {1'b0, QUEUE_MIN} - {1'b0, resv_after};
    if (short_of_min) room = '0;
    check_beat.beat = beat;
    check_beat.resv = (room < occ_t'(beat.cells)) ? cells_t'(room) : beat.cells;
    over_cells = beat.cells - check_beat.resv;
    over = sum_t'(over_cells);
    check_beat.over = over_cells;

    // Shared pools and headroom
    if (queue_borrow) begin
      queue_ok = sum_t'(q_add_shared) + over <= sum_t'(QUEUE_SHARED_MAX);
    end else begin
      queue_ok = sum_t'(q_shared) - sum_t'(q_leave) + sum_t'(q_add_shared) + over <=
          sum_t'(QUEUE_SHARED_MAX);
    end
    if (group_borrow) begin
      group_ok = sum_t'(g_shared) + sum_t'(g_headroom) - sum_t'(g_leave) +
          sum_t'(g_add_shared) + over <= sum_t'(GROUP_SHARED_MAX);
      headroom_ok = sum_t'(g_add_headroom) + over <= sum_t'(GROUP_HEADROOM_MAX);
    end else begin
      group_ok = sum_t'(g_shared) + sum_t'(g_add_shared) + over <= sum_t'(GROUP_SHARED_MAX);
      headroom_ok = sum_t'(g_headroom) - sum_t'(g_leave) + sum_t'(g_add_headroom) + over <=
          sum_t'(GROUP_HEADROOM_MAX);
    end
    check_beat.fits = queue_ok && (group_ok || headroom_ok);
    check_beat.headroom = !group_ok;
  endfunction

  assign ahead_checked = check_beat(
      s1,
      ahead_q_resv,
      ahead_q_shared,
      ahead_q_leave,
      ahead_q_add_resv,
      ahead_q_add_shared,
      ahead_g_shared,
      ahead_g_headroom,
      ahead_g_leave,
      ahead_g_add_shared,
      ahead_g_add_headroom
  );
  assign hold_checked = check_beat(
      s2.beat,
      hold_q_resv,
      hold_q_shared,
      hold_q_leave,
      '0,
      '0,
      hold_g_shared,
      hold_g_headroom,
      hold_g_leave,
      '0,
      '0
  );

  // S2 register, refreshed while S3 holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else if (s2_ready) begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2 <= s2_ready ? ahead_checked : hold_checked;
  end

  // S3 decision and outputs
  logic                   charge_valid;
  queue_t                 charge_queue;
  group_t                 charge_group;
  cells_t                 charge_resv;
  cells_t                 charge_over;
  logic                   charge_headroom;
  logic                   reverse_valid;
  queue_t                 reverse_queue;
  group_t                 reverse_group;
  cells_t                 reverse_cells;
  cells_t                 reverse_resv;
  cells_t                 reverse_over;
  logic   [NUM_PORTS-1:0] busy_ports;

  ltm_adm_decide u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (s2_valid),
      .beat_cell      (s2.beat.ptr),
      .beat_sop       (s2.beat.sop),
      .beat_eop       (s2.beat.eop),
      .beat_queue     (s2.beat.dest),
      .beat_src_port  (s2.beat.src_port),
      .beat_pri       (s2.beat.pri),
      .beat_len       (s2.beat.len),
      .beat_cells     (s2.beat.cells),
      .beat_drop_event(s2.beat.drop_event),
      .beat_fits      (s2.fits),
      .beat_resv      (s2.resv),
      .beat_over      (s2.over),
      .beat_headroom  (s2.headroom),
      .commit         (commit),
      .charge_valid   (charge_valid),
      .charge_queue   (charge_queue),
      .charge_group   (charge_group),
      .charge_resv    (charge_resv),
      .charge_over    (charge_over),
      .charge_headroom(charge_headroom),
      .reverse_valid  (reverse_valid),
      .reverse_queue  (reverse_queue),
      .reverse_group  (reverse_group),
      .reverse_cells  (reverse_cells),
      .reverse_resv   (reverse_resv),
      .reverse_over   (reverse_over),
      .link           (link),
      .drop_rel       (drop_rel),
      .chain          (chain),
      .event_pulse    (cfg.adm_event),
      .busy_ports     (busy_ports)
  );

  // Occupancy counters
  ltm_adm_counters u_counters (
      .clk                 (clk),
      .rst_n               (rst_n),
      .commit              (commit),
      .charge_valid        (charge_valid),
      .charge_queue        (charge_queue),
      .charge_group        (charge_group),
      .charge_resv         (charge_resv),
      .charge_over         (charge_over),
      .charge_headroom     (charge_headroom),
      .reverse_valid       (reverse_valid),
      .reverse_queue       (reverse_queue),
      .reverse_group       (reverse_group),
      .reverse_cells       (reverse_cells),
      .reverse_resv        (reverse_resv),
      .reverse_over        (reverse_over),
      .queue               (queue),
      .discharge           (discharge),
      .ahead_queue         (s1.dest),
      .ahead_group         ({s1.src_port, s1.pri}),
      .ahead_q_resv        (ahead_q_resv),
      .ahead_q_shared      (ahead_q_shared),
      .ahead_q_leave       (ahead_q_leave),
      .ahead_q_add_resv    (ahead_q_add_resv),
      .ahead_q_add_shared  (ahead_q_add_shared),
      .ahead_g_shared      (ahead_g_shared),
      .ahead_g_headroom    (ahead_g_headroom),
      .ahead_g_leave       (ahead_g_leave),
      .ahead_g_add_shared  (ahead_g_add_shared),
      .ahead_g_add_headroom(ahead_g_add_headroom),
      .hold_queue          (s2.beat.dest),
      .hold_group          ({s2.beat.src_port, s2.beat.pri}),
      .hold_q_resv         (hold_q_resv),
      .hold_q_shared       (hold_q_shared),
      .hold_q_leave        (hold_q_leave),
      .hold_g_shared       (hold_g_shared),
      .hold_g_headroom     (hold_g_headroom),
      .hold_g_leave        (hold_g_leave),
      .stat_queue          (cfg.stat_queue),
      .stat_group          (cfg.stat_group),
      .stat_q_resv         (cfg.stat_q_resv),
      .stat_q_shared       (cfg.stat_q_shared),
      .stat_g_resv         (cfg.stat_g_resv),
      .stat_g_shared       (cfg.stat_g_shared),
      .stat_g_headroom     (cfg.stat_g_headroom)
  );

  // Thresholds, PFC evaluation and timestamps are not connected yet
  assign thresh.egress_used = '0;
  assign thresh.ingress_used = '0;
  assign pfc.arr_valid = 1'b0;
  assign pfc.arr_group = '0;
  assign pfc.arr_shared = '0;
  assign pfc.arr_headroom = '0;
  assign pfc.arr_limit = '0;
  assign pfc.scan_shared = '0;
  assign pfc.scan_headroom = '0;
  assign pfc.scan_limit = '0;

  // Idle report, from first beats that can still be admitted and admitted packets in S3
  logic [NUM_PORTS-1:0] pending;

  function automatic logic [NUM_PORTS-1:0] admissible_port(input logic valid, input logic sop,
                                                           input logic [ADM_EV_W-1:0] drop_event,
                                                           input queue_t dest);
    admissible_port = '0;
    if (valid && sop && drop_event == '0) begin
      admissible_port[port_of_queue(dest)] = 1'b1;
    end
  endfunction

  assign pending = admissible_port(
      raw_valid, parsed.sop, parsed.drop_event, parsed.dest
  ) | admissible_port(
      s1_valid, s1.sop, s1.drop_event, s1.dest
  ) | admissible_port(
      s2_valid, s2.beat.sop, s2.beat.drop_event, s2.beat.dest
  ) | busy_ports;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.adm_idle <= '1;
    end else begin
      port.adm_idle <= ~pending;
    end
  end

endmodule
