// Live admission and PFC settings out of the register block, pool use back into it
interface ltm_thresh_if;
  import ltm_pkg::*;

  // Shared pools
  occ_t                                  egress_pool;
  occ_t                                  ingress_pool;

  // Per queue: reserved minimum, alpha and ECN ramp
  occ_t                                  q_min        [NUM_QUEUES];
  alpha_t                                q_alpha      [NUM_QUEUES];
  occ_t                                  ecn_kmin     [NUM_QUEUES];
  occ_t                                  ecn_kmax     [NUM_QUEUES];
  prob_t                                 ecn_pmax     [NUM_QUEUES];
  prob_t                                 ecn_slope    [NUM_QUEUES];
  logic  [NUM_QUEUES-1:0]                ecn_enable;
  logic  [NUM_QUEUES-1:0]                ecn_drop;

  // Per priority group: alpha, headroom size and XON hysteresis
  alpha_t                                g_alpha      [NUM_GROUPS];
  occ_t                                  g_headroom   [NUM_GROUPS];
  occ_t                                  g_hyst       [NUM_GROUPS];

  // Replica ids: shared id pool, and per group the shared id limit and the id headroom
  ids_t                                  mc_id_pool;
  ids_t                                  g_mc_id_limit    [NUM_GROUPS];
  ids_t                                  g_mc_id_headroom [NUM_GROUPS];

  // Per port: lossless priorities, pause quanta and refresh period in cycles
  logic  [  NUM_PRIS-1:0]                lossless     [ NUM_PORTS];
  logic  [  QUANTA_W-1:0]                pfc_quanta   [ NUM_PORTS];
  logic  [ REFRESH_W-1:0]                pfc_refresh  [ NUM_PORTS];

  // One-cycle pulse in the cycle the live set changes
  logic                                  commit;

  // Shared pool use, for status reads
  occ_t                                  egress_used;
  occ_t                                  ingress_used;
  ids_t                                  mc_ids_used;

  modport csr(
      output egress_pool,
      output ingress_pool,
      output q_min,
      output q_alpha,
      output ecn_kmin,
      output ecn_kmax,
      output ecn_pmax,
      output ecn_slope,
      output ecn_enable,
      output ecn_drop,
      output g_alpha,
      output g_headroom,
      output g_hyst,
      output mc_id_pool,
      output g_mc_id_limit,
      output g_mc_id_headroom,
      output lossless,
      output pfc_quanta,
      output pfc_refresh,
      output commit,
      input egress_used,
      input ingress_used,
      input mc_ids_used
  );

  modport adm(
      input egress_pool,
      input ingress_pool,
      input q_min,
      input q_alpha,
      input ecn_kmin,
      input ecn_kmax,
      input ecn_pmax,
      input ecn_slope,
      input ecn_enable,
      input ecn_drop,
      input g_alpha,
      input g_headroom,
      input mc_id_pool,
      input g_mc_id_limit,
      input g_mc_id_headroom,
      input lossless,
      input commit,
      output egress_used,
      output ingress_used,
      output mc_ids_used
  );

  modport pfc(input g_hyst, input lossless, input pfc_quanta, input pfc_refresh, input commit);

  modport wd(input lossless);
endinterface
