// Admitted beats toward the queue link manager: cell-link writes and appends
interface ltm_link_if;
  import ltm_pkg::*;

  // cell_link[link_cell] <= link_next, for every non-first cell of a packet
  logic   link_valid;
  cell_t  link_cell;
  cell_t  link_next;

  // Append of one packet (or replica) at the tail of a queue
  logic   app_valid;
  queue_t app_queue;
  node_t  app_node;
  desc_t  app_desc;

  modport src(
      output link_valid,
      output link_cell,
      output link_next,
      output app_valid,
      output app_queue,
      output app_node,
      output app_desc
  );

  modport dst(
      input link_valid,
      input link_cell,
      input link_next,
      input app_valid,
      input app_queue,
      input app_node,
      input app_desc
  );
endinterface
