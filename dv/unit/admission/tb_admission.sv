// Admission with its interfaces flattened for the cocotb testbench, one or two lanes
module tb_admission
  import ltm_pkg::*;
#(
    parameter int unsigned AVAILABLE_W = $clog2(LANES * NUM_PORTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Enqueue
    input  logic                 enq_valid,
    output logic                 enq_ready,
    input  logic [   CELL_W-1:0] enq_cell,
    input  logic                 enq_sop,
    input  logic                 enq_eop,
    input  logic [    LEN_W-1:0] enq_len,
    input  logic [   PORT_W-1:0] enq_src_port,
    input  logic [    PRI_W-1:0] enq_pri,
    input  logic [  CLASS_W-1:0] enq_tc,
    input  logic [NUM_PORTS-1:0] enq_port_mask,
    input  logic                 enq_ect,
    input  logic                 enq_discard,

    // Cell links and appends
    output logic                     link_valid,
    output logic [       CELL_W-1:0] link_cell,
    output logic [       CELL_W-1:0] link_next,
    output logic                     app_valid,
    output logic [      QUEUE_W-1:0] app_queue,
    output logic [       NODE_W-1:0] app_node,
    output logic [$bits(desc_t)-1:0] app_desc,
    output logic [    NUM_PORTS-1:0] app_mask,
    output logic [    NUM_PORTS-1:0] app_marks,

    // Frees of dropped cells and partial chains
    output logic                   drop_valid,
    input  logic                   drop_ready,
    output logic [     CELL_W-1:0] drop_ptr,
    output logic [      TAG_W-1:0] drop_tag,
    output logic                   drop_charged,
    output logic                   chain_valid,
    input  logic                   chain_ready,
    output logic [     CELL_W-1:0] chain_head,
    output logic [PKT_CELLS_W-1:0] chain_cells,
    output logic [      TAG_W-1:0] chain_tag,

    // Releases, two lanes
    input logic [      1:0] discharge_valid,
    input logic [TAG_W-1:0] discharge_tag0,
    input logic [TAG_W-1:0] discharge_tag1,

    // Pops
    input logic                     done_valid,
    input logic [      QUEUE_W-1:0] done_queue,
    input logic [       NODE_W-1:0] done_node,
    input logic [$bits(desc_t)-1:0] done_desc,
    input logic [              2:0] done_tier,

    // Port state
    input  logic [NUM_PORTS-1:0] port_up,
    output logic [NUM_PORTS-1:0] adm_idle,

    // Live settings, one field per queue, group or port, queue 0 in the low bits
    input  logic [             OCC_W-1:0] egress_pool,
    input  logic [             OCC_W-1:0] ingress_pool,
    input  logic [  NUM_QUEUES*OCC_W-1:0] q_min,
    input  logic [NUM_QUEUES*ALPHA_W-1:0] q_alpha,
    input  logic [  NUM_QUEUES*OCC_W-1:0] ecn_kmin,
    input  logic [  NUM_QUEUES*OCC_W-1:0] ecn_kmax,
    input  logic [ NUM_QUEUES*PROB_W-1:0] ecn_pmax,
    input  logic [ NUM_QUEUES*PROB_W-1:0] ecn_slope,
    input  logic [        NUM_QUEUES-1:0] ecn_enable,
    input  logic [        NUM_QUEUES-1:0] ecn_drop,
    input  logic [NUM_GROUPS*ALPHA_W-1:0] g_alpha,
    input  logic [  NUM_GROUPS*OCC_W-1:0] g_headroom,
    input  logic [             IDS_W-1:0] mc_id_pool,
    input  logic [  NUM_GROUPS*IDS_W-1:0] g_mc_id_limit,
    input  logic [  NUM_GROUPS*IDS_W-1:0] g_mc_id_headroom,
    input  logic [NUM_PORTS*NUM_PRIS-1:0] lossless,
    input  logic                          commit,
    output logic [             OCC_W-1:0] egress_used,
    output logic [             OCC_W-1:0] ingress_used,
    output logic [             IDS_W-1:0] mc_ids_used,

    // Priority groups toward PFC
    output logic               arr_valid,
    output logic [GROUP_W-1:0] arr_group,
    output logic [  OCC_W-1:0] arr_shared,
    output logic [  OCC_W-1:0] arr_headroom,
    output logic [  OCC_W-1:0] arr_limit,
    output logic [  IDS_W-1:0] arr_ids,
    output logic [  IDS_W-1:0] arr_id_room,
    output logic [  IDS_W-1:0] arr_id_headroom,
    input  logic [GROUP_W-1:0] scan_group,
    output logic [  OCC_W-1:0] scan_shared,
    output logic [  OCC_W-1:0] scan_headroom,
    output logic [  OCC_W-1:0] scan_limit,
    output logic [  IDS_W-1:0] scan_ids,
    output logic [  IDS_W-1:0] scan_id_room,
    output logic [  IDS_W-1:0] scan_id_headroom,

    // Aging timestamp
    input logic [TS_W-1:0] age_now,

    // Replica ids
    input  logic [AVAILABLE_W-1:0] replica_available,
    output logic                   reserve_valid,
    output logic [            3:0] reserve_count,
    output logic                   cancel_valid,
    output logic [            3:0] cancel_count,

    // Per-queue events
    output logic                 dec_valid,
    output logic [  CLASS_W-1:0] dec_class,
    output logic [NUM_PORTS-1:0] dec_kept,
    output logic [NUM_PORTS-1:0] dec_threshold,
    output logic [NUM_PORTS-1:0] dec_lossless,
    output logic [NUM_PORTS-1:0] dec_stream,
    output logic [NUM_PORTS-1:0] dec_down,
    output logic [NUM_PORTS-1:0] dec_storm,
    output logic [    LEN_W-1:0] dec_len,
    output logic [NUM_PORTS-1:0] dec_ce,
    output logic                 fail_valid,
    output logic [  CLASS_W-1:0] fail_class,
    output logic [NUM_PORTS-1:0] fail_ports,
    output logic [    LEN_W-1:0] fail_len,

    // Storms
    input logic [NUM_QUEUES-1:0] storm,

    // Register block: mode, events and statistics
    input  logic [         1:0] mode,
    input  logic                init_done,
    input  logic [ QUEUE_W-1:0] stat_queue,
    input  logic [ GROUP_W-1:0] stat_group,
    input  logic                stat_q_mark_clear,
    input  logic                stat_g_mark_clear,
    output logic [ADM_EV_W-1:0] adm_event,
    output logic [   OCC_W-1:0] stat_q_resv,
    output logic [   OCC_W-1:0] stat_q_shared,
    output logic [   OCC_W-1:0] stat_g_resv,
    output logic [   OCC_W-1:0] stat_g_shared,
    output logic [   OCC_W-1:0] stat_g_headroom,
    output logic [   IDS_W-1:0] stat_g_ids,
    output logic [   IDS_W-1:0] stat_g_id_headroom,
    output logic [   OCC_W-1:0] stat_q_watermark,
    output logic [   OCC_W-1:0] stat_g_watermark,

    // Halves whose cell links take a write
    output logic [1:0] link_halves,

    // Second lane, tied off in the one-lane build
    input  logic                     enq_valid_l1,
    output logic                     enq_ready_l1,
    input  logic [       CELL_W-1:0] enq_cell_l1,
    input  logic                     enq_sop_l1,
    input  logic                     enq_eop_l1,
    input  logic [        LEN_W-1:0] enq_len_l1,
    input  logic [       PORT_W-1:0] enq_src_port_l1,
    input  logic [        PRI_W-1:0] enq_pri_l1,
    input  logic [      CLASS_W-1:0] enq_tc_l1,
    input  logic [    NUM_PORTS-1:0] enq_port_mask_l1,
    input  logic                     enq_ect_l1,
    input  logic                     enq_discard_l1,
    output logic                     link_valid_l1,
    output logic [       CELL_W-1:0] link_cell_l1,
    output logic [       CELL_W-1:0] link_next_l1,
    output logic [              1:0] link_halves_l1,
    output logic                     app_valid_l1,
    output logic [      QUEUE_W-1:0] app_queue_l1,
    output logic [       NODE_W-1:0] app_node_l1,
    output logic [$bits(desc_t)-1:0] app_desc_l1,
    output logic [    NUM_PORTS-1:0] app_mask_l1,
    output logic [    NUM_PORTS-1:0] app_marks_l1,
    output logic                     drop_valid_l1,
    input  logic                     drop_ready_l1,
    output logic [       CELL_W-1:0] drop_ptr_l1,
    output logic [        TAG_W-1:0] drop_tag_l1,
    output logic                     drop_charged_l1,
    input  logic [              1:0] discharge_valid_hi,
    input  logic [        TAG_W-1:0] discharge_tag2,
    input  logic [        TAG_W-1:0] discharge_tag3,
    output logic                     arr_valid_l1,
    output logic [      GROUP_W-1:0] arr_group_l1,
    output logic [        OCC_W-1:0] arr_shared_l1,
    output logic [        OCC_W-1:0] arr_headroom_l1,
    output logic [        OCC_W-1:0] arr_limit_l1,
    output logic [        IDS_W-1:0] arr_ids_l1,
    output logic [        IDS_W-1:0] arr_id_room_l1,
    output logic [        IDS_W-1:0] arr_id_headroom_l1,
    output logic                     reserve_valid_l1,
    output logic [              3:0] reserve_count_l1,
    output logic                     cancel_valid_l1,
    output logic [              3:0] cancel_count_l1,
    output logic                     dec_valid_l1,
    output logic [      CLASS_W-1:0] dec_class_l1,
    output logic [    NUM_PORTS-1:0] dec_kept_l1,
    output logic [    NUM_PORTS-1:0] dec_threshold_l1,
    output logic [    NUM_PORTS-1:0] dec_lossless_l1,
    output logic [    NUM_PORTS-1:0] dec_stream_l1,
    output logic [    NUM_PORTS-1:0] dec_down_l1,
    output logic [    NUM_PORTS-1:0] dec_storm_l1,
    output logic [        LEN_W-1:0] dec_len_l1,
    output logic [    NUM_PORTS-1:0] dec_ce_l1,
    output logic                     fail_valid_l1,
    output logic [      CLASS_W-1:0] fail_class_l1,
    output logic [    NUM_PORTS-1:0] fail_ports_l1,
    output logic [        LEN_W-1:0] fail_len_l1,
    output logic [     ADM_EV_W-1:0] adm_event_l1,

    // Second half, tied off in the one-lane build
    output logic                     chain_valid_h1,
    input  logic                     chain_ready_h1,
    output logic [       CELL_W-1:0] chain_head_h1,
    output logic [  PKT_CELLS_W-1:0] chain_cells_h1,
    output logic [        TAG_W-1:0] chain_tag_h1,
    input  logic                     done_valid_h1,
    input  logic [      QUEUE_W-1:0] done_queue_h1,
    input  logic [       NODE_W-1:0] done_node_h1,
    input  logic [$bits(desc_t)-1:0] done_desc_h1,
    input  logic [              2:0] done_tier_h1
);

  ltm_link_if link[LANES] ();
  ltm_release_if drop_rel[LANES] ();
  ltm_chain_if chain[HALVES] ();
  ltm_discharge_if discharge ();
  ltm_queue_if queue[HALVES] ();
  ltm_port_if port ();
  ltm_thresh_if thresh ();
  ltm_pfc_if pfc ();
  ltm_age_if age ();
  ltm_replica_if replica ();
  ltm_qevent_if qevent[LANES] ();
  ltm_wd_if wd ();
  ltm_cfg_if cfg ();

  // Enqueue lanes, the second one only in the two-lane build
  logic  [LANES-1:0]                lane_enq_valid;
  logic  [LANES-1:0]                lane_enq_ready;
  cell_t [LANES-1:0]                lane_enq_cell;
  logic  [LANES-1:0]                lane_enq_sop;
  logic  [LANES-1:0]                lane_enq_eop;
  logic  [LANES-1:0][    LEN_W-1:0] lane_enq_len;
  port_t [LANES-1:0]                lane_enq_src_port;
  logic  [LANES-1:0][    PRI_W-1:0] lane_enq_pri;
  logic  [LANES-1:0][  CLASS_W-1:0] lane_enq_tc;
  logic  [LANES-1:0][NUM_PORTS-1:0] lane_enq_port_mask;
  logic  [LANES-1:0]                lane_enq_ect;
  logic  [LANES-1:0]                lane_enq_discard;

  assign lane_enq_valid[0]     = enq_valid;
  assign enq_ready             = lane_enq_ready[0];
  assign lane_enq_cell[0]      = enq_cell;
  assign lane_enq_sop[0]       = enq_sop;
  assign lane_enq_eop[0]       = enq_eop;
  assign lane_enq_len[0]       = enq_len;
  assign lane_enq_src_port[0]  = enq_src_port;
  assign lane_enq_pri[0]       = enq_pri;
  assign lane_enq_tc[0]        = enq_tc;
  assign lane_enq_port_mask[0] = enq_port_mask;
  assign lane_enq_ect[0]       = enq_ect;
  assign lane_enq_discard[0]   = enq_discard;

  ltm_admission u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (lane_enq_valid),
      .enq_ready    (lane_enq_ready),
      .enq_cell     (lane_enq_cell),
      .enq_sop      (lane_enq_sop),
      .enq_eop      (lane_enq_eop),
      .enq_len      (lane_enq_len),
      .enq_src_port (lane_enq_src_port),
      .enq_pri      (lane_enq_pri),
      .enq_tc       (lane_enq_tc),
      .enq_port_mask(lane_enq_port_mask),
      .enq_ect      (lane_enq_ect),
      .enq_discard  (lane_enq_discard),
      .link         (link),
      .drop_rel     (drop_rel),
      .chain        (chain),
      .discharge    (discharge),
      .queue        (queue),
      .port         (port),
      .thresh       (thresh),
      .pfc          (pfc),
      .age          (age),
      .replica      (replica),
      .qevent       (qevent),
      .wd           (wd),
      .cfg          (cfg)
  );

  // Links and appends of lane 0
  assign link_valid = link[0].link_valid;
  assign link_cell = link[0].link_cell;
  assign link_next = link[0].link_next;
  assign link_halves = 2'(link[0].link_halves);
  assign app_valid = link[0].app_valid;
  assign app_queue = link[0].app_queue;
  assign app_node = link[0].app_node;
  assign app_desc = link[0].app_desc;
  assign app_mask = link[0].app_mask;
  assign app_marks = link[0].app_marks;

  // Frees of lane 0 and chains of half 0
  assign drop_valid = drop_rel[0].valid;
  assign drop_rel[0].ready = drop_ready;
  assign drop_ptr = drop_rel[0].ptr;
  assign drop_tag = drop_rel[0].tag;
  assign drop_charged = drop_rel[0].charged;
  assign drop_rel[0].mcast_hold = 1'b0;
  assign chain_valid = chain[0].valid;
  assign chain[0].ready = chain_ready;
  assign chain_head = chain[0].head;
  assign chain_cells = chain[0].cells;
  assign chain_tag = chain[0].tag;

  // Releases: egress lanes first, then the internal releases
  assign discharge.valid[1:0] = discharge_valid;
  assign discharge.tag[0] = discharge_tag0;
  assign discharge.tag[1] = discharge_tag1;

  // Pops of half 0
  assign queue[0].done_valid = done_valid;
  assign queue[0].done_queue = done_queue;
  assign queue[0].done_node = done_node;
  assign queue[0].done_desc = done_desc;
  assign queue[0].done_tier = tier_e'(done_tier);

  // Ports
  assign port.up = port_up;
  assign adm_idle = port.adm_idle;

  // Settings
  assign thresh.egress_pool = egress_pool;
  assign thresh.ingress_pool = ingress_pool;
  assign thresh.ecn_enable = ecn_enable;
  assign thresh.ecn_drop = ecn_drop;
  assign thresh.mc_id_pool = mc_id_pool;
  assign thresh.commit = commit;
  assign egress_used = thresh.egress_used;
  assign ingress_used = thresh.ingress_used;
  assign mc_ids_used = thresh.mc_ids_used;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    assign thresh.q_min[q] = q_min[q*OCC_W+:OCC_W];
    assign thresh.q_alpha[q] = q_alpha[q*ALPHA_W+:ALPHA_W];
    assign thresh.ecn_kmin[q] = ecn_kmin[q*OCC_W+:OCC_W];
    assign thresh.ecn_kmax[q] = ecn_kmax[q*OCC_W+:OCC_W];
    assign thresh.ecn_pmax[q] = ecn_pmax[q*PROB_W+:PROB_W];
    assign thresh.ecn_slope[q] = ecn_slope[q*PROB_W+:PROB_W];
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    assign thresh.g_alpha[g] = g_alpha[g*ALPHA_W+:ALPHA_W];
    assign thresh.g_headroom[g] = g_headroom[g*OCC_W+:OCC_W];
    assign thresh.g_hyst[g] = '0;
    assign thresh.g_mc_id_limit[g] = g_mc_id_limit[g*IDS_W+:IDS_W];
    assign thresh.g_mc_id_headroom[g] = g_mc_id_headroom[g*IDS_W+:IDS_W];
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign thresh.lossless[p] = lossless[p*NUM_PRIS+:NUM_PRIS];
    assign thresh.pfc_quanta[p] = '0;
    assign thresh.pfc_refresh[p] = '0;
  end

  // PFC arrival of lane 0 and the scan
  assign arr_valid = pfc.arr_valid[0];
  assign arr_group = pfc.arr_group[0];
  assign arr_shared = pfc.arr_shared[0];
  assign arr_headroom = pfc.arr_headroom[0];
  assign arr_limit = pfc.arr_limit[0];
  assign arr_ids = pfc.arr_ids[0];
  assign arr_id_room = pfc.arr_id_room[0];
  assign arr_id_headroom = pfc.arr_id_headroom[0];
  assign pfc.scan_group = scan_group;
  assign scan_shared = pfc.scan_shared;
  assign scan_headroom = pfc.scan_headroom;
  assign scan_limit = pfc.scan_limit;
  assign scan_ids = pfc.scan_ids;
  assign scan_id_room = pfc.scan_id_room;
  assign scan_id_headroom = pfc.scan_id_headroom;

  assign age.now = age_now;

  // Replica ids of lane 0
  assign replica.available = replica_available;
  assign reserve_valid = replica.reserve_valid[0];
  assign reserve_count = replica.reserve_count[0];
  assign cancel_valid = replica.cancel_valid[0];
  assign cancel_count = replica.cancel_count[0];

  // Events of lane 0
  assign dec_valid = qevent[0].dec_valid;
  assign dec_class = qevent[0].dec_class;
  assign dec_kept = qevent[0].dec_kept;
  assign dec_threshold = qevent[0].dec_threshold;
  assign dec_lossless = qevent[0].dec_lossless;
  assign dec_stream = qevent[0].dec_stream;
  assign dec_down = qevent[0].dec_down;
  assign dec_storm = qevent[0].dec_storm;
  assign dec_len = qevent[0].dec_len;
  assign dec_ce = qevent[0].dec_ce;
  assign fail_valid = qevent[0].fail_valid;
  assign fail_class = qevent[0].fail_class;
  assign fail_ports = qevent[0].fail_ports;
  assign fail_len = qevent[0].fail_len;

  assign wd.storm = storm;

  // Register block
  assign cfg.mode = breakout_e'(mode);
  assign cfg.init_done = init_done;
  assign cfg.stat_queue = stat_queue;
  assign cfg.stat_group = stat_group;
  assign cfg.stat_q_mark_clear = stat_q_mark_clear;
  assign cfg.stat_g_mark_clear = stat_g_mark_clear;
  assign adm_event = cfg.adm_event[0];
  assign stat_q_resv = cfg.stat_q_resv;
  assign stat_q_shared = cfg.stat_q_shared;
  assign stat_g_resv = cfg.stat_g_resv;
  assign stat_g_shared = cfg.stat_g_shared;
  assign stat_g_headroom = cfg.stat_g_headroom;
  assign stat_g_ids = cfg.stat_g_ids;
  assign stat_g_id_headroom = cfg.stat_g_id_headroom;
  assign stat_q_watermark = cfg.stat_q_watermark;
  assign stat_g_watermark = cfg.stat_g_watermark;

  if (LANES > 1) begin : g_second
    // Enqueue, links and appends of lane 1
    assign lane_enq_valid[1]      = enq_valid_l1;
    assign enq_ready_l1           = lane_enq_ready[1];
    assign lane_enq_cell[1]       = enq_cell_l1;
    assign lane_enq_sop[1]        = enq_sop_l1;
    assign lane_enq_eop[1]        = enq_eop_l1;
    assign lane_enq_len[1]        = enq_len_l1;
    assign lane_enq_src_port[1]   = enq_src_port_l1;
    assign lane_enq_pri[1]        = enq_pri_l1;
    assign lane_enq_tc[1]         = enq_tc_l1;
    assign lane_enq_port_mask[1]  = enq_port_mask_l1;
    assign lane_enq_ect[1]        = enq_ect_l1;
    assign lane_enq_discard[1]    = enq_discard_l1;

    assign link_valid_l1          = link[1].link_valid;
    assign link_cell_l1           = link[1].link_cell;
    assign link_next_l1           = link[1].link_next;
    assign link_halves_l1         = link[1].link_halves;
    assign app_valid_l1           = link[1].app_valid;
    assign app_queue_l1           = link[1].app_queue;
    assign app_node_l1            = link[1].app_node;
    assign app_desc_l1            = link[1].app_desc;
    assign app_mask_l1            = link[1].app_mask;
    assign app_marks_l1           = link[1].app_marks;

    // Frees of lane 1 and chains of half 1
    assign drop_valid_l1          = drop_rel[1].valid;
    assign drop_rel[1].ready      = drop_ready_l1;
    assign drop_ptr_l1            = drop_rel[1].ptr;
    assign drop_tag_l1            = drop_rel[1].tag;
    assign drop_charged_l1        = drop_rel[1].charged;
    assign drop_rel[1].mcast_hold = 1'b0;
    assign chain_valid_h1         = chain[1].valid;
    assign chain[1].ready         = chain_ready_h1;
    assign chain_head_h1          = chain[1].head;
    assign chain_cells_h1         = chain[1].cells;
    assign chain_tag_h1           = chain[1].tag;

    // Releases: egress lanes in slots 0 and 1, internal releases in 2 and 3
    assign discharge.valid[3:2]   = discharge_valid_hi;
    assign discharge.tag[2]       = discharge_tag2;
    assign discharge.tag[3]       = discharge_tag3;

    // Pops of half 1
    assign queue[1].done_valid    = done_valid_h1;
    assign queue[1].done_queue    = done_queue_h1;
    assign queue[1].done_node     = done_node_h1;
    assign queue[1].done_desc     = done_desc_h1;
    assign queue[1].done_tier     = tier_e'(done_tier_h1);

    // PFC arrival, replica ids and events of lane 1
    assign arr_valid_l1           = pfc.arr_valid[1];
    assign arr_group_l1           = pfc.arr_group[1];
    assign arr_shared_l1          = pfc.arr_shared[1];
    assign arr_headroom_l1        = pfc.arr_headroom[1];
    assign arr_limit_l1           = pfc.arr_limit[1];
    assign arr_ids_l1             = pfc.arr_ids[1];
    assign arr_id_room_l1         = pfc.arr_id_room[1];
    assign arr_id_headroom_l1     = pfc.arr_id_headroom[1];
    assign reserve_valid_l1       = replica.reserve_valid[1];
    assign reserve_count_l1       = replica.reserve_count[1];
    assign cancel_valid_l1        = replica.cancel_valid[1];
    assign cancel_count_l1        = replica.cancel_count[1];
    assign dec_valid_l1           = qevent[1].dec_valid;
    assign dec_class_l1           = qevent[1].dec_class;
    assign dec_kept_l1            = qevent[1].dec_kept;
    assign dec_threshold_l1       = qevent[1].dec_threshold;
    assign dec_lossless_l1        = qevent[1].dec_lossless;
    assign dec_stream_l1          = qevent[1].dec_stream;
    assign dec_down_l1            = qevent[1].dec_down;
    assign dec_storm_l1           = qevent[1].dec_storm;
    assign dec_len_l1             = qevent[1].dec_len;
    assign dec_ce_l1              = qevent[1].dec_ce;
    assign fail_valid_l1          = qevent[1].fail_valid;
    assign fail_class_l1          = qevent[1].fail_class;
    assign fail_ports_l1          = qevent[1].fail_ports;
    assign fail_len_l1            = qevent[1].fail_len;
    assign adm_event_l1           = cfg.adm_event[1];
  end else begin : g_no_second
    // The second lane and half are absent
    assign enq_ready_l1 = 1'b0;
    assign link_valid_l1 = 1'b0;
    assign link_cell_l1 = '0;
    assign link_next_l1 = '0;
    assign link_halves_l1 = '0;
    assign app_valid_l1 = 1'b0;
    assign app_queue_l1 = '0;
    assign app_node_l1 = '0;
    assign app_desc_l1 = '0;
    assign app_mask_l1 = '0;
    assign app_marks_l1 = '0;
    assign drop_valid_l1 = 1'b0;
    assign drop_ptr_l1 = '0;
    assign drop_tag_l1 = '0;
    assign drop_charged_l1 = 1'b0;
    assign chain_valid_h1 = 1'b0;
    assign chain_head_h1 = '0;
    assign chain_cells_h1 = '0;
    assign chain_tag_h1 = '0;
    assign arr_valid_l1 = 1'b0;
    assign arr_group_l1 = '0;
    assign arr_shared_l1 = '0;
    assign arr_headroom_l1 = '0;
    assign arr_limit_l1 = '0;
    assign arr_ids_l1 = '0;
    assign arr_id_room_l1 = '0;
    assign arr_id_headroom_l1 = '0;
    assign reserve_valid_l1 = 1'b0;
    assign reserve_count_l1 = '0;
    assign cancel_valid_l1 = 1'b0;
    assign cancel_count_l1 = '0;
    assign dec_valid_l1 = 1'b0;
    assign dec_class_l1 = '0;
    assign dec_kept_l1 = '0;
    assign dec_threshold_l1 = '0;
    assign dec_lossless_l1 = '0;
    assign dec_stream_l1 = '0;
    assign dec_down_l1 = '0;
    assign dec_storm_l1 = '0;
    assign dec_len_l1 = '0;
    assign dec_ce_l1 = '0;
    assign fail_valid_l1 = 1'b0;
    assign fail_class_l1 = '0;
    assign fail_ports_l1 = '0;
    assign fail_len_l1 = '0;
    assign adm_event_l1 = '0;
  end

endmodule
