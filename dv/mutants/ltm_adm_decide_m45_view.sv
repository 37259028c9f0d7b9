// Admission decision stage seen by its consumers, for the equivalence proof of M45
module ltm_adm_decide_m45_view
  import ltm_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Beat from the threshold stage
    input  logic                                     beat_valid,
    input  cell_t                                    beat_cell,
    input  logic                                     beat_sop,
    input  logic                                     beat_eop,
    input  logic  [    CLASS_W-1:0]                  beat_class,
    input  port_t                                    beat_src_port,
    input  logic  [      PRI_W-1:0]                  beat_pri,
    input  logic  [      LEN_W-1:0]                  beat_len,
    input  logic  [PKT_CELLS_W-1:0]                  beat_cells,
    input  logic  [   ADM_EV_W-1:0]                  beat_drop_event,
    input  logic                                     beat_fits,
    input  logic                                     beat_lossless,
    input  logic  [PKT_CELLS_W-1:0]                  beat_resv,
    input  logic  [PKT_CELLS_W-1:0]                  beat_over,
    input  logic                                     beat_headroom,
    input  logic  [  NUM_PORTS-1:0]                  beat_ecn_mark,
    input  logic  [  NUM_PORTS-1:0]                  beat_ecn_drop,
    input  logic  [  NUM_PORTS-1:0]                  beat_ports,
    input  logic  [  NUM_PORTS-1:0]                  beat_down,
    input  logic                                     beat_mcast,
    input  logic  [  NUM_PORTS-1:0]                  beat_queue_ok,
    input  logic  [  NUM_PORTS-1:0]                  beat_replica_fits,
    input  logic  [  NUM_PORTS-1:0][PKT_CELLS_W+3:0] beat_replica_cells,
    input  logic                                     beat_group_fits,
    input  logic  [  NUM_PORTS-1:0]                  beat_storm,
    input  logic  [    COUNT_W-1:0]                  beat_id_room,
    input  logic  [    COUNT_W-1:0]                  beat_id_headroom_room,
    input  logic  [       TS_W-1:0]                  now,
    output logic                                     commit,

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
    ltm_replica_if.adm replica,
    ltm_qevent_if.adm  qevent,

    output logic [ ADM_EV_W-1:0] event_pulse,
    // Ports with an admitted packet open here or being appended
    output logic [NUM_PORTS-1:0] busy_ports
);

  ltm_link_if decided ();

  logic decide_ready;

  logic [NUM_PORTS-1:0] replica_fits;

  // S2 sets replica_fits[0] whenever a queue check passes, from the third cycle after reset
  // (formal.adm.fits), so the stage gets only such inputs here
  assign replica_fits = {
    beat_replica_fits[NUM_PORTS-1:1], beat_replica_fits[0] || beat_queue_ok != '0
  };

  ltm_adm_decide #(
      .COUNT_W(COUNT_W)
  ) u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .beat_valid           (beat_valid),
      .beat_cell            (beat_cell),
      .beat_sop             (beat_sop),
      .beat_eop             (beat_eop),
      .beat_class           (beat_class),
      .beat_src_port        (beat_src_port),
      .beat_pri             (beat_pri),
      .beat_len             (beat_len),
      .beat_cells           (beat_cells),
      .beat_drop_event      (beat_drop_event),
      .beat_fits            (beat_fits),
      .beat_lossless        (beat_lossless),
      .beat_resv            (beat_resv),
      .beat_over            (beat_over),
      .beat_headroom        (beat_headroom),
      .beat_ecn_mark        (beat_ecn_mark),
      .beat_ecn_drop        (beat_ecn_drop),
      .beat_ports           (beat_ports),
      .beat_down            (beat_down),
      .beat_mcast           (beat_mcast),
      .beat_queue_ok        (beat_queue_ok),
      .beat_replica_fits    (replica_fits),
      .beat_replica_cells   (beat_replica_cells),
      .beat_group_fits      (beat_group_fits),
      .beat_storm           (beat_storm),
      .beat_id_room         (beat_id_room),
      .beat_id_headroom_room(beat_id_headroom_room),
      .now                  (now),
      .replica_available    (replica.available),
      .ready_own            (decide_ready),
      .advance              (decide_ready),
      .commit               (commit),
      .charge_valid         (charge_valid),
      .charge_ports         (charge_ports),
      .charge_class         (charge_class),
      .charge_group         (charge_group),
      .charge_resv          (charge_resv),
      .charge_over          (charge_over),
      .charge_headroom      (charge_headroom),
      .charge_egress        (charge_egress),
      .charge_ids           (charge_ids),
      .charge_id_headroom   (charge_id_headroom),
      .reverse_valid        (reverse_valid),
      .reverse_ports        (reverse_ports),
      .reverse_class        (reverse_class),
      .reverse_class_sel    (reverse_class_sel),
      .reverse_group        (reverse_group),
      .reverse_cells        (reverse_cells),
      .reverse_resv         (reverse_resv),
      .reverse_over         (reverse_over),
      .reverse_ids          (reverse_ids),
      .event_pulse          (event_pulse),
      .busy_ports           (busy_ports),
      .link                 (decided),
      .drop_rel             (drop_rel),
      .chain                (chain),
      .chain_halves         (),
      .failure_held         (),
      .qevent               (qevent),
      .reserve_valid        (replica.reserve_valid),
      .reserve_count        (replica.reserve_count),
      .cancel_valid         (replica.cancel_valid),
      .cancel_count         (replica.cancel_count)
  );

  // Appends, the queue only with its valid
  assign link.link_valid = decided.link_valid;
  assign link.link_cell  = decided.link_cell;
  assign link.link_next  = decided.link_next;
  assign link.app_valid  = decided.app_valid;
  assign link.app_queue  = decided.app_valid ? decided.app_queue : '0;
  assign link.app_node   = decided.app_node;
  assign link.app_desc   = decided.app_desc;
  assign link.app_mask   = decided.app_mask;
  assign link.app_marks  = decided.app_marks;

endmodule
