// Commit limit of the scheduler's picks in cells (DR-12)
module ltm_sched_commit_check
  import ltm_pkg::*;
#(
    parameter int unsigned COMMIT_W = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input breakout_e                mode,
    input logic      [COMMIT_W-1:0] committed [NUM_PORTS],
    input logic                     pop_valid,
    input queue_t                   pop_queue,
    input tier_e                    pop_tier,
    input logic                     done_valid,
    input queue_t                   done_queue,
    input tier_e                    done_tier,
    input logic      [   LEN_W-1:0] done_len
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  typedef int unsigned count_t;

  // A half of the two-lane build runs the one-lane sequence with half the ports
  function automatic count_t limit_of(input breakout_e m);
    if (LANES > 1) begin
      if (m == MODE_4X100G) return 4;
      if (m == MODE_8X50G) return 3;
      return 2;
    end
    case (m)
      MODE_2X100G: return 4;
      MODE_4X50G:  return 3;
      MODE_8X25G:  return 2;
      default:     return 2;
    endcase
  endfunction

  // Cells of the picks answered now and in the two cycles before, per port
  count_t done_cells      [NUM_PORTS];
  count_t done_cells_last [NUM_PORTS];
  count_t done_cells_older[NUM_PORTS];

  // Committed cells of each port in the slot of the pop now issued
  count_t committed_last  [NUM_PORTS];
  count_t committed_slot  [NUM_PORTS];

  logic   within_limit;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      done_cells[p] = 0;
      if (done_valid && !maint_tier(done_tier) && port_of_queue(done_queue) == port_t'(p)) begin
        done_cells[p] = (count_t'(done_len) + CELL_BYTES - 1) >> CELL_SHIFT;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!rst_n) begin
        done_cells_last[p]  <= 0;
        done_cells_older[p] <= 0;
        committed_last[p]   <= 0;
        committed_slot[p]   <= 0;
      end else begin
        done_cells_last[p]  <= done_cells[p];
        done_cells_older[p] <= done_cells_last[p];
        committed_last[p]   <= count_t'(committed[p]);
        committed_slot[p]   <= committed_last[p];
      end
    end
  end

  // The pops of the three cycles before this one are not yet in the slot's committed
  // count, and their answers have all arrived by now.
  always_comb begin
    port_t p;
    p = port_of_queue(pop_queue);
    within_limit = committed_slot[p] + done_cells[p] + done_cells_last[p] + done_cells_older[p]
                   < limit_of(mode);
  end

  a_pick_within_commit_limit :
  assert property (pop_valid && !maint_tier(pop_tier) |-> within_limit);
endmodule
