// Input skid and S1 of one admission lane. A beat is parsed as it leaves the skid: we find
// its queue, group and ports, the drop causes of a first beat and its settings from the live
// set, and start one ECN ramp per port from the cell count of the queue of its class there.
// The S1 register holds the beat and its ramps until S2 takes them.
module ltm_adm_parse
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Enqueue stream
    input  logic                  enq_valid,
    output logic                  enq_ready,
    // Skid room of this lane, and of every lane, since the lanes accept together
    output logic                  skid_ready,
    input  logic                  lanes_ready,
    input  logic                  row_valid,
    input  cell_t                 enq_cell,
    input  logic                  enq_sop,
    input  logic                  enq_eop,
    input  logic  [    LEN_W-1:0] enq_len,
    input  port_t                 enq_src_port,
    input  logic  [    PRI_W-1:0] enq_pri,
    input  logic  [  CLASS_W-1:0] enq_tc,
    input  logic  [NUM_PORTS-1:0] enq_port_mask,
    input  logic                  enq_ect,
    input  logic                  enq_discard,

    // Port state and the live settings
    input logic   [ NUM_PORTS-1:0] port_up,
    input occ_t                    egress_pool,
    input occ_t                    ingress_pool,
    input occ_t                    q_min           [NUM_QUEUES],
    input alpha_t                  q_alpha         [NUM_QUEUES],
    input occ_t                    ecn_kmin        [NUM_QUEUES],
    input occ_t                    ecn_kmax        [NUM_QUEUES],
    input prob_t                   ecn_pmax        [NUM_QUEUES],
    input prob_t                   ecn_slope       [NUM_QUEUES],
    input logic   [NUM_QUEUES-1:0] ecn_enable,
    input logic   [NUM_QUEUES-1:0] ecn_drop,
    input alpha_t                  g_alpha         [NUM_GROUPS],
    input occ_t                    g_headroom      [NUM_GROUPS],
    input ids_t                    mc_id_pool,
    input ids_t                    g_mc_id_limit   [NUM_GROUPS],
    input ids_t                    g_mc_id_headroom[NUM_GROUPS],
    input logic   [  NUM_PRIS-1:0] lossless        [ NUM_PORTS],

    // Ports of the first beats in parse and S1 that can still be admitted, and the cell
    // counts of the parsed beat's class on every port for its ramps
    output logic [  NUM_PORTS-1:0] pending_ports,
    output logic [NUM_CLASSES-1:0] ramp_class_sel,
    input  occ_t [NUM_PORTS-1:0]   ramp_counts,

    // S1 register
    input  logic         s2_ready,
    output logic         s1_valid,
    output parsed_beat_t s1,
    output ramps_t       s1_ramps
);

  // Input skid, closed until the cell pool has finished its sweep
  logic      accept_en;
  logic      in_ready;
  logic      raw_row;
  logic      raw_live;
  logic      raw_valid;
  logic      raw_ready;
  raw_beat_t raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_en <= 1'b0;
    end else begin
      accept_en <= init_done;
    end
  end

  assign skid_ready = in_ready;
  assign enq_ready = rst_n && accept_en && lanes_ready;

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
      enq_beat.ect       = enq_ect;
      enq_beat.discard   = enq_discard;
    end
  end

  // The skid and S1 of every lane take a row whenever any lane offers a beat, an empty one
  // where this lane has none. So all lanes hold the same rows and advance together, and two
  // beats accepted in one cycle are decided in one cycle.
  ltm_skid #(
      .WIDTH($bits(raw_beat_t) + 1)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_valid && accept_en && (LANES == 1 || lanes_ready)),
      .in_ready (in_ready),
      .in_data  ({enq_valid, enq_beat}),
      .out_valid(raw_row),
      .out_ready(raw_ready),
      .out_data ({raw_live, raw})
  );

  assign raw_valid = raw_row && raw_live;

  // Ports that are down leave a multicast mask here, and a packet with one port left goes on
  // as unicast
  parsed_beat_t                 parsed;
  logic         [NUM_PORTS-1:0] up_ports;
  logic         [NUM_PORTS-1:0] addressed;
  logic                         fanout;
  port_t                        mask_port;
  group_t                       parsed_group;
  ramps_t                       parsed_ramps;

  assign up_ports  = raw.port_mask & port_up;
  assign addressed = (up_ports != '0) ? up_ports : raw.port_mask;
  assign fanout    = (up_ports & (up_ports - 1'b1)) != '0;

  always_comb begin
    mask_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (addressed[p]) mask_port = port_t'(p);
    end
  end

  assign parsed_group = {raw.src_port, raw.pri};

  // Fields and drop causes
  always_comb begin
    parsed                         = '0;
    parsed.ptr                     = raw.ptr;
    parsed.sop                     = raw.sop;
    parsed.eop                     = raw.eop;
    parsed.dest                    = {mask_port, raw.tc};
    parsed.ports                   = addressed;
    parsed.down                    = raw.port_mask & ~port_up;
    parsed.mcast                   = fanout;
    parsed.class_sel[raw.tc]       = 1'b1;
    parsed.src_port                = raw.src_port;
    parsed.pri                     = raw.pri;
    parsed.len                     = raw.len;
    parsed.cells                   = cells_of_len(raw.len);
    for (int unsigned r = 0; r < NUM_PORTS; r++) begin
      parsed.replica_cells[r] = pool_cells_t'(parsed.cells) * pool_cells_t'(r + 1);
    end
    parsed.ect                     = raw.ect;
    parsed.dest_sel[parsed.dest]   = 1'b1;
    parsed.group_sel[parsed_group] = 1'b1;
    if (raw.sop) begin
      if (LANES > 1 && lane_of_port(raw.src_port) != lane_t'(LANE)) begin
        parsed.drop_event[EV_WRONG_LANE] = 1'b1;
      end else if (raw.len == '0 || raw.len > LEN_W'(MAX_PKT_BYTES)) begin
        parsed.drop_event[EV_BAD_LEN] = 1'b1;
      end else if (raw.port_mask == '0) begin
        parsed.drop_event[EV_EMPTY_MASK] = 1'b1;
      end else if (up_ports == '0) begin
        parsed.drop_event[EV_PORT_DOWN] = 1'b1;
      end else if (raw.discard) begin
        parsed.drop_event[EV_DISCARD] = 1'b1;
      end
    end

    // Settings from the live set, read as the beat enters S1
    parsed.setting.q_min        = q_min[parsed.dest];
    parsed.setting.q_alpha      = q_alpha[parsed.dest];
    parsed.setting.g_alpha      = g_alpha[parsed_group];
    parsed.setting.g_headroom   = g_headroom[parsed_group];
    parsed.setting.lossless     = lossless[raw.src_port][raw.pri];
    parsed.setting.egress_pool  = egress_pool;
    parsed.setting.ingress_pool = ingress_pool;
    parsed.setting.id_limit     = g_mc_id_limit[parsed_group];
    parsed.setting.id_headroom  = g_mc_id_headroom[parsed_group];
    parsed.setting.id_pool      = mc_id_pool;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      queue_t q;
      q = {port_t'(p), raw.tc};
      parsed.mc_alpha[p]              = q_alpha[q];
      parsed.setting.ecn[p].kmin      = ecn_kmin[q];
      parsed.setting.ecn[p].kmax      = ecn_kmax[q];
      parsed.setting.ecn[p].pmax      = ecn_pmax[q];
      parsed.setting.ecn[p].slope     = ecn_slope[q];
      parsed.setting.ecn[p].enable    = ecn_enable[q];
      parsed.setting.ecn[p].drop      = ecn_drop[q];
    end

    // Multicast takes no queue minimum
    if (fanout) begin
      parsed.setting.q_min = '0;
    end
  end

  assign ramp_class_sel = parsed.class_sel;
  assign parsed_ramps   = ramps_of(ramp_counts, parsed.setting.ecn);

  // S1 register
  logic s1_ready;
  logic s1_row;

  assign s1_ready  = !s1_row || s2_ready;
  assign raw_ready = s1_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_row   <= 1'b0;
      s1_valid <= 1'b0;
    end else if (s1_ready) begin
      s1_row   <= raw_row;
      s1_valid <= raw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready) begin
      s1 <= parsed;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready) begin
      s1_ramps <= parsed_ramps;
    end
  end

  // Idle report
  assign pending_ports = admissible_ports(
      raw_valid, parsed.sop, parsed.drop_event, parsed.ports
  ) | admissible_ports(
      s1_valid, s1.sop, s1.drop_event, s1.ports
  );

endmodule
