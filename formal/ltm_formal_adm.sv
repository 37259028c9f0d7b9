// Proof harness of admission's second stage, bound into ltm_admission
module ltm_formal_adm
  import ltm_pkg::*;
  import ltm_adm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s1_valid,
    input cells_t                      s1_cells,
    input pool_cells_t                 s1_one_replica,
    input logic                        s2_valid,
    input cells_t                      s2_cells,
    input pool_cells_t                 s2_one_replica,
    input logic        [NUM_PORTS-1:0] s2_queue_ok,
    input logic                        s2_one_fits
);

  // Cycles since the start, counted to three
  logic [1:0] age = '0;

  always_ff @(posedge clk) begin
    if (age != 2'd3) begin
      age <= age + 1'b1;
    end
  end

  // Reset in the first cycle, every input free after it
  always_comb begin
    if (age == '0) begin
      assume (!rst_n);
    end
  end

  // A passing queue check compares the packet's cells with the same egress free count as
  // the first replica count, so one replica always fits then. S1 and S2 load structured
  // beats from the first cycles on, so from the third cycle the rule holds whether the
  // beat is valid or not, and before it S2 holds no valid beat. The equality of the two
  // cell counts keeps the proof inductive.
  always_ff @(posedge clk) begin
    if (age == 2'd3) begin
`ifdef COVER
      c_queue_ok : cover (s2_valid && s2_queue_ok != '0);
`endif
      a_s1_one_replica : assert (s1_one_replica == pool_cells_t'(s1_cells));
      a_s2_one_replica : assert (s2_one_replica == pool_cells_t'(s2_cells));
      a_queue_ok_fits : assert (s2_queue_ok == '0 || s2_one_fits);
    end else if (age != '0) begin
      a_s2_empty : assert (!s2_valid);
    end
  end

endmodule

bind ltm_admission ltm_formal_adm u_formal_adm (
    .clk           (clk),
    .rst_n         (rst_n),
    .s1_valid      (lane_s1_valid[0]),
    .s1_cells      (lane_s1[0].cells),
    .s1_one_replica(lane_s1[0].replica_cells[0]),
    .s2_valid      (lane_s2_valid[0]),
    .s2_cells      (lane_s2[0].beat.cells),
    .s2_one_replica(lane_s2[0].beat.replica_cells[0]),
    .s2_queue_ok   (lane_s2[0].queue_ok),
    .s2_one_fits   (lane_s2[0].replica_fits[0])
);
