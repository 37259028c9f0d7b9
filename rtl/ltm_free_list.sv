// Free list of the entries 0 to COUNT-1. The entries live in a FIFO in one
// single-port RAM, four to a word, and a prefetch FIFO in flops offers one
// entry per cycle. Pushed entries skip the RAM while the prefetch FIFO has
// room and otherwise gather in a spill buffer until a whole word can be
// written. After reset a never-used word counter stands in for the RAM, so
// the RAM is never cleared.
module ltm_free_list #(
    parameter  int unsigned WIDTH   = 14,
    parameter  int unsigned COUNT   = 16384,
    localparam int unsigned LANES   = 2,
    localparam int unsigned COUNT_W = $clog2(COUNT + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  LANES-1:0] push_valid,
    input  logic [  WIDTH-1:0] push_entry[LANES],
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_entry,
    output logic [COUNT_W-1:0] free_count
);

  localparam int unsigned PACK = 4;
  localparam int unsigned PACK_W = 2;
  localparam int unsigned WORDS = COUNT / PACK;
  localparam int unsigned WORD_W = PACK * WIDTH;
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned LEVEL_W = $clog2(WORDS + 1);

  localparam int unsigned PREFETCH_DEPTH = 16;
  localparam int unsigned PREFETCH_PTR_W = 4;
  localparam int unsigned PREFETCH_LEVEL_W = 5;
  localparam int unsigned SPILL_DEPTH = 8;
  localparam int unsigned SPILL_PTR_W = 3;
  localparam int unsigned SPILL_LEVEL_W = 4;

  // A refill starts only at or below this level, so the word it returns and
  // the direct pushes of both cycles fit even without a pop in between.
  localparam int unsigned REFILL_LEVEL = PREFETCH_DEPTH - PACK - LANES;

  typedef logic [PREFETCH_PTR_W-1:0] prefetch_ptr_t;
  typedef logic [PREFETCH_LEVEL_W-1:0] prefetch_level_t;
  typedef logic [SPILL_PTR_W-1:0] spill_ptr_t;
  typedef logic [SPILL_LEVEL_W-1:0] spill_level_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // Prefetch FIFO
  logic            [         WIDTH-1:0] prefetch       [PREFETCH_DEPTH];
  prefetch_ptr_t                        prefetch_head;
  prefetch_ptr_t                        prefetch_tail;
  prefetch_level_t                      prefetch_level;

  // Spill buffer
  logic            [         WIDTH-1:0] spill          [   SPILL_DEPTH];
  spill_ptr_t                           spill_head;
  spill_ptr_t                           spill_tail;
  spill_level_t                         spill_level;

  // RAM FIFO and the never-used words
  addr_t                                ram_head;
  addr_t                                ram_tail;
  level_t                               ram_words;
  level_t                               fresh_word;

  // Word on its way into the prefetch FIFO
  logic                                 refill_valid;
  logic                                 refill_fresh;
  addr_t                                refill_word;

  logic                                 pop;
  logic                                 fresh_left;
  logic                                 spill_write;
  logic                                 refill_start;
  logic                                 ram_read;
  logic            [        WORD_W-1:0] ram_rdata;
  logic            [        WORD_W-1:0] spill_word;
  logic            [         WIDTH-1:0] refill_entry   [          PACK];

  prefetch_level_t                      refill_size;
  prefetch_level_t                      room;
  prefetch_level_t                      prefetch_push;
  logic            [               1:0] lane_count;
  logic            [               1:0] spill_offer;
  logic            [               2:0] offer;
  logic            [               1:0] direct_count;
  logic            [               1:0] direct_lanes;
  logic            [         LANES-1:0] lane_direct;
  logic            [         LANES-1:0] lane_spill;
  logic            [         WIDTH-1:0] direct_entry   [         LANES];
  logic            [         WIDTH-1:0] spill_entry    [         LANES];
  logic            [               1:0] spill_push;
  logic            [               2:0] spill_pop;

  logic            [         WIDTH-1:0] prefetch_wdata [PREFETCH_DEPTH];
  logic            [PREFETCH_DEPTH-1:0] prefetch_we;
  logic            [         WIDTH-1:0] spill_wdata    [   SPILL_DEPTH];
  logic            [   SPILL_DEPTH-1:0] spill_we;

  function automatic addr_t next_word(input addr_t word);
    return (word == addr_t'(WORDS - 1)) ? '0 : word + 1'b1;
  endfunction

  // Offer side
  assign pop_valid = (prefetch_level != '0);
  assign pop_entry = prefetch[prefetch_head];
  assign pop = pop_valid && pop_ready;

  // RAM port: whole spill words first, reads in the other cycles
  assign fresh_left = (fresh_word != level_t'(WORDS));
  assign spill_write = (spill_level >= spill_level_t'(PACK));
  assign refill_start = !refill_valid && (prefetch_level <= prefetch_level_t'(REFILL_LEVEL))
      && (fresh_left || (ram_words != '0 && !spill_write));
  assign ram_read = refill_start && !fresh_left;

  always_comb begin
    for (int unsigned index = 0; index < PACK; index++) begin
      spill_word[index*WIDTH+:WIDTH] = spill[spill_head+spill_ptr_t'(index)];
      if (refill_fresh) begin
        refill_entry[index] = (WIDTH'(refill_word) << PACK_W) | WIDTH'(index);
      end else begin
        refill_entry[index] = ram_rdata[index*WIDTH+:WIDTH];
      end
    end
  end

  ltm_ram_1rw #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (spill_write || ram_read),
      .we   (spill_write),
      .addr (spill_write ? ram_tail : ram_head),
      .wdata(spill_word),
      .rdata(ram_rdata)
  );

  // Direct pushes: pushed entries first, then the oldest spill entries
  always_comb begin
    refill_size = refill_valid ? prefetch_level_t'(PACK) : '0;
    room = prefetch_level_t'(PREFETCH_DEPTH) - prefetch_level - refill_size;
    lane_count = 2'(push_valid[0]) + 2'(push_valid[1]);

    if (spill_write) begin
      spill_offer = '0;
    end else if (spill_level >= spill_level_t'(LANES)) begin
      spill_offer = 2'(LANES);
    end else begin
      spill_offer = 2'(spill_level);
    end
    offer = 3'(lane_count) + 3'(spill_offer);

    direct_count = 2'(LANES);
    if (offer < 3'(direct_count)) begin
      direct_count = 2'(offer);
    end
    if (room < prefetch_level_t'(direct_count)) begin
      direct_count = 2'(room);
    end

    lane_direct[0] = push_valid[0] && (direct_count != '0);
    lane_direct[1] = push_valid[1] && (push_valid[0] ? (direct_count == 2'd2) : (direct_count != '0));
    lane_spill = push_valid & ~lane_direct;
    direct_lanes = 2'(lane_direct[0]) + 2'(lane_direct[1]);
    spill_push = 2'(lane_spill[0]) + 2'(lane_spill[1]);
    spill_pop = spill_write ? 3'(PACK) : 3'(direct_count - direct_lanes);
    prefetch_push = refill_size + prefetch_level_t'(direct_count);

    if (push_valid[0]) begin
      direct_entry[0] = push_entry[0];
    end else if (push_valid[1]) begin
      direct_entry[0] = push_entry[1];
    end else begin
      direct_entry[0] = spill[spill_head];
    end
    if (&push_valid) begin
      direct_entry[1] = push_entry[1];
    end else if (|push_valid) begin
      direct_entry[1] = spill[spill_head];
    end else begin
      direct_entry[1] = spill[spill_head+1'b1];
    end

    spill_entry[0] = lane_spill[0] ? push_entry[0] : push_entry[1];
    spill_entry[1] = push_entry[1];
  end

  // Entry writes, returned word ahead of the direct pushes
  always_comb begin
    for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      prefetch_ptr_t offset;
      prefetch_ptr_t direct_offset;
      offset = prefetch_ptr_t'(slot) - prefetch_tail;
      direct_offset = offset - prefetch_ptr_t'(refill_size);
      prefetch_we[slot] = 1'b0;
      prefetch_wdata[slot] = direct_entry[direct_offset[0]];
      if (refill_valid && offset < prefetch_ptr_t'(PACK)) begin
        prefetch_we[slot] = 1'b1;
        prefetch_wdata[slot] = refill_entry[offset[PACK_W-1:0]];
      end else if (direct_offset < prefetch_ptr_t'(direct_count)) begin
        prefetch_we[slot] = 1'b1;
      end
    end

    for (int unsigned slot = 0; slot < SPILL_DEPTH; slot++) begin
      spill_ptr_t offset;
      offset = spill_ptr_t'(slot) - spill_tail;
      spill_we[slot] = (offset < spill_ptr_t'(spill_push));
      spill_wdata[slot] = spill_entry[offset[0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      if (prefetch_we[slot]) begin
        prefetch[slot] <= prefetch_wdata[slot];
      end
    end
    for (int unsigned slot = 0; slot < SPILL_DEPTH; slot++) begin
      if (spill_we[slot]) begin
        spill[slot] <= spill_wdata[slot];
      end
    end
  end

  // Levels and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_head  <= '0;
      prefetch_tail  <= '0;
      prefetch_level <= '0;
      spill_head     <= '0;
      spill_tail     <= '0;
      spill_level    <= '0;
      ram_head       <= '0;
      ram_tail       <= '0;
      ram_words      <= '0;
      fresh_word     <= '0;
      refill_valid   <= 1'b0;
      refill_fresh   <= 1'b0;
      free_count     <= COUNT_W'(COUNT);
    end else begin
      prefetch_head  <= prefetch_head + prefetch_ptr_t'(pop);
      prefetch_tail  <= prefetch_tail + prefetch_ptr_t'(prefetch_push);
      prefetch_level <= prefetch_level + prefetch_push - prefetch_level_t'(pop);

      spill_head     <= spill_head + spill_ptr_t'(spill_pop);
      spill_tail     <= spill_tail + spill_ptr_t'(spill_push);
      spill_level    <= spill_level + spill_level_t'(spill_push) - spill_level_t'(spill_pop);

      if (spill_write) begin
        ram_tail <= next_word(ram_tail);
      end
      if (ram_read) begin
        ram_head <= next_word(ram_head);
      end
      ram_words <= ram_words + level_t'(spill_write) - level_t'(ram_read);

      if (refill_start && fresh_left) begin
        fresh_word <= fresh_word + 1'b1;
      end
      refill_valid <= refill_start;
      refill_fresh <= fresh_left;

      free_count   <= free_count + COUNT_W'(lane_count) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (refill_start) begin
      refill_word <= addr_t'(fresh_word);
    end
  end

endmodule
