// Reference of the queue link manager shared by the one-lane and two-lane testbenches
package tb_queue_link_pkg;
  import ltm_pkg::*;

  localparam int unsigned RECENT = 8;

  typedef struct packed {
    node_t node;
    desc_t desc;
    lane_t lane;
  } packet_t;

  typedef struct packed {
    lane_t lane;
    cell_t cell_id;
  } link_key_t;

  // Distinct ids drawn at random from 0 to range - 1, both ends always among them
  class id_pool #(
      type T = cell_t
  );
    T free[$];

    function void fill(input int unsigned count, input int unsigned range);
      bit taken[T];
      T   id;
      free.delete();
      free.push_back('0);
      free.push_back(T'(range - 1));
      taken[T'(0)] = 1'b1;
      taken[T'(range-1)] = 1'b1;
      while (free.size() < count) begin
        id = T'($urandom_range(range - 1, 0));
        if (!taken.exists(id)) begin
          taken[id] = 1'b1;
          free.push_back(id);
        end
      end
    endfunction

    function T take();
      int unsigned index;
      T id;
      index = $urandom_range(free.size() - 1, 0);
      id = free[index];
      free.delete(index);
      return id;
    endfunction

    function void give(input T id);
      free.push_back(id);
    endfunction

    function int unsigned size();
      return free.size();
    endfunction
  endclass

  // Queues in append order (cycle, then lane), the cell links each half's RAMs should
  // hold, and the outputs the last cycle's inputs promise
  class queue_link_model;
    string       name;
    longint      cycle;
    int unsigned errors;
    longint      checks;

    // Appends in order, and how many of them the table has reported
    packet_t     fifo             [NUM_QUEUES] [         $];
    int unsigned avail            [NUM_QUEUES];
    longint      last_pop         [NUM_QUEUES];

    // Cell links per half, and the last few written
    cell_t       next_of          [    HALVES] [link_key_t];
    link_key_t   recent           [         $];

    // Expected outputs of the next cycle
    bit          exp_done         [    HALVES];
    queue_t      exp_done_queue   [    HALVES];
    packet_t     exp_done_packet  [    HALVES];
    tier_e       exp_done_tier    [    HALVES];
    bit          exp_report       [     LANES];
    queue_t      exp_report_queue [     LANES];
    bit          exp_read         [    HALVES];
    link_key_t   exp_read_key     [    HALVES];
    cell_t       exp_read_next    [    HALVES];
    int unsigned exp_stat         [    HALVES];

    function new(input string testbench);
      name = testbench;
    endfunction

    function void fail(input string what);
      errors++;
      $error("%s: cycle %0d: %s", name, cycle, what);
    endfunction

    function void require(input bit condition, input string what);
      if (!condition) begin
        fail($sformatf("case never came up: %s", what));
      end
    endfunction

    function void reset();
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        fifo[q].delete();
        avail[q] = 0;
        last_pop[q] = -10;
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        next_of[h].delete();
        exp_stat[h] = 0;
      end
      recent.delete();
      clear();
    endfunction

    function void clear();
      for (int unsigned h = 0; h < HALVES; h++) begin
        exp_done[h] = 1'b0;
        exp_read[h] = 1'b0;
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        exp_report[l] = 1'b0;
      end
    endfunction

    function bit busy();
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (fifo[q].size() > 0) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Pop rules

    function bit can_pop(input queue_t q);
      return avail[q] > 0 && last_pop[q] < cycle - 1;
    endfunction

    // The same rule seen before the cycle, with the appends it will report
    function bit pop_ready(input queue_t q);
      int unsigned count;
      count = avail[q];
      for (int unsigned l = 0; l < LANES; l++) begin
        if (exp_report[l] && exp_report_queue[l] == q) begin
          count++;
        end
      end
      return count > 0 && last_pop[q] < cycle;
    endfunction

    // Port actions of the cycle

    function void append(input int unsigned l, input queue_t q, input packet_t packet);
      fifo[q].push_back(packet);
      exp_report[l] = 1'b1;
      exp_report_queue[l] = q;
    endfunction

    // Appends reported in the cycle just checked are in the table from now on
    function void take_reports();
      for (int unsigned l = 0; l < LANES; l++) begin
        if (exp_report[l]) begin
          avail[exp_report_queue[l]]++;
        end
      end
    endfunction

    function packet_t pop(input queue_t q, input tier_e tier);
      half_t h;
      h = half_of_queue(q);
      exp_done[h] = 1'b1;
      exp_done_queue[h] = q;
      exp_done_tier[h] = tier;
      exp_done_packet[h] = fifo[q].pop_front();
      avail[q]--;
      last_pop[q] = cycle;
      return exp_done_packet[h];
    endfunction

    function void link(input link_key_t key, input cell_t next, input logic [HALVES-1:0] halves);
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (halves[h]) begin
          next_of[h][key] = next;
        end
      end
      recent.push_back(key);
      if (recent.size() > RECENT) begin
        void'(recent.pop_front());
      end
    endfunction

    function bit holds(input int unsigned h, input link_key_t key);
      return next_of[h].exists(key);
    endfunction

    function void read(input int unsigned h, input link_key_t key);
      exp_read[h] = 1'b1;
      exp_read_key[h] = key;
      exp_read_next[h] = next_of[h][key];
    endfunction

    // Statistic of queue q in half h, counting a pop of it in this cycle as not yet done
    function void stat(input int unsigned h, input queue_t q);
      exp_stat[h] = half_of_queue(q) == half_t'(h) ? avail[q] : 0;
      if (exp_done[h] && exp_done_queue[h] == q) begin
        exp_stat[h]++;
      end
    endfunction

    // Outputs against the model

    function string half_name(input int unsigned h);
      return HALVES > 1 ? $sformatf("half %0d ", h) : "";
    endfunction

    function void check_done(input int unsigned h, input logic valid, input queue_t q,
                             input node_t node, input desc_t desc, input tier_e tier,
                             input lane_t lane);
      bit lane_wrong;
      checks++;
      if (valid !== exp_done[h]) begin
        fail($sformatf("%sdone_valid %b, expected %b", half_name(h), valid, exp_done[h]));
        return;
      end
      if (!exp_done[h]) begin
        return;
      end
      checks++;
      // The lane field means something only in the two-lane build
      lane_wrong = LANES > 1 && lane !== exp_done_packet[h].lane;
      if (q !== exp_done_queue[h] || node !== exp_done_packet[h].node
          || desc !== exp_done_packet[h].desc || tier !== exp_done_tier[h] || lane_wrong) begin
        fail({
          $sformatf(
              "%spopped queue %0d node %0h lane %0d tier %0d %h, ",
              half_name(h),
              q,
              node,
              lane,
              tier,
              desc
          ),
          $sformatf(
              "expected queue %0d node %0h lane %0d tier %0d %h",
              exp_done_queue[h],
              exp_done_packet[h].node,
              exp_done_packet[h].lane,
              exp_done_tier[h],
              exp_done_packet[h].desc
          )
        });
      end
    endfunction

    function void check_reports(input int unsigned h, input logic [LANES-1:0] valid,
                                input queue_t [LANES-1:0] queue);
      bit report;
      for (int unsigned l = 0; l < LANES; l++) begin
        report = exp_report[l] && half_of_queue(exp_report_queue[l]) == half_t'(h);
        checks++;
        if (valid[l] !== report) begin
          fail($sformatf(
               "%slane %0d app_valid %b, expected %b", half_name(h), l, valid[l], report));
        end else if (report) begin
          checks++;
          if (queue[l] !== exp_report_queue[l]) begin
            fail($sformatf(
                 "%slane %0d reported queue %0d, expected %0d",
                 half_name(h),
                 l,
                 queue[l],
                 exp_report_queue[l]
                 ));
          end
        end
      end
    endfunction

    function void check_read(input int unsigned h, input cell_t next);
      if (!exp_read[h]) begin
        return;
      end
      checks++;
      if (next !== exp_read_next[h]) begin
        fail($sformatf(
             "%scell %0d of lane %0d links to %0d, expected %0d",
             half_name(h),
             exp_read_key[h].cell_id,
             exp_read_key[h].lane,
             next,
             exp_read_next[h]
             ));
      end
    endfunction

    // The statistic register is reset too, so it reads zero while rst_n is low
    function void check_stat(input int unsigned h, input occ_t packets, input logic rst_n);
      int unsigned expected;
      expected = rst_n ? exp_stat[h] : 0;
      checks++;
      if (packets !== occ_t'(expected)) begin
        fail($sformatf("%sstat_q_packets %0d, expected %0d", half_name(h), packets, expected));
      end
    endfunction

    // Head stamps for aging: every queue of the half with packets in the table shows its head
    function void check_heads(input int unsigned h, input logic [NUM_QUEUES-1:0] head_ok,
                              input logic [TS_W-1:0] head_ts[NUM_QUEUES]);
      bit held;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        held = avail[q] > 0 && half_of_queue(queue_t'(q)) == half_t'(h);
        checks++;
        if (head_ok[q] !== held) begin
          fail($sformatf("%shead_ok of queue %0d is %b, expected %b", half_name(h), q, head_ok[q],
                         held));
        end else if (held) begin
          checks++;
          if (head_ts[q] !== fifo[q][0].desc.timestamp) begin
            fail($sformatf(
                 "%shead_ts of queue %0d is %h, expected %h",
                 half_name(h),
                 q,
                 head_ts[q],
                 fifo[q][0].desc.timestamp
                 ));
          end
        end
      end
    endfunction

    // A queue of the other half always reads empty
    function void check_empty(input int unsigned h, input logic [NUM_QUEUES-1:0] empty,
                              input logic [NUM_PORTS-1:0] queues_empty);
      logic [NUM_QUEUES-1:0] expect_empty;
      logic [ NUM_PORTS-1:0] expect_ports;
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        expect_empty[q] = avail[q] == 0 || half_of_queue(queue_t'(q)) != half_t'(h);
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        expect_ports[p] = &expect_empty[p*NUM_CLASSES+:NUM_CLASSES];
      end
      checks += 2;
      if (empty !== expect_empty) begin
        fail($sformatf("%sempty %h, expected %h", half_name(h), empty, expect_empty));
      end
      if (queues_empty !== expect_ports) begin
        fail($sformatf("%squeues_empty %h, expected %h", half_name(h), queues_empty, expect_ports));
      end
    endfunction
  endclass

endpackage
