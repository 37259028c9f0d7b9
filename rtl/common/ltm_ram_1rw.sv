// Single-port RAM, one-cycle read latency. Arrays over 4,096 bits are tiled
// from the platform's single-port macros, picked for the fewest wasted bits.
module ltm_ram_1rw #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  // Candidate macros: 2048x39, 256x34, 128x64 and 256x256
  localparam int unsigned BITS_0 = ((DEPTH + 2047) / 2048) * ((WIDTH + 38) / 39) * 2048 * 39;
  localparam int unsigned BITS_1 = ((DEPTH + 255) / 256) * ((WIDTH + 33) / 34) * 256 * 34;
  localparam int unsigned BITS_2 = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64) * 128 * 64;
  localparam int unsigned BITS_3 = ((DEPTH + 255) / 256) * ((WIDTH + 255) / 256) * 256 * 256;
  localparam int unsigned BEST_01 = (BITS_1 < BITS_0) ? 1 : 0;
  localparam int unsigned BITS_01 = (BITS_1 < BITS_0) ? BITS_1 : BITS_0;
  localparam int unsigned BEST_23 = (BITS_3 < BITS_2) ? 3 : 2;
  localparam int unsigned BITS_23 = (BITS_3 < BITS_2) ? BITS_3 : BITS_2;
  localparam int unsigned MACRO = (BITS_23 < BITS_01) ? BEST_23 : BEST_01;
  localparam int unsigned M_DEPTH = (MACRO == 0) ? 2048 : (MACRO == 2) ? 128 : 256;
  localparam int unsigned M_WIDTH = (MACRO == 0) ? 39 : (MACRO == 1) ? 34 : (MACRO == 2) ? 64 : 256;
  localparam int unsigned M_ADDR_W = $clog2(M_DEPTH);
  localparam int unsigned ROWS = (DEPTH + M_DEPTH - 1) / M_DEPTH;
  localparam int unsigned COLS = (WIDTH + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end else begin : g_macros
    logic [COLS*M_WIDTH-1:0] wide_wdata;
    logic [COLS*M_WIDTH-1:0] row_rdata  [ROWS];
    logic [    M_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row;

    assign wide_wdata = (COLS * M_WIDTH)'(wdata);
    if (ADDR_W == M_ADDR_W) begin : g_addr_whole
      assign macro_addr = addr;
    end else begin : g_addr_cast
      assign macro_addr = M_ADDR_W'(addr);
    end
    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> M_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = WIDTH'(row_rdata[read_row]);

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_en;

      assign row_en = en && (row == ROW_W'($unsigned(r)));

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [M_WIDTH-1:0] tile_wdata;
        logic [M_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wide_wdata[c*M_WIDTH+:M_WIDTH];
        assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 1) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  end

endmodule
