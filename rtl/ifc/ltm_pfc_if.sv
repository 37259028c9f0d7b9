// Priority-group occupancy toward the PFC generator
interface ltm_pfc_if;
  import ltm_pkg::*;

  // Group of an admitted packet on each lane, with its counts after the charge, in the
  // decision cycle. The two lanes of a cycle never carry the same group. Limits saturate at
  // all ones where the group's alpha sets no limit.
  logic [LANES-1:0] arr_valid;
  group_t [LANES-1:0] arr_group;
  occ_t [LANES-1:0] arr_shared;
  occ_t [LANES-1:0] arr_headroom;
  occ_t [LANES-1:0] arr_limit;

  // Replica ids of the group after the charge: shared, room left in the shared ids
  // (min(limit - shared, pool - pool use), 0 when negative) and headroom
  ids_t [LANES-1:0] arr_ids;
  ids_t [LANES-1:0] arr_id_room;
  ids_t [LANES-1:0] arr_id_headroom;

  // Group the scan asks for, answered in the same cycle from the counter registers
  group_t scan_group;
  occ_t scan_shared;
  occ_t scan_headroom;
  occ_t scan_limit;
  ids_t scan_ids;
  ids_t scan_id_room;
  ids_t scan_id_headroom;

  modport adm(
      output arr_valid,
      output arr_group,
      output arr_shared,
      output arr_headroom,
      output arr_limit,
      output arr_ids,
      output arr_id_room,
      output arr_id_headroom,
      input scan_group,
      output scan_shared,
      output scan_headroom,
      output scan_limit,
      output scan_ids,
      output scan_id_room,
      output scan_id_headroom
  );

  modport pfc(
      input arr_valid,
      input arr_group,
      input arr_shared,
      input arr_headroom,
      input arr_limit,
      input arr_ids,
      input arr_id_room,
      input arr_id_headroom,
      output scan_group,
      input scan_shared,
      input scan_headroom,
      input scan_limit,
      input scan_ids,
      input scan_id_room,
      input scan_id_headroom
  );
endinterface
