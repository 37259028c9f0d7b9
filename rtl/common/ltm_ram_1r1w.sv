// Two-port RAM, one read and one write port, one-cycle read latency.
// Arrays over 4,096 bits are tiled from the platform's register-file macros.
// Narrow entries are packed several to a macro word and written through the
// bit mask, so a deep narrow array does not waste whole macros on width.
// A read and a write of the same entry in one cycle return undefined data.
module ltm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned M_DEPTH = 128;
  localparam int unsigned M_WIDTH = 64;
  localparam int unsigned M_ADDR_W = 7;

  function automatic int unsigned pack_factor();
    int unsigned factor;
    factor = 1;
    while (factor * 2 * WIDTH <= M_WIDTH && factor * 2 <= DEPTH) begin
      factor = factor * 2;
    end
    return factor;
  endfunction

  localparam int unsigned PACK = pack_factor();
  localparam int unsigned SLOT_W = (PACK > 1) ? $clog2(PACK) : 1;
  localparam int unsigned WORDS = (DEPTH + PACK - 1) / PACK;
  localparam int unsigned WORD_W = PACK * WIDTH;
  localparam int unsigned ROWS = (WORDS + M_DEPTH - 1) / M_DEPTH;
  localparam int unsigned COLS = (WORD_W + M_WIDTH - 1) / M_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned LINE_W = COLS * M_WIDTH;
  localparam int unsigned WORD_ADDR_W = (WORDS > M_DEPTH) ? $clog2(WORDS) : M_ADDR_W;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        if (wr_en && wr_addr == rd_addr) begin
          rd_data <= 'x;
        end else begin
          rd_data <= mem[rd_addr];
        end
      end
    end
  end else begin : g_macros
    logic [WORD_ADDR_W-1:0] rd_word;
    logic [WORD_ADDR_W-1:0] wr_word;
    logic [SLOT_W-1:0] rd_slot;
    logic [SLOT_W-1:0] wr_slot;
    logic [SLOT_W-1:0] read_slot;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] read_row;
    logic [LINE_W-1:0] line_wdata;
    logic [LINE_W-1:0] line_wmask;
    logic [LINE_W-1:0] row_rdata[2**ROW_W];
    logic [WORD_W-1:0] read_word;

    if (PACK > 1) begin : g_packed
      assign rd_slot = SLOT_W'(rd_addr);
      assign wr_slot = SLOT_W'(wr_addr);
      assign rd_word = WORD_ADDR_W'(rd_addr >> SLOT_W);
      assign wr_word = WORD_ADDR_W'(wr_addr >> SLOT_W);
    end else begin : g_unpacked
      assign rd_slot = '0;
      assign wr_slot = '0;
      always_comb begin
        rd_word = '0;
        wr_word = '0;
        rd_word[ADDR_W-1:0] = rd_addr;
        wr_word[ADDR_W-1:0] = wr_addr;
      end
    end

    if (ROWS > 1) begin : g_row
      assign rd_row = ROW_W'(rd_word >> M_ADDR_W);
      assign wr_row = ROW_W'(wr_word >> M_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_comb begin
      line_wdata = '0;
      line_wmask = '0;
      for (int unsigned slot = 0; slot < PACK; slot++) begin
        line_wdata[slot*WIDTH+:WIDTH] = wr_data;
        if (wr_slot == SLOT_W'(slot)) begin
          line_wmask[slot*WIDTH+:WIDTH] = '1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row  <= rd_row;
        read_slot <= rd_slot;
      end
    end

    assign read_word = row_rdata[read_row][WORD_W-1:0];
    always_comb begin
      rd_data = read_word[WIDTH-1:0];
      for (int unsigned slot = 1; slot < PACK; slot++) begin
        if (read_slot == SLOT_W'(slot)) begin
          rd_data = read_word[slot*WIDTH+:WIDTH];
        end
      end
    end

    // Row numbers past the last row are never addressed
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_spare_rows
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_row == ROW_W'($unsigned(r)));
      assign row_wr_en = wr_en && (wr_row == ROW_W'($unsigned(r)));

      for (genvar c = 0; c < COLS; c++) begin : g_cols
        logic [M_WIDTH-1:0] tile_rdata;

        assign row_rdata[r][c*M_WIDTH+:M_WIDTH] = tile_rdata;

        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word[M_ADDR_W-1:0]),
            .rdata_out(tile_rdata),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word[M_ADDR_W-1:0]),
            .wdata_in (line_wdata[c*M_WIDTH+:M_WIDTH]),
            .wmask_in (line_wmask[c*M_WIDTH+:M_WIDTH])
        );
      end
    end
  end

endmodule
