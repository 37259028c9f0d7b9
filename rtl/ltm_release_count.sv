// Release counts of multicast cells. Every release port goes through the same
// three stages (read, update, write), and count lane r carries the counted
// release of egress port r or, when that one has none, of internal port r. The
// count of a cell is the sum modulo 8 of one partial count per count lane, and
// a cell is freed when the sum shows R-1 earlier releases. We keep a copy of each
// partial count per reading lane, so every RAM has one read and one write a cycle.
module ltm_release_count
  import ltm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  swept,
    input  logic  [REL_PORTS-1:0] in_valid,
    input  logic  [REL_PORTS-1:0] in_counted,
    input  cell_t                 in_cell     [REL_PORTS],
    input  tag_t                  in_tag      [REL_PORTS],
    input  logic  [REL_PORTS-1:0] in_charged,
    output logic  [REL_PORTS-1:0] free_valid,
    output cell_t                 free_cell   [REL_PORTS],
    output tag_t                  free_tag    [REL_PORTS],
    output logic  [REL_PORTS-1:0] free_charged
);

  typedef logic [RCOUNT_W-1:0] count_t;

  // Read stage, one per count lane
  logic   [    LANES-1:0]            read_valid;
  cell_t                             read_cell        [    LANES];
  count_t                            read_limit       [    LANES];
  logic   [    LANES-1:0][LANES-1:0] hit_update;
  logic   [    LANES-1:0][LANES-1:0] hit_write;
  count_t                            read_data        [    LANES] [LANES];
  logic                              read_same;

  // Update stage
  logic   [REL_PORTS-1:0]            update_valid;
  logic   [REL_PORTS-1:0]            update_counted;
  logic   [REL_PORTS-1:0]            update_charged;
  cell_t                             update_cell      [REL_PORTS];
  tag_t                              update_tag       [REL_PORTS];
  logic   [    LANES-1:0]            update_read;
  cell_t                             update_addr      [    LANES];
  count_t                            update_limit     [    LANES];
  logic   [    LANES-1:0][LANES-1:0] update_hit_write;
  logic   [    LANES-1:0][LANES-1:0] update_hit_last;
  logic                              update_same;
  count_t                            first_next;
  count_t                            count_sum        [    LANES];
  logic   [    LANES-1:0]            complete;
  count_t                            next_count       [    LANES];

  // Write stage and the count written one cycle earlier
  logic   [    LANES-1:0]            write_valid;
  cell_t                             write_addr       [    LANES];
  count_t                            write_count      [    LANES];
  count_t                            last_count       [    LANES];

  // Sweep
  cell_t                             sweep_cell;

  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      read_valid[r] = (in_valid[r] && in_counted[r]) || (in_valid[LANES+r] && in_counted[LANES+r]);
      if (in_valid[r] && in_counted[r]) begin
        read_cell[r]  = in_cell[r];
        read_limit[r] = in_tag[r].rcount_m1;
      end else begin
        read_cell[r]  = in_cell[LANES+r];
        read_limit[r] = in_tag[LANES+r].rcount_m1;
      end
    end
  end

  // A count still in the pipeline is newer than the RAM, and the RAM returns
  // undefined data when the entry is written in the cycle it is read.
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      for (int unsigned w = 0; w < LANES; w++) begin
        hit_update[r][w] = update_read[w] && (update_addr[w] == read_cell[r]);
        hit_write[r][w]  = write_valid[w] && (write_addr[w] == read_cell[r]);
      end
    end
  end

  // Partial count RAMs, written by lane w and read by lane r
  for (genvar w = 0; w < LANES; w++) begin : g_writer
    for (genvar r = 0; r < LANES; r++) begin : g_reader
      ltm_ram_1r1w #(
          .DEPTH(NUM_CELLS),
          .WIDTH(RCOUNT_W)
      ) u_counts (
          .clk    (clk),
          .rd_en  (read_valid[r]),
          .rd_addr(read_cell[r]),
          .rd_data(read_data[r][w]),
          .wr_en  (write_valid[w] || !swept),
          .wr_addr(swept ? write_addr[w] : sweep_cell),
          .wr_data(swept ? write_count[w] : '0)
      );
    end
  end

  // Two updates of one cell in a cycle act as lane 0, then lane 1, so lane 1
  // takes lane 0's new count in the same cycle
  if (LANES > 1) begin : g_same
    assign read_same  = &read_valid && (read_cell[0] == read_cell[1]);
    assign first_next = next_count[0];
  end else begin : g_single
    assign read_same  = 1'b0;
    assign first_next = '0;
  end

  for (genvar r = 0; r < LANES; r++) begin : g_update
    localparam logic [LANES-1:0] EARLIER = LANES'((1 << r) - 1);

    count_t old  [LANES];
    count_t sum;
    count_t next;
    logic   done;

    always_comb begin
      for (int unsigned w = 0; w < LANES; w++) begin
        if (EARLIER[w] && update_same) begin
          old[w] = first_next;
        end else if (update_hit_write[r][w]) begin
          old[w] = write_count[w];
        end else if (update_hit_last[r][w]) begin
          old[w] = last_count[w];
        end else begin
          old[w] = read_data[r][w];
        end
      end

      sum = '0;
      for (int unsigned w = 0; w < LANES; w++) begin
        sum = sum + old[w];
      end
      done = (sum == update_limit[r]);

      // The completing lane cancels the other lanes' partial counts, so the sum is
      // back to zero without a write to their RAMs
      next = old[r] + 1'b1;
      if (done) begin
        next = '0;
        for (int unsigned w = 0; w < LANES; w++) begin
          if (w != r) begin
            next = next - old[w];
          end
        end
      end
    end

    assign count_sum[r]  = sum;
    assign complete[r]   = done;
    assign next_count[r] = next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= '0;
      update_read  <= '0;
      free_valid   <= '0;
      write_valid  <= '0;
    end else begin
      update_valid <= in_valid;
      update_read  <= read_valid;
      for (int unsigned port = 0; port < REL_PORTS; port++) begin
        free_valid[port] <= update_valid[port] && (!update_counted[port] || complete[port%LANES]);
      end
      write_valid <= update_read;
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
    update_same      <= read_same;

    free_charged     <= update_charged;
    free_cell        <= update_cell;
    free_tag         <= update_tag;
    write_addr       <= update_addr;
    write_count      <= next_count;
    last_count       <= write_count;
  end

  // Sweep of every count RAM after reset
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
