// Threshold check of one first beat on the counts its decision will see.
// We form the counts after this cycle for both outcomes of each borrow, the way the counters
// apply them, and check the shared part for both cases of the reserved split (whole packet
// shared, or part reserved). Every compare is one multi-operand sum of counter reads and
// forwarded terms followed by a magnitude compare, and only selects come after them.
module ltm_adm_check
  import ltm_pkg::*;
#(
    // Charges landing this cycle, one per decision made in the cycle
    parameter int unsigned FORWARDS = 1
) (
    // Packet and the settings it was parsed with
    input logic   [PKT_CELLS_W-1:0] cells,
    input occ_t                     q_min,
    input alpha_t                   q_alpha,
    input alpha_t                   g_alpha,
    input occ_t                     g_headroom_size,
    input logic                     lossless,
    input occ_t                     egress_pool,
    input occ_t                     ingress_pool,

    // Queue and group counts now, cells leaving this cycle and the charge landing
    input occ_t                                  q_resv,
    input occ_t                                  q_shared,
    input logic [PKT_CELLS_W:0]                  q_leave,
    input logic [ FORWARDS-1:0][PKT_CELLS_W-1:0] q_add_resv,
    input logic [ FORWARDS-1:0][PKT_CELLS_W-1:0] q_add_shared,
    input occ_t                                  g_shared,
    input occ_t                                  g_headroom,
    input logic [PKT_CELLS_W:0]                  g_leave,
    input logic [ FORWARDS-1:0][PKT_CELLS_W-1:0] g_add_shared,
    input logic [ FORWARDS-1:0][PKT_CELLS_W-1:0] g_add_headroom,

    // Pool use now, the charge landing and the shared cells leaving this cycle. The egress
    // terms cover every queue of a multicast packet.
    input occ_t                                    egress_use,
    input logic [   FORWARDS-1:0][PKT_CELLS_W+3:0] egress_add,
    input logic [PKT_CELLS_W+3:0]                  egress_leave,
    input occ_t                                    ingress_use,
    input logic [   FORWARDS-1:0][PKT_CELLS_W-1:0] ingress_add,
    input logic [  PKT_CELLS_W:0]                  ingress_leave,

    // Undecided packet of the same cycle on the lane before, at its largest charge: its
    // cells where it names this queue, and its egress and ingress pool charges. With
    // pair_resv the queue minimum's split also takes its cells as reserved, which is the
    // case of that packet admitted into this queue.
    input logic [PKT_CELLS_W-1:0] pair_cells,
    input logic                   pair_resv,
    input logic [PKT_CELLS_W+3:0] pair_egress,
    input logic [PKT_CELLS_W-1:0] pair_ingress,

    output logic                   fits,
    output logic [PKT_CELLS_W-1:0] resv,
    output logic [PKT_CELLS_W-1:0] over,
    output logic                   headroom,
    output logic                   group_fits,
    output occ_t                   seen_g_shared,
    output occ_t                   seen_g_headroom,
    output occ_t                   seen_ingress_use
);

  // Signed and wide enough for a free count shifted by the largest alpha code
  localparam int unsigned WIDE_W = OCC_W + 16;
  localparam int unsigned ALPHA_ONE = 7;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Counter reads and forwarded terms, widened
  wide_t n;
  wide_t min_size;
  wide_t qr;
  wide_t qs;
  wide_t ql;
  wide_t qar;
  wide_t qas;
  wide_t gs;
  wide_t gh;
  wide_t gl;
  wide_t gas;
  wide_t gah;
  wide_t room_size;
  wide_t pc;
  wide_t qaf;
  wide_t qsf;
  wide_t ea;
  wide_t ia;

  always_comb begin
    qaf = '0;
    qsf = '0;
    gas = '0;
    gah = '0;
    ea  = wide_t'(pair_egress);
    ia  = wide_t'(pair_ingress);
    for (int unsigned f = 0; f < FORWARDS; f++) begin
      qaf = qaf + wide_t'(q_add_resv[f]);
      qsf = qsf + wide_t'(q_add_shared[f]);
      gas = gas + wide_t'(g_add_shared[f]);
      gah = gah + wide_t'(g_add_headroom[f]);
      ea  = ea + wide_t'(egress_add[f]);
      ia  = ia + wide_t'(ingress_add[f]);
    end
  end

  assign pc        = wide_t'(pair_cells);
  assign qar       = pair_resv ? qaf + pc : qaf;
  assign qas       = qsf + pc;
  assign n         = wide_t'(cells);
  assign min_size  = wide_t'(q_min);
  assign qr        = wide_t'(q_resv);
  assign qs        = wide_t'(q_shared);
  assign ql        = wide_t'(q_leave);
  assign gs        = wide_t'(g_shared);
  assign gh        = wide_t'(g_headroom);
  assign gl        = wide_t'(g_leave);
  assign room_size = wide_t'(g_headroom_size);

  // Counts after this cycle, index 1 where the leaving cells exceed the first count
  logic  q_borrow;
  logic  g_borrow;
  wide_t q_resv_after  [2];
  wide_t q_shared_after[2];
  wide_t g_shared_after[2];
  wide_t g_head_after  [2];

  assign q_borrow = q_shared < occ_t'(q_leave);
  assign g_borrow = g_headroom < occ_t'(g_leave);

  assign q_resv_after[0] = qr + qar;
  assign q_resv_after[1] = qr + qs - ql + qar;
  assign q_shared_after[0] = qs - ql + qas;
  assign q_shared_after[1] = qas;
  assign g_shared_after[0] = gs + gas;
  assign g_shared_after[1] = gs + gh - gl + gas;
  assign g_head_after[0] = gh - gl + gah;
  assign g_head_after[1] = gah;

  // Free counts. The free checks are exact. The dynamic limits leave out this cycle's
  // departures, which would add a shift after a mux read, a min and a sum on the limit
  // path. So a limit can be up to (cells leaving in one cycle << c) >> 7 below the exact
  // one for one decision, which only drops a packet that an exact limit might admit.
  wide_t egress_free;
  wide_t ingress_free;
  wide_t egress_limit_free;
  wide_t ingress_limit_free;

  assign egress_free = wide_t'(egress_pool) - wide_t'(egress_use) - ea + wide_t'(egress_leave);
  assign ingress_free = wide_t'(ingress_pool) - wide_t'(ingress_use) - ia + wide_t'(ingress_leave);
  assign egress_limit_free = wide_t'(egress_pool) - wide_t'(egress_use) - ea;
  assign ingress_limit_free = wide_t'(ingress_pool) - wide_t'(ingress_use) - ia;

  // Count plus shared part against alpha x free, as count x 128 <= free x 2^code. A
  // negative free count fails, because the count always holds the shared part of at
  // least one cell here.
  function automatic logic under_limit(input alpha_t code, input wide_t free, input wide_t count);
    if (code > ALPHA_MAX) return 1'b1;
    return (count <<< ALPHA_ONE) <= (free <<< code);
  endfunction

  // Reserved split. Whole: no room left under the minimum, s = n. Part: s = n - room.
  // None: the minimum takes the whole packet, s = 0.
  wide_t room;
  logic  split_whole;
  logic  split_none;

  assign room = min_size - q_resv_after[q_borrow];
  assign split_whole = room <= 0;
  assign split_none = room >= n;

  // Checks, whole case by group borrow, part case by group and queue borrow
  logic queue_whole_ok[2];
  logic queue_part_ok;
  logic group_whole_ok[2];
  logic group_part_ok[2][2];
  logic head_whole_ok[2];
  logic head_part_ok[2][2];
  logic egress_whole_ok;
  logic egress_part_ok[2];
  logic ingress_whole_ok;
  logic ingress_part_ok[2];

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      queue_whole_ok[b]  = under_limit(q_alpha, egress_limit_free, q_shared_after[b] + n);
      group_whole_ok[b]  = under_limit(g_alpha, ingress_limit_free, g_shared_after[b] + n);
      head_whole_ok[b]   = g_head_after[b] + n <= room_size;
      egress_part_ok[b]  = n - min_size + q_resv_after[b] <= egress_free;
      ingress_part_ok[b] = n - min_size + q_resv_after[b] <= ingress_free;
      for (int unsigned qb = 0; qb < 2; qb++) begin
        group_part_ok[b][qb] = under_limit(g_alpha, ingress_limit_free,
                                           g_shared_after[b] + n - min_size + q_resv_after[qb]);
        head_part_ok[b][qb] = g_head_after[b] + n - min_size + q_resv_after[qb] <= room_size;
      end
    end
  end

  // The part case adds reserved and shared, which does not depend on the queue borrow. The
  // packet of the lane before counts once here.
  assign queue_part_ok = under_limit(
      q_alpha, egress_limit_free, qr + qs - ql + qaf + qsf + pc + n - min_size
  );
  assign egress_whole_ok = n <= egress_free;
  assign ingress_whole_ok = n <= ingress_free;

  // Outcome
  logic queue_ok;
  logic group_ok;
  logic head_ok;

  always_comb begin
    if (split_whole) begin
      queue_ok = queue_whole_ok[q_borrow] && egress_whole_ok;
      group_ok = group_whole_ok[g_borrow] && ingress_whole_ok;
      head_ok  = head_whole_ok[g_borrow];
    end else begin
      queue_ok = queue_part_ok && egress_part_ok[q_borrow];
      group_ok = group_part_ok[g_borrow][q_borrow] && ingress_part_ok[q_borrow];
      head_ok  = head_part_ok[g_borrow][q_borrow];
    end
  end

  always_comb begin
    if (split_none) begin
      resv = cells;
    end else if (split_whole) begin
      resv = '0;
    end else begin
      resv = PKT_CELLS_W'(unsigned'(room));
    end
  end

  assign over = cells - resv;

  always_comb begin
    fits = 1'b1;
    headroom = 1'b0;
    if (!split_none) begin
      if (lossless) begin
        fits = group_ok || head_ok;
        headroom = !group_ok;
      end else begin
        fits = queue_ok && group_ok;
      end
    end
  end

  // Group outcome alone, for a multicast packet, which is always split whole
  assign group_fits = split_none || group_ok || (lossless && head_ok);

  // Counts the decision sees, for the PFC arrival, with the packet of the lane before at its
  // largest charge
  assign seen_g_shared = occ_t'(g_shared_after[g_borrow]);
  assign seen_g_headroom = occ_t'(g_head_after[g_borrow]);
  assign seen_ingress_use = occ_t'(wide_t'(ingress_use) + ia - wide_t'(ingress_leave));

endmodule
