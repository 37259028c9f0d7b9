// Pause-storm watchdog, which sees each queue through its own dequeue half. Each lossless
// class of a port has a timer that counts the cycles in a row in which the class is paused,
// its queue holds a packet and nothing of the queue is popped. At WD_TIMEOUT the queue
// enters storm, which makes the dequeue engine drain it and admission drop its arrivals. In
// storm the same timer counts the cycles in a row without pause, and at WD_RESTORE the class
// is lossless again.
module ltm_watchdog
  import ltm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_PORTS*NUM_CLASSES-1:0] rx_pause,

    ltm_queue_if.mon queue [HALVES],
    ltm_thresh_if.wd thresh,
    ltm_wd_if.wd     wd
);

  typedef logic [WD_TIME_W-1:0] time_t;

  // Received pause, registered at the input as the scheduler does
  logic [NUM_QUEUES-1:0] pause_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_q <= '0;
    end else begin
      pause_q <= rx_pause;
    end
  end

  // Limits of the live set, taken at reset and in the commit cycle. A timer that has
  // reached its limit fires, so a limit lowered below a running timer fires at once.
  logic  enabled;
  time_t enter_limit;
  time_t leave_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled     <= 1'b0;
      enter_limit <= '0;
      leave_limit <= '0;
    end else if (wd.commit) begin
      enabled     <= wd.timeout != '0;
      enter_limit <= wd.timeout - 1'b1;
      leave_limit <= (wd.restore == '0) ? '0 : wd.restore - 1'b1;
    end
  end

  // Lossless classes of every port
  logic [NUM_QUEUES-1:0] lossless;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      lossless[p*NUM_CLASSES+:NUM_CLASSES] = thresh.lossless[p];
    end
  end

  // Pops of each half, and each queue's empty bit from its own half
  logic   [    HALVES-1:0] pop_valid;
  queue_t [    HALVES-1:0] pop_queue;
  logic   [NUM_QUEUES-1:0] empty;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign pop_valid[h] = queue[h].pop_valid;
    assign pop_queue[h] = queue[h].pop_queue;
  end

  // Timers and storm state
  time_t                  timer   [NUM_QUEUES];
  logic  [NUM_QUEUES-1:0] storm_q;
  logic  [NUM_QUEUES-1:0] enter;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam half_t HALF = half_of_queue(queue_t'(q));

    logic popped;
    logic held;
    logic at_limit;

    assign empty[q] = queue[HALF].empty[q];
    assign popped = pop_valid[HALF] && pop_queue[HALF] == queue_t'(q);
    assign held = pause_q[q] && !empty[q] && !popped;
    assign at_limit = timer[q] >= (storm_q[q] ? leave_limit : enter_limit);
    assign enter[q] = enabled && lossless[q] && !storm_q[q] && held && at_limit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        timer[q]   <= '0;
        storm_q[q] <= 1'b0;
      end else if (!enabled || !lossless[q]) begin
        timer[q]   <= '0;
        storm_q[q] <= 1'b0;
      end else if (!storm_q[q]) begin
        if (!held || at_limit) begin
          timer[q] <= '0;
        end else begin
          timer[q] <= timer[q] + 1'b1;
        end
        storm_q[q] <= held && at_limit;
      end else begin
        if (pause_q[q] || at_limit) begin
          timer[q] <= '0;
        end else begin
          timer[q] <= timer[q] + 1'b1;
        end
        storm_q[q] <= pause_q[q] || !at_limit;
      end
    end
  end

  // Storm entry pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wd.storm_event <= 1'b0;
    end else begin
      wd.storm_event <= enter != '0;
    end
  end

  // A class that stops being lossless leaves storm in the same cycle
  assign wd.storm = storm_q & lossless;

endmodule
