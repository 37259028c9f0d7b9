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
  localparam int unsigned NUM_MACROS = 4;
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{2048, 256, 128, 256};
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{39, 34, 64, 256};

  function automatic int unsigned tiles(input int unsigned index);
    return ((DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index])
         * ((WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index]);
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      if (tiles(
              index
          ) * MACRO_DEPTH[index] * MACRO_WIDTH[index] < tiles(
              best
          ) * MACRO_DEPTH[best] * MACRO_WIDTH[best]) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned M_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned M_WIDTH = MACRO_WIDTH[MACRO];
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
    assign macro_addr = M_ADDR_W'(addr);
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

      assign row_en = en && (row == ROW_W'(r));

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
