// Register values out of the CSR block and status back into it
interface ltm_cfg_if;
  import ltm_pkg::*;

  // Ports and credits
  breakout_e                                mode;
  logic      [ NUM_PORTS-1:0]               port_enable;
  logic      [  CREDIT_W-1:0]               credit_depth       [ NUM_PORTS];

  // DWRR, weight field holds weight minus one
  logic      [  WEIGHT_W-1:0]               dwrr_weight        [NUM_QUEUES];
  logic      [ QUANTUM_W-1:0]               dwrr_quantum;

  // Queue flush command, one cycle pulse
  logic                                     flush_valid;
  queue_t                                   flush_queue;

  // Statistics read selection, results one cycle later
  queue_t                                   stat_queue;
  logic      [   GROUP_W-1:0]               stat_group;

  // Cell pool status
  logic                                     init_done;
  occ_t                                     free_count;
  logic                                     pool_empty;
  // Releases ignored before init_done in the cycle
  logic [              LANE_COUNT_W-1:0]    rel_early;

  // Calendar status
  logic      [ NUM_PORTS-1:0]               drained;
  logic      [ NUM_PORTS-1:0]               credit_over;
  logic      [ NUM_PORTS-1:0]               credit_early;

  // Dequeue engine status
  logic      [NUM_QUEUES-1:0]               flush_done;

  // Admission events of each lane, and statistics
  logic      [     LANES-1:0][ADM_EV_W-1:0] adm_event;
  occ_t                                     stat_q_resv;
  occ_t                                     stat_q_shared;
  occ_t                                     stat_g_resv;
  occ_t                                     stat_g_shared;
  occ_t                                     stat_g_headroom;
  ids_t                                     stat_g_ids;
  ids_t                                     stat_g_id_headroom;

  // Highest cell count since the last watermark read, and the read's strobe, which sets
  // the selected watermark to the current count
  occ_t                                     stat_q_watermark;
  occ_t                                     stat_g_watermark;
  logic                                     stat_q_mark_clear;
  logic                                     stat_g_mark_clear;

  // Queue link statistics
  occ_t                                     stat_q_packets;

  // Aged packet removed by a half, one-cycle pulse
  logic      [    HALVES-1:0]               age_event;

  // XOFF state of every priority group, bit port x 8 + priority
  logic      [NUM_GROUPS-1:0]               pfc_xoff;

  modport csr(
      output mode,
      output port_enable,
      output credit_depth,
      output dwrr_weight,
      output dwrr_quantum,
      output flush_valid,
      output flush_queue,
      output stat_queue,
      output stat_group,
      output stat_q_mark_clear,
      output stat_g_mark_clear,
      input init_done,
      input free_count,
      input pool_empty,
      input rel_early,
      input drained,
      input credit_over,
      input credit_early,
      input flush_done,
      input adm_event,
      input stat_q_resv,
      input stat_q_shared,
      input stat_g_resv,
      input stat_g_shared,
      input stat_g_headroom,
      input stat_g_ids,
      input stat_g_id_headroom,
      input stat_q_watermark,
      input stat_g_watermark,
      input stat_q_packets,
      input age_event,
      input pfc_xoff
  );

  modport pool(output init_done, output free_count, output pool_empty, output rel_early);

  modport cal(
      input mode,
      input port_enable,
      input credit_depth,
      input init_done,
      output drained,
      output credit_over,
      output credit_early
  );

  modport sched(input mode, input dwrr_weight, input dwrr_quantum);

  modport deq(input mode, input flush_valid, input flush_queue, output flush_done);

  modport adm(
      input mode,
      input init_done,
      input stat_queue,
      input stat_group,
      input stat_q_mark_clear,
      input stat_g_mark_clear,
      output adm_event,
      output stat_q_resv,
      output stat_q_shared,
      output stat_g_resv,
      output stat_g_shared,
      output stat_g_headroom,
      output stat_g_ids,
      output stat_g_id_headroom,
      output stat_q_watermark,
      output stat_g_watermark
  );

  modport qlink(input stat_queue, output stat_q_packets);

  modport aging(output age_event);

  modport pfc(output pfc_xoff);
endinterface
