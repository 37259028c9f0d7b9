// One RAM shape driven at random and compared with an array
module ltm_ram_shape_test #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit TWO_PORT = 0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output int   errors
);
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] expected;
  logic              check;
  logic [ WIDTH-1:0] model    [DEPTH];
  bit                written  [DEPTH];

  initial errors = 0;

  // Random bits over the whole width, so every macro column sees data
  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] bits;
    for (int unsigned chunk = 0; chunk * 32 < WIDTH; chunk++) bits[chunk*32+:32] = $urandom;
    return bits[WIDTH-1:0];
  endfunction

  if (TWO_PORT) begin : g_two
    ltm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rd_en  (en),
        .rd_addr(addr),
        .rd_data(rdata),
        .wr_en  (we),
        .wr_addr(wr_addr),
        .wr_data(wdata)
    );
  end else begin : g_one
    ltm_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en || we),
        .we   (we),
        .addr (we ? wr_addr : addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // Stimulus on the falling edge, check on the rising edge
  always @(negedge clk) begin
    en <= 1'b0;
    we <= 1'b0;
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= random_data();
    if (TWO_PORT) begin
      en <= $urandom_range(1);
      we <= $urandom_range(1);
    end else if ($urandom_range(1)) begin
      we <= 1'b1;
    end else begin
      en <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (check && rdata !== expected) begin
      errors <= errors + 1;
      $error("RAM %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    check <= en && !we ? written[addr] : (en && TWO_PORT && written[addr] && !(we && wr_addr == addr));
    if (en) begin
      expected <= model[addr];
    end
    if (we) begin
      model[wr_addr]   <= wdata;
      written[wr_addr] <= 1'b1;
    end
  end
endmodule
