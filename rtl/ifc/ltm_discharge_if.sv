// Ingress discharge of freed cells, one lane per release port
interface ltm_discharge_if;
  import ltm_pkg::*;

  localparam int unsigned REL_PORTS = 2;

  logic [REL_PORTS-1:0] valid;
  tag_t             tag   [REL_PORTS];

  modport pool(output valid, output tag);

  modport adm(input valid, input tag);
endinterface
