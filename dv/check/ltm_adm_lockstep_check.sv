// Lanes of admission in lockstep: equal enq_ready, and appends in acceptance order. Each
// assertion is one clocked expression, so the admission proofs bind this module as it is.
// Bound in the two-lane build only, so the one-lane build leaves the module unused
`ifndef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_adm_lockstep_check
  import ltm_pkg::*;
#(
    parameter int unsigned TRACK = 8,
    // The order checks, off where a proof takes the ready check alone
    parameter bit          ORDER = 1'b1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] enq_valid,
    input logic [LANES-1:0] enq_ready,
    input logic             commit,
    input logic [LANES-1:0] s2_valid,
    input logic [LANES-1:0] s2_eop,
    input logic [LANES-1:0] app_valid
);

  localparam int unsigned INDEX_W = unsigned'($clog2(TRACK));

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [INDEX_W:0] level_t;
  typedef logic [32+$bits(lane_t)-1:0] key_t;

  a_ready_equal :
  assert property (@(posedge clk) !rst_n || enq_ready == '0 || enq_ready == '1);

  // Acceptance cycle of every beat of each lane, from the handshake to its decision
  logic [31:0] cycle;
  logic [31:0] stamp[LANES][TRACK];
  index_t      head [LANES];
  level_t      level[LANES];
  logic [LANES-1:0] accepted;
  logic [LANES-1:0] decided;

  assign accepted = enq_valid & enq_ready;
  assign decided  = commit ? s2_valid : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
      head  <= '{default: '0};
      level <= '{default: '0};
    end else begin
      cycle <= cycle + 1'b1;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (decided[l]) head[l] <= head[l] + 1'b1;
        level[l] <= level[l] + level_t'(accepted[l]) - level_t'(decided[l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      if (accepted[l]) stamp[l][head[l]+index_t'(level[l])] <= cycle;
    end
  end

  // A decided last beat is appended in the next cycle. Its key is its acceptance cycle
  // followed by its lane.
  logic [LANES-1:0] due;
  key_t             due_key [LANES];
  logic             seen;
  key_t             seen_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      due <= decided & s2_eop;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < LANES; l++) begin
      due_key[l] <= {stamp[l][head[l]], lane_t'(l)};
    end
  end

  // Each append against the last one before it, lane 0 first in a cycle
  logic [LANES-1:0] order_ok;

  always_comb begin
    logic any;
    key_t floor_key;
    any = seen;
    floor_key = seen_key;
    for (int unsigned l = 0; l < LANES; l++) begin
      order_ok[l] = !app_valid[l] || !any || due_key[l] > floor_key;
      if (app_valid[l]) begin
        any = 1'b1;
        floor_key = due_key[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen     <= 1'b0;
      seen_key <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (app_valid[l]) begin
          seen     <= 1'b1;
          seen_key <= due_key[l];
        end
      end
    end
  end

  if (ORDER) begin : g_order
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      a_track_room :
      assert property (@(posedge clk) !rst_n || level[l] < level_t'(TRACK));

      a_decided_tracked :
      assert property (@(posedge clk) !rst_n || !decided[l] || level[l] != '0);

      a_append_due :
      assert property (@(posedge clk) !rst_n || !app_valid[l] || due[l]);

      a_append_order :
      assert property (@(posedge clk) !rst_n || order_ok[l]);
    end
  end

endmodule
