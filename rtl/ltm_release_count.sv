// Release counts of multicast cells. Both release lanes go through the same
// three stages (read, update, write). A counted release reads the count of its
// cell, and the cell is freed when the count shows R-1 earlier releases, at
// which point the count goes back to zero. Other releases ride along, so a
// cell leaves at the same stage either way and each lane frees at most one
// cell per cycle. After reset the count RAM is swept to zero before `swept`.
module ltm_release_count
  import ltm_pkg::*;
#(
    localparam int unsigned REL_PORTS = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              swept,
    input  logic  [REL_PORTS-1:0] in_valid,
    input  logic  [REL_PORTS-1:0] in_counted,
    input  cell_t             in_cell     [REL_PORTS],
    input  tag_t              in_tag      [REL_PORTS],
    input  logic  [REL_PORTS-1:0] in_charged,
    output logic  [REL_PORTS-1:0] free_valid,
    output cell_t             free_cell   [REL_PORTS],
    output tag_t              free_tag    [REL_PORTS],
    output logic  [REL_PORTS-1:0] free_charged
);

  typedef logic [RCOUNT_W-1:0] count_t;

  // Read stage
  logic               read_valid;
  cell_t              read_cell;
  count_t             read_limit;
  logic               hit_update;
  logic               hit_write;
  count_t             read_data;

  // Update stage
  logic   [REL_PORTS-1:0] update_valid;
  logic   [REL_PORTS-1:0] update_counted;
  logic   [REL_PORTS-1:0] update_charged;
  cell_t              update_cell      [REL_PORTS];
  tag_t               update_tag       [REL_PORTS];
  logic               update_read;
  cell_t              update_addr;
  count_t             update_limit;
  logic               update_hit_write;
  logic               update_hit_last;
  count_t             old_count;
  logic               complete;
  count_t             next_count;

  // Write stage and the count written one cycle earlier
  logic               write_valid;
  cell_t              write_addr;
  count_t             write_count;
  count_t             last_count;

  // Sweep
  cell_t              sweep_cell;

  always_comb begin
    read_valid = |(in_valid & in_counted);
    if (in_valid[0] && in_counted[0]) begin
      read_cell  = in_cell[0];
      read_limit = in_tag[0].rcount_m1;
    end else begin
      read_cell  = in_cell[1];
      read_limit = in_tag[1].rcount_m1;
    end
  end

  // A count still in the pipeline is newer than the RAM, and the RAM returns
  // undefined data when the entry is written in the cycle it is read.
  assign hit_update = update_read && (update_addr == read_cell);
  assign hit_write  = write_valid && (write_addr == read_cell);

  ltm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(RCOUNT_W)
  ) u_counts (
      .clk    (clk),
      .rd_en  (read_valid),
      .rd_addr(read_cell),
      .rd_data(read_data),
      .wr_en  (write_valid || !swept),
      .wr_addr(swept ? write_addr : sweep_cell),
      .wr_data(swept ? write_count : '0)
  );

  always_comb begin
    if (update_hit_write) begin
      old_count = write_count;
    end else if (update_hit_last) begin
      old_count = last_count;
    end else begin
      old_count = read_data;
    end
    complete   = (old_count == update_limit);
    next_count = complete ? '0 : old_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= '0;
      update_read  <= 1'b0;
      free_valid   <= '0;
      write_valid  <= 1'b0;
    end else begin
      update_valid <= in_valid;
      update_read  <= read_valid;
      free_valid   <= update_valid & (~update_counted | {REL_PORTS{complete}});
      write_valid  <= update_read;
    end
  end

  always_ff @(posedge clk) begin
    update_counted   <= in_counted;
    update_charged   <= in_charged;
    update_cell      <= in_cell;
    update_tag       <= in_tag;
    update_addr      <= read_cell;
    update_limit     <= read_limit;
    update_hit_write <= hit_update;
    update_hit_last  <= hit_write;

    free_charged     <= update_charged;
    free_cell        <= update_cell;
    free_tag         <= update_tag;
    write_addr       <= update_addr;
    write_count      <= next_count;
    last_count       <= write_count;
  end

  // Sweep of the count RAM after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept      <= 1'b0;
      sweep_cell <= '0;
    end else if (!swept) begin
      sweep_cell <= sweep_cell + 1'b1;
      if (sweep_cell == cell_t'(NUM_CELLS - 1)) begin
        swept <= 1'b1;
      end
    end
  end

endmodule
