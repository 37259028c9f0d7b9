// Token buckets of the egress scheduler, one per queue or one per port.
// Each bucket holds bytes with 16 fraction bits and may go negative. Instead of adding
// RATE to every bucket in every cycle, we refill one bucket per cycle round robin with
// COUNT x RATE, capped at its BURST, so the long-run rate is exact and a bucket lags the
// ideal one by less than one refill. Returned lengths are charged in the cycle after
// their pop answers, and a bucket that is refilled and charged in one cycle is capped
// before the charge. A bucket with RATE 0 is not charged and always reads as open.
module ltm_sched_shaper
  import ltm_pkg::*;
#(
    parameter  int unsigned COUNT    = NUM_QUEUES,
    localparam int unsigned INDEX_W  = $clog2(COUNT),
    localparam int unsigned BUCKET_W = BURST_W + 2 + RATE_FRAC_W
) (
    input  logic               clk,
    input  logic               rst_n,
    // Refill every bucket to its burst size
    input  logic               load,
    input  rate_t              rate      [COUNT],
    input  burst_t             burst     [COUNT],
    // Returned length, one-hot by bucket
    input  logic   [COUNT-1:0] charge_hit,
    input  logic   [LEN_W-1:0] charge_len,
    // Bucket not negative, or the bucket is unshaped
    output logic   [COUNT-1:0] open
);

  localparam int unsigned GAIN_W = RATE_W + INDEX_W;

  typedef logic [BUCKET_W-1:0] bucket_t;

  function automatic bucket_t full_of(input burst_t size);
    return {2'b00, size, RATE_FRAC_W'(0)};
  endfunction

  bucket_t               bucket         [COUNT];
  logic    [INDEX_W-1:0] fetch;
  logic    [  COUNT-1:0] shaped;
  logic    [  COUNT-1:0] refill_hit;
  logic    [ GAIN_W-1:0] refill_gain;
  bucket_t               refill_cap;

  logic    [  COUNT-1:0] charge_on;
  bucket_t               cost;
  bucket_t               refill_level;
  bucket_t               charge_level;
  logic                  refill_charged;
  bucket_t               refill_cost;
  bucket_t               refill_sum;
  bucket_t               refill_room;
  bucket_t               refill_value;
  bucket_t               charge_value;

  // Settings of the next bucket to refill, read one cycle ahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch       <= '0;
      refill_hit  <= '0;
      refill_gain <= '0;
      refill_cap  <= '0;
      shaped      <= '0;
    end else begin
      fetch       <= fetch + 1'b1;
      refill_hit  <= COUNT'(1'b1) << fetch;
      refill_gain <= {rate[fetch], INDEX_W'(0)};
      refill_cap  <= full_of(burst[fetch]);
      for (int unsigned i = 0; i < COUNT; i++) begin
        shaped[i] <= rate[i] != '0;
      end
    end
  end

  // Levels of the refilled and the charged bucket
  always_comb begin
    charge_on    = charge_hit & shaped;
    cost         = {2'b00, BURST_W'(charge_len), RATE_FRAC_W'(0)};
    refill_level = '0;
    charge_level = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      refill_level |= refill_hit[i] ? bucket[i] : '0;
      charge_level |= charge_on[i] ? bucket[i] : '0;
    end
  end

  // Refill capped at the burst size, then the charge of the same cycle
  // The cap test and both candidate levels are sums of their own, so only a mux
  // follows them.
  always_comb begin
    refill_charged = (refill_hit & charge_on) != '0;
    refill_cost    = refill_charged ? cost : '0;
    refill_sum     = refill_level + BUCKET_W'(refill_gain) - refill_cost;
    refill_room    = refill_cap - refill_level - BUCKET_W'(refill_gain);
    refill_value   = refill_room[BUCKET_W-1] ? refill_cap - refill_cost : refill_sum;
    charge_value   = charge_level - cost;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < COUNT; i++) begin
        bucket[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < COUNT; i++) begin
        if (load) begin
          bucket[i] <= full_of(burst[i]);
        end else if (refill_hit[i]) begin
          bucket[i] <= refill_value;
        end else if (charge_on[i]) begin
          bucket[i] <= charge_value;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < COUNT; i++) begin
      open[i] = !shaped[i] || !bucket[i][BUCKET_W-1];
    end
  end

endmodule
