// Queue link manager (placeholder: ports only)
module ltm_queue_link
  import ltm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          ltm_link_if.dst        link,
          ltm_queue_if.qlink     queue,
          ltm_cell_link_if.qlink cell_link,
          ltm_port_if.qlink      port,
          ltm_cfg_if.qlink       cfg
);
  assign queue.done_valid = 1'b0;
  assign queue.done_queue = '0;
  assign queue.done_node = '0;
  assign queue.done_desc = '0;
  assign queue.done_tier = TIER_STRICT;
  assign queue.app_valid = 1'b0;
  assign queue.app_queue = '0;
  assign queue.empty = '1;
  assign cell_link.rd_next = '0;
  assign port.queues_empty = '1;
  assign cfg.stat_q_packets = '0;
endmodule
