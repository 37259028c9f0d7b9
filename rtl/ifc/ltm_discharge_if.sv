// Ingress discharge of freed cells, one lane per release port
interface ltm_discharge_if;
  import ltm_pkg::*;

  localparam int unsigned LANES = 2;

  logic [LANES-1:0] valid;
  tag_t             tag   [LANES];

  modport pool(output valid, output tag);

  modport adm(input valid, input tag);
endinterface
