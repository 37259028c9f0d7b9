// Cell link RAM with its write register and read forwarding
module ltm_cell_link
  import ltm_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  link_valid,
    input  cell_t link_cell,
    input  cell_t link_next,
    input  logic  rd_valid,
    input  cell_t rd_cell,
    output cell_t rd_next
);

  logic  write_valid;
  cell_t write_cell;
  cell_t write_next;
  logic  forward_new;
  logic  forward_old;
  logic  forward_valid;
  cell_t forward_next;
  cell_t ram_next;

  // Write register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= link_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid) begin
      write_cell <= link_cell;
      write_next <= link_next;
    end
  end

  ltm_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_valid),
      .rd_addr(rd_cell),
      .rd_data(ram_next),
      .wr_en  (write_valid),
      .wr_addr(write_cell),
      .wr_data(write_next)
  );

  // A read meets either the write offered this cycle, which the RAM has not
  // seen yet, or the registered one, which the RAM returns undefined. The
  // newer write wins when both match.
  assign forward_new = link_valid && (link_cell == rd_cell);
  assign forward_old = write_valid && (write_cell == rd_cell);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
    end else begin
      forward_valid <= rd_valid && (forward_new || forward_old);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      forward_next <= forward_new ? link_next : write_next;
    end
  end

  assign rd_next = forward_valid ? forward_next : ram_next;

endmodule
