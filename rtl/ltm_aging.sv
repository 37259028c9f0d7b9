// Head-of-queue aging, not built yet: nothing ages
module ltm_aging
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ltm_age_if.aging       age,
          ltm_sched_cfg_if.aging sched_cfg,
          ltm_queue_if.aging     queue,
          ltm_egress_if.aging    egress,
          ltm_cfg_if.aging       cfg
);

  assign age.now = '0;
  assign age.due = '0;
  assign cfg.age_event = 1'b0;

endmodule
