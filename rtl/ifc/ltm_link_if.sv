// Admitted beats toward the queue link manager: cell-link writes and appends
interface ltm_link_if;
  import ltm_pkg::*;

  // cell_link[link_cell] <= link_next, for every non-first cell of a packet
  logic                   link_valid;
  cell_t                  link_cell;
  cell_t                  link_next;
  // Halves whose cell link RAMs take this write
  logic   [   HALVES-1:0] link_halves;

  // Append of one packet (or replica) at the tail of a queue
  logic                   app_valid;
  queue_t                 app_queue;
  node_t                  app_node;
  desc_t                  app_desc;

  // Zero for an append to one queue. From admission, a multicast packet carries
  // the ports of its kept replicas here (two or more), its class in the class
  // bits of app_queue, app_desc.mcast set and app_desc.rcount_m1 = R - 1, and
  // its app_node is not used.
  logic   [NUM_PORTS-1:0] app_mask;

  // ECN marks of a multicast append, one per kept replica. Zero with app_mask, where
  // app_desc.ce carries the mark.
  logic   [NUM_PORTS-1:0] app_marks;

  modport src(
      output link_valid,
      output link_cell,
      output link_next,
      output link_halves,
      output app_valid,
      output app_queue,
      output app_node,
      output app_desc,
      output app_mask,
      output app_marks
  );

  modport dst(
      input link_valid,
      input link_cell,
      input link_next,
      input link_halves,
      input app_valid,
      input app_queue,
      input app_node,
      input app_desc,
      input app_mask,
      input app_marks
  );
endinterface
