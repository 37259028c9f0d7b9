// Pause-storm watchdog: storms only on lossless classes, never before the timeout, and
// never ended before the restore time
module ltm_watchdog_check
  import ltm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic   [NUM_QUEUES-1:0] rx_pause,
    input logic   [    HALVES-1:0] pop_valid,
    input queue_t [    HALVES-1:0] pop_queue,
    input logic   [NUM_QUEUES-1:0] empty,
    input logic   [  NUM_PRIS-1:0] lossless   [NUM_PORTS],
    input logic   [ WD_TIME_W-1:0] timeout,
    input logic   [ WD_TIME_W-1:0] restore,
    input logic                    commit,
    input logic   [NUM_QUEUES-1:0] storm,
    input logic                    storm_event
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Settings in use, from the cycle after the commit pulse
  logic [WD_TIME_W-1:0] timeout_used;
  logic [WD_TIME_W-1:0] restore_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_used <= '0;
      restore_used <= '0;
    end else if (commit) begin
      timeout_used <= timeout;
      restore_used <= restore;
    end
  end

  // Pops of any half
  logic [NUM_QUEUES-1:0] popped;

  always_comb begin
    popped = '0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (pop_valid[h]) popped[pop_queue[h]] = 1'b1;
    end
  end

  // Cycles in a row paused with a packet and no pop, and cycles in a row without pause
  logic [NUM_QUEUES-1:0] pause_seen;
  logic [NUM_QUEUES-1:0] lossless_vec;
  logic [NUM_QUEUES-1:0][31:0] held_run;
  logic [NUM_QUEUES-1:0][31:0] clear_run;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      lossless_vec[p*NUM_CLASSES+:NUM_CLASSES] = lossless[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_seen <= '0;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        held_run[q]  <= '0;
        clear_run[q] <= '0;
      end
    end else begin
      pause_seen <= rx_pause;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (pause_seen[q] && !empty[q] && !popped[q]) begin
          held_run[q] <= held_run[q] + 1'b1;
        end else begin
          held_run[q] <= '0;
        end
        clear_run[q] <= pause_seen[q] ? '0 : clear_run[q] + 1'b1;
      end
    end
  end

  logic [WD_TIME_W-1:0] restore_floor;

  assign restore_floor = (restore_used == '0) ? WD_TIME_W'(1) : restore_used;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    a_lossless_only :
    assert property (storm[q] |-> lossless_vec[q]);
    a_not_before_timeout :
    assert property ($rose(
        storm[q]
    ) |-> $past(
        held_run[q]
    ) + 1 >= 32'($past(
        timeout_used
    )) && $past(
        timeout_used
    ) != '0);
    a_not_before_restore :
    assert property ($fell(
        storm[q]
    ) && lossless_vec[q] && $past(
        lossless_vec[q]
    ) && $past(
        timeout_used
    ) != '0 |-> $past(
        clear_run[q]
    ) + 1 >= 32'($past(
        restore_floor
    )));
  end

  // An entry on a class that stops being lossless in its first cycle is masked at once
  a_entry_has_event :
  assert property ($past(rst_n) && (storm & ~$past(storm)) != '0 |-> storm_event);
  a_event_has_entry :
  assert property (storm_event |-> ((storm | ~lossless_vec) & ~$past(storm)) != '0);
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    a_pop_own_half :
    assert property (pop_valid[h] |-> half_of_queue(pop_queue[h]) == half_t'(h));
  end

  a_off_ends_storms :
  assert property (commit && timeout == '0 |-> ##2 storm == '0);

endmodule
