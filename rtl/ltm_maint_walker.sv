// Maintenance walker. It releases every cell of flushed packets and partial
// chains, one work item at a time from a small FIFO. Each non-last cell's link
// is read before the cell is offered on the internal release port, so a freed
// cell is never read again. Items are counted per queue so that a flush knows
// when its packets are gone.
module ltm_maint_walker
  import ltm_pkg::*;
#(
    parameter int unsigned HALF = 0,
    parameter int unsigned WORK_DEPTH = 8,
    parameter int unsigned DRAIN_RESERVE = 5
) (
    input logic clk,
    input logic rst_n,

    // Work items
    input  logic                     push,
    input  cell_t                    push_cell,
    input  logic   [PKT_CELLS_W-1:0] push_cells,
    input  logic   [PKT_CELLS_W-1:0] push_resv_cells,
    input  tag_t                     push_tag,
    input  logic                     push_charged,
    input  logic                     push_tracked,
    input  queue_t                   push_queue,
    output logic                     room,
    output logic                     drain_room,

    // Cell-link read
    output logic  rd_want,
    input  logic  rd_grant,
    output cell_t rd_cell,
    input  cell_t rd_next,

    // Internal release port
    ltm_release_if.src maint_rel,

    // Queues of this half with items in the walker
    output logic [HALF_QUEUES-1:0] queue_busy
);

  typedef struct packed {
    cell_t                  first;
    logic [PKT_CELLS_W-1:0] cells;
    logic [PKT_CELLS_W-1:0] resv_cells;
    tag_t                   tag;
    logic                   charged;
    logic                   tracked;
    queue_t                 source_queue;
  } item_t;

  localparam int unsigned WORK_COUNT_W = $clog2(WORK_DEPTH + 1);
  localparam int unsigned ITEMS_W = $clog2(WORK_DEPTH + 2);

  item_t                     push_item;
  item_t                     head_item;
  logic                      work_empty;
  logic                      work_full;
  logic   [WORK_COUNT_W-1:0] work_count;

  logic                      busy;
  logic                      reading;
  logic                      link_done;
  cell_t                     cur_cell;
  cell_t                     next_cell;
  logic   [ PKT_CELLS_W-1:0] cur_left;
  logic   [ PKT_CELLS_W-1:0] cur_resv_left;
  tag_t                      cur_tag;
  logic                      cur_charged;
  logic                      cur_tracked;
  queue_t                    cur_queue;

  logic                      last;
  logic                      accept;
  logic                      finish;
  logic                      load;

  // Work FIFO
  always_comb begin
    push_item              = '0;
    push_item.first        = push_cell;
    push_item.cells        = push_cells;
    push_item.resv_cells   = push_resv_cells;
    push_item.tag          = push_tag;
    push_item.charged      = push_charged;
    push_item.tracked      = push_tracked;
    push_item.source_queue = push_queue;
  end

  ltm_fifo #(
      .DEPTH(WORK_DEPTH),
      .WIDTH($bits(item_t))
  ) u_work_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_item),
      .pop      (load),
      .pop_data (head_item),
      .empty    (work_empty),
      .full     (work_full),
      .count    (work_count)
  );

  assign room = !work_full;
  assign drain_room = (work_count <= WORK_COUNT_W'(WORK_DEPTH - DRAIN_RESERVE));

  // Walk and release
  assign last = (cur_left == PKT_CELLS_W'(1'b1));
  assign maint_rel.valid = busy && (last || link_done || reading);
  assign accept = maint_rel.valid && maint_rel.ready;
  assign finish = accept && last;
  assign load = (!busy || finish) && !work_empty;
  assign rd_want = busy && !last && !link_done && !reading;
  assign rd_cell = cur_cell;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      reading   <= 1'b0;
      link_done <= 1'b0;
    end else begin
      if (load) begin
        busy <= 1'b1;
      end else if (finish) begin
        busy <= 1'b0;
      end
      reading <= rd_want && rd_grant;
      if (load || accept) begin
        link_done <= 1'b0;
      end else if (reading) begin
        link_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_cell      <= head_item.first;
      cur_left      <= head_item.cells;
      cur_resv_left <= head_item.resv_cells;
      cur_tag       <= head_item.tag;
      cur_charged   <= head_item.charged;
      cur_tracked   <= head_item.tracked;
      cur_queue     <= head_item.source_queue;
    end else if (accept) begin
      cur_cell <= reading ? rd_next : next_cell;
      cur_left <= cur_left - 1'b1;
      if (cur_resv_left != '0) begin
        cur_resv_left <= cur_resv_left - 1'b1;
      end
    end

    if (reading && !accept) begin
      next_cell <= rd_next;
    end
  end

  assign maint_rel.ptr = cur_cell;
  assign maint_rel.charged = cur_charged;

  always_comb begin
    maint_rel.tag      = cur_tag;
    maint_rel.tag.resv = cur_tag.resv || (cur_resv_left != '0);
  end

  // Items per queue of this half, by local index (port number divided by HALVES, class)
  for (genvar q = 0; q < HALF_QUEUES; q++) begin : g_queue
    localparam queue_t QUEUE = queue_t'(((q / NUM_CLASSES) * HALVES + HALF) * NUM_CLASSES
                                        + q % NUM_CLASSES);
    logic [ITEMS_W-1:0] items;
    logic               add;
    logic               sub;

    assign add = push && push_tracked && (push_queue == QUEUE);
    assign sub = finish && cur_tracked && (cur_queue == QUEUE);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        items <= '0;
      end else if (add != sub) begin
        items <= add ? items + 1'b1 : items - 1'b1;
      end
    end

    assign queue_busy[q] = (items != '0);
  end

endmodule
