// Cell links of the two-lane build as the walkers of both halves read them
// Bound in the two-lane build only, so the one-lane build leaves the module unused
`ifndef LTM_TWO_LANE
`pragma diagnostic ignore="-Wunused-def"
`endif
module ltm_cell_link_check
  import ltm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic  [ LANES-1:0] link_valid,
    input cell_t [ LANES-1:0] link_cell,
    input cell_t [ LANES-1:0] link_next,
    input logic  [HALVES-1:0] rd_valid,
    input cell_t [HALVES-1:0] rd_cell,
    input lane_t [HALVES-1:0] rd_lane,
    input cell_t [HALVES-1:0] rd_next
);
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Links written by each lane, whatever halves took them. A walker reads the links of its
  // packet's own lane, and every half that can walk a packet must have taken its links, so
  // a read in either half returns the link that lane wrote last for the cell.
  cell_t              written_next   [LANES][NUM_CELLS];
  logic               written        [LANES][NUM_CELLS];
  logic  [HALVES-1:0] expect_valid;
  cell_t [HALVES-1:0] expect_next;
  logic  [HALVES-1:0] expect_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned c = 0; c < NUM_CELLS; c++) begin
          written[l][c] <= 1'b0;
        end
      end
      expect_valid <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (link_valid[l]) begin
          written[l][link_cell[l]] <= 1'b1;
          written_next[l][link_cell[l]] <= link_next[l];
        end
      end
      expect_valid <= rd_valid;
      for (int unsigned h = 0; h < HALVES; h++) begin
        expect_next[h] <= written_next[rd_lane[h]][rd_cell[h]];
        expect_written[h] <= written[rd_lane[h]][rd_cell[h]];
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_read_known :
    assert property (rd_valid[h] |-> !$isunknown({rd_cell[h], rd_lane[h]}));
    a_read_written :
    assert property (expect_valid[h] |-> expect_written[h]);
    a_read_next :
    assert property (expect_valid[h] |-> rd_next[h] == expect_next[h]);
  end

endmodule
