// Ingress discharge of freed cells, one slot per release port: egress lane l
// in slot l, internal port i in slot LANES + i
interface ltm_discharge_if;
  import ltm_pkg::*;

  logic [REL_PORTS-1:0] valid;
  tag_t                 tag   [REL_PORTS];

  modport pool(output valid, output tag);

  modport adm(input valid, input tag);
endinterface
