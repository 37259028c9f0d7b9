// Descriptor FIFO and read address register of one egress port.
// Popped descriptors wait in the FIFO, and the register holds the packet being
// sent: its current cell, the cells left and the fields that go out with every
// cell. A non-last cell reads its successor from the cell-link RAM in the cycle
// it is emitted, so the next cell is in the register two cycles later.
module ltm_port_walker
  import ltm_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Popped descriptor for this port
    input logic                    push,
    input cell_t                   push_head,
    input logic  [      LEN_W-1:0] push_len,
    input logic  [PKT_CELLS_W-1:0] push_cells,
    input logic  [PKT_CELLS_W-1:0] push_resv_cells,
    input logic  [    CLASS_W-1:0] push_tc,
    input logic                    push_ce,
    input tag_t                    push_tag,
    input lane_t                   push_lane,

    // Emission, the link read result and the hand-off to maintenance
    input logic  emit,
    input cell_t rd_next,
    input logic  hand_off,

    // Current cell
    output logic                    ready,
    output logic                    more,
    output cell_t                   current_cell,
    output logic                    sop,
    output logic  [      LEN_W-1:0] len,
    output logic  [    CLASS_W-1:0] tc,
    output logic                    ce,
    output tag_t                    tag,
    output lane_t                   lane,
    output logic  [PKT_CELLS_W-1:0] cells_left,
    output logic  [PKT_CELLS_W-1:0] resv_left,

    // Status
    output logic               idle,
    output logic [COUNT_W-1:0] committed
);

  typedef struct packed {
    cell_t                  head;
    logic [LEN_W-1:0]       len;
    logic [PKT_CELLS_W-1:0] cells;
    logic [PKT_CELLS_W-1:0] resv_cells;
    logic [CLASS_W-1:0]     tc;
    logic                   ce;
    tag_t                   tag;
    lane_t                  lane;
  } entry_t;

  localparam int unsigned FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);

  entry_t                    push_entry;
  entry_t                    head_entry;
  logic                      fifo_empty;
  logic                      fifo_full;
  logic   [FIFO_COUNT_W-1:0] fifo_count;
  logic                      load;
  logic                      release_cur;

  logic                      cur_valid;
  logic                      link_wait;
  cell_t                     cur_cell;
  logic   [ PKT_CELLS_W-1:0] cur_left;
  logic   [ PKT_CELLS_W-1:0] cur_resv_left;
  logic                      cur_sop;
  logic   [       LEN_W-1:0] cur_len;
  logic   [     CLASS_W-1:0] cur_tc;
  logic                      cur_ce;
  tag_t                      cur_tag;
  lane_t                     cur_lane;

  logic   [     COUNT_W-1:0] count_add;
  logic   [     COUNT_W-1:0] count_sub;
  logic   [     COUNT_W-1:0] cell_count;

  // Descriptor FIFO
  always_comb begin
    push_entry            = '0;
    push_entry.head       = push_head;
    push_entry.len        = push_len;
    push_entry.cells      = push_cells;
    push_entry.resv_cells = push_resv_cells;
    push_entry.tc         = push_tc;
    push_entry.ce         = push_ce;
    push_entry.tag        = push_tag;
    push_entry.lane       = push_lane;
  end

  ltm_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .pop      (load),
      .pop_data (head_entry),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // Read address register
  assign release_cur = (emit && !more) || hand_off;
  assign load = (!cur_valid || release_cur) && !fifo_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      link_wait <= 1'b0;
      cur_left  <= '0;
      cur_sop   <= 1'b0;
    end else begin
      if (load) begin
        cur_valid <= 1'b1;
      end else if (release_cur) begin
        cur_valid <= 1'b0;
      end
      link_wait <= emit && more;

      if (load) begin
        cur_left <= head_entry.cells;
        cur_sop  <= 1'b1;
      end else if (emit) begin
        cur_left <= cur_left - 1'b1;
        cur_sop  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_cell      <= head_entry.head;
      cur_resv_left <= head_entry.resv_cells;
      cur_len       <= head_entry.len;
      cur_tc        <= head_entry.tc;
      cur_ce        <= head_entry.ce;
      cur_tag       <= head_entry.tag;
      cur_lane      <= head_entry.lane;
    end else if (emit && cur_resv_left != '0) begin
      cur_resv_left <= cur_resv_left - 1'b1;
    end

    if (link_wait) begin
      cur_cell <= rd_next;
    end
  end

  assign ready = cur_valid && !link_wait;
  assign more = (cur_left != PKT_CELLS_W'(1'b1));
  assign current_cell = cur_cell;
  assign sop = cur_sop;
  assign len = cur_len;
  assign tc = cur_tc;
  assign ce = cur_ce;
  assign lane = cur_lane;
  assign cells_left = cur_left;
  assign resv_left = cur_resv_left;

  always_comb begin
    tag      = cur_tag;
    tag.resv = (cur_resv_left != '0);
  end

  // Committed cells, FIFO plus the rest of the current packet
  assign count_add = push ? COUNT_W'(push_cells) : '0;
  assign count_sub = hand_off ? COUNT_W'(cur_left) : COUNT_W'(emit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_count <= '0;
    end else begin
      cell_count <= cell_count + count_add - count_sub;
    end
  end

  // A full FIFO reads as saturated so that no further pick is made for the port
  assign committed = fifo_full ? '1 : cell_count;
  assign idle = (fifo_count == '0) && !cur_valid;

endmodule
