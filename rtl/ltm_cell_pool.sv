// Cell pointer manager (placeholder: ports only)
module ltm_cell_pool
  import ltm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 alloc_valid,
    input  logic                 alloc_ready,
    output cell_t                alloc_cell,
    input  logic                 rel_valid,
    input  cell_t                rel_cell,
    input  tag_t                 rel_tag,
           ltm_release_if.sink   drop_rel,
           ltm_release_if.sink   maint_rel,
           ltm_discharge_if.pool discharge,
           ltm_cfg_if.pool       cfg
);
  assign alloc_valid = 1'b0;
  assign alloc_cell = '0;
  assign drop_rel.ready = 1'b1;
  assign maint_rel.ready = 1'b1;
  assign discharge.valid = '0;
  assign discharge.tag = '{default: '0};
  assign cfg.init_done = 1'b0;
  assign cfg.free_count = '0;
  assign cfg.pool_empty = 1'b0;
  assign cfg.rel_early = 1'b0;
endmodule
