// Priority-group occupancy toward the PFC generator
interface ltm_pfc_if;
  import ltm_pkg::*;

  // Group evaluated by an arriving packet or by the scan, one per cycle
  logic               eval_valid;
  logic [GROUP_W-1:0] eval_group;
  occ_t               eval_shared;
  occ_t               eval_headroom;
  occ_t               eval_limit;

  // Group the scan asks for next
  logic [GROUP_W-1:0] scan_group;

  modport adm(
      output eval_valid,
      output eval_group,
      output eval_shared,
      output eval_headroom,
      output eval_limit,
      input scan_group
  );

  modport pfc(
      input eval_valid,
      input eval_group,
      input eval_shared,
      input eval_headroom,
      input eval_limit,
      output scan_group
  );
endinterface
