// Queue checks of the replicas of one multicast packet, one per port, each on its own
// queue's counts after this cycle. A replica is all shared, so each check is the whole
// case of the unicast queue check. Both outcomes of each queue's borrow are compared in
// parallel and only a select follows, so these checks sit beside the unicast ones in S2.
// The egress free count is also compared with 1 to 8 times the packet, which tells the
// decision how many replicas the egress pool takes. All these compares take the free count
// before this cycle's departures, like the dynamic limits: it can only keep fewer replicas
// than an exact count, and it keeps the reversal and pop terms off the sums behind them.
module ltm_adm_mcast_check
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
#(
    parameter int unsigned FORWARDS = 1
) (
    input logic        [PKT_CELLS_W-1:0] cells,
    input pool_cells_t [  NUM_PORTS-1:0] replica_cells,
    input alpha_t                        q_alpha      [NUM_PORTS],
    input occ_t                     egress_pool,

    // Counts of the queue of each port now, cells leaving this cycle and the charge landing
    input occ_t                   q_shared    [NUM_PORTS],
    input logic [  PKT_CELLS_W:0] q_leave     [NUM_PORTS],
    input logic [   FORWARDS-1:0][PKT_CELLS_W-1:0] q_add_shared[NUM_PORTS],

    // Egress pool use now and the charges landing this cycle
    input occ_t                   egress_use,
    input logic [   FORWARDS-1:0][PKT_CELLS_W+3:0] egress_add,

    // Undecided packet of the same cycle on the lane before, at its largest charge
    input logic [  NUM_PORTS-1:0][PKT_CELLS_W-1:0] pair_cells,
    input logic [PKT_CELLS_W+3:0] pair_egress,

    output logic [NUM_PORTS-1:0] queue_ok,
    output logic [NUM_PORTS-1:0] replica_fits
);

  localparam int unsigned WIDE_W = OCC_W + 16;
  localparam int unsigned ALPHA_ONE = 7;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic logic under_limit(input alpha_t code, input wide_t free, input wide_t count);
    if (code > ALPHA_MAX) return 1'b1;
    return (count <<< ALPHA_ONE) <= (free <<< code);
  endfunction

  // Free count, the sum the unicast limits use
  wide_t n;
  wide_t ea;
  wide_t egress_limit_free;
  logic  free_ok;

  always_comb begin
    ea = wide_t'(pair_egress);
    for (int unsigned f = 0; f < FORWARDS; f++) begin
      ea = ea + wide_t'(egress_add[f]);
    end
  end

  assign n = wide_t'(cells);
  assign egress_limit_free = wide_t'(egress_pool) - wide_t'(egress_use) - ea;
  assign free_ok = n <= egress_limit_free;

  // Bit r: r + 1 replicas fit in the egress pool
  always_comb begin
    for (int unsigned r = 0; r < NUM_PORTS; r++) begin
      replica_fits[r] = wide_t'(replica_cells[r]) <= egress_limit_free;
    end
  end

  // Per port, index 1 where the leaving cells exceed the shared count
  logic borrow  [NUM_PORTS];
  logic limit_ok[NUM_PORTS] [2];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      wide_t qs;
      wide_t ql;
      wide_t qas;
      qs = wide_t'(q_shared[p]);
      ql = wide_t'(q_leave[p]);
      qas = wide_t'(pair_cells[p]);
      for (int unsigned f = 0; f < FORWARDS; f++) begin
        qas = qas + wide_t'(q_add_shared[p][f]);
      end
      borrow[p] = q_shared[p] < occ_t'(q_leave[p]);
      limit_ok[p][0] = under_limit(q_alpha[p], egress_limit_free, qs - ql + qas + n);
      limit_ok[p][1] = under_limit(q_alpha[p], egress_limit_free, qas + n);
      queue_ok[p] = limit_ok[p][borrow[p]] && free_ok;
    end
  end

endmodule
