// Free list of the entries 0 to COUNT-1. The entries live in a FIFO in one
// single-port RAM, four to a word, and a prefetch FIFO in flops offers POPS
// entries per cycle, taken in order from the head. Pushed entries skip the RAM
// while the prefetch FIFO has room and otherwise gather in a spill buffer until
// a whole word can be written. After reset a never-used word counter stands in
// for the RAM, so the RAM is never cleared.
module ltm_free_list #(
    parameter  int unsigned WIDTH   = 14,
    parameter  int unsigned COUNT   = 16384,
    parameter  int unsigned PUSHES  = 2,
    parameter  int unsigned POPS    = 1,
    localparam int unsigned COUNT_W = $clog2(COUNT + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ PUSHES-1:0]            push_valid,
    input  logic [  WIDTH-1:0]            push_entry[PUSHES],
    output logic [   POPS-1:0]            pop_valid,
    input  logic [   POPS-1:0]            pop_ready,
    output logic [   POPS-1:0][WIDTH-1:0] pop_entry,
    output logic [COUNT_W-1:0]            free_count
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

  localparam int unsigned PUSH_COUNT_W = $clog2(PUSHES + 1);
  localparam int unsigned OFFER_W = $clog2(2 * PUSHES + 1);
  localparam int unsigned POP_COUNT_W = $clog2(POPS + 1);

  // A refill starts only at or below this level, so the word it returns and
  // the direct pushes of both cycles fit even without a pop in between. With
  // more than one pop a cycle the next refill may start while a word is on its
  // way, which counts against the level.
  localparam int unsigned REFILL_LEVEL = PREFETCH_DEPTH - PACK - PUSHES;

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

  logic            [   POP_COUNT_W-1:0] pop_count;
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
  logic            [  PUSH_COUNT_W-1:0] lane_count;
  logic            [  PUSH_COUNT_W-1:0] lane_rank      [        PUSHES];
  logic            [  PUSH_COUNT_W-1:0] spill_offer;
  logic            [       OFFER_W-1:0] offer;
  logic            [  PUSH_COUNT_W-1:0] direct_count;
  logic            [  PUSH_COUNT_W-1:0] direct_lanes;
  logic            [        PUSHES-1:0] lane_direct;
  logic            [        PUSHES-1:0] lane_spill;
  logic            [         WIDTH-1:0] direct_entry   [        PUSHES];
  logic            [         WIDTH-1:0] spill_entry    [        PUSHES];
  logic            [  PUSH_COUNT_W-1:0] spill_push;
  logic            [               2:0] spill_pop;

  logic            [         WIDTH-1:0] prefetch_wdata [PREFETCH_DEPTH];
  logic            [PREFETCH_DEPTH-1:0] prefetch_we;
  logic            [         WIDTH-1:0] spill_wdata    [   SPILL_DEPTH];
  logic            [   SPILL_DEPTH-1:0] spill_we;

  function automatic addr_t next_word(input addr_t word);
    return (word == addr_t'(WORDS - 1)) ? '0 : word + 1'b1;
  endfunction

  // Offer side. Takes must be a prefix of the offers.
  always_comb begin
    pop_count = '0;
    for (int unsigned index = 0; index < POPS; index++) begin
      pop_valid[index] = (prefetch_level > prefetch_level_t'(index));
      pop_entry[index] = prefetch[prefetch_head+prefetch_ptr_t'(index)];
      if (pop_valid[index] && pop_ready[index]) begin
        pop_count = pop_count + 1'b1;
      end
    end
  end

  // RAM port: whole spill words first, reads in the other cycles
  assign fresh_left  = (fresh_word != level_t'(WORDS));
  assign spill_write = (spill_level >= spill_level_t'(PACK));

  if (POPS > 1) begin : g_refill_overlap
    assign refill_start = (prefetch_level + refill_size <= prefetch_level_t'(REFILL_LEVEL))
        && (fresh_left || (ram_words != '0 && !spill_write));
  end else begin : g_refill_single
    assign refill_start = !refill_valid && (prefetch_level <= prefetch_level_t'(REFILL_LEVEL))
        && (fresh_left || (ram_words != '0 && !spill_write));
  end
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

  assign refill_size = refill_valid ? prefetch_level_t'(PACK) : '0;

  // Direct pushes: pushed entries first, then the oldest spill entries
  always_comb begin
    room = prefetch_level_t'(PREFETCH_DEPTH) - prefetch_level - refill_size;
    lane_count = '0;
    for (int unsigned lane = 0; lane < PUSHES; lane++) begin
      lane_rank[lane] = lane_count;
      lane_count = lane_count + PUSH_COUNT_W'(push_valid[lane]);
    end

    if (spill_write) begin
      spill_offer = '0;
    end else if (spill_level >= spill_level_t'(PUSHES)) begin
      spill_offer = PUSH_COUNT_W'(PUSHES);
    end else begin
      spill_offer = PUSH_COUNT_W'(spill_level);
    end
    offer = OFFER_W'(lane_count) + OFFER_W'(spill_offer);

    direct_count = PUSH_COUNT_W'(PUSHES);
    if (offer < OFFER_W'(direct_count)) begin
      direct_count = PUSH_COUNT_W'(offer);
    end
    if (room < prefetch_level_t'(direct_count)) begin
      direct_count = PUSH_COUNT_W'(room);
    end

    direct_lanes = '0;
    spill_push   = '0;
    for (int unsigned lane = 0; lane < PUSHES; lane++) begin
      lane_direct[lane] = push_valid[lane] && (lane_rank[lane] < direct_count);
      lane_spill[lane] = push_valid[lane] && !lane_direct[lane];
      direct_lanes = direct_lanes + PUSH_COUNT_W'(lane_direct[lane]);
      spill_push = spill_push + PUSH_COUNT_W'(lane_spill[lane]);
    end
    spill_pop = direct_count - direct_lanes;
    if (spill_write) begin
      spill_pop = 3'(PACK);
    end
    prefetch_push = refill_size + prefetch_level_t'(direct_count);

    // Pushed entries in lane order, then spill entries from the head
    for (int unsigned slot = 0; slot < PUSHES; slot++) begin
      direct_entry[slot] = spill[spill_head+spill_ptr_t'(slot)-spill_ptr_t'(lane_count)];
      spill_entry[slot]  = push_entry[PUSHES-1];
      for (int unsigned lane = 0; lane < PUSHES; lane++) begin
        if (push_valid[lane] && lane_rank[lane] == PUSH_COUNT_W'(slot)) begin
          direct_entry[slot] = push_entry[lane];
        end
        if (lane_spill[lane] && lane_rank[lane] == PUSH_COUNT_W'(slot) + direct_lanes) begin
          spill_entry[slot] = push_entry[lane];
        end
      end
    end
  end

  // Entry writes, returned word ahead of the direct pushes
  always_comb begin
    for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      prefetch_ptr_t offset;
      prefetch_ptr_t direct_offset;
      offset = prefetch_ptr_t'(slot) - prefetch_tail;
      direct_offset = offset - prefetch_ptr_t'(refill_size);
      prefetch_we[slot] = 1'b0;
      prefetch_wdata[slot] = direct_entry[direct_offset[PUSH_COUNT_W-2:0]];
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
      spill_wdata[slot] = spill_entry[offset[PUSH_COUNT_W-2:0]];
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
      prefetch_head  <= prefetch_head + prefetch_ptr_t'(pop_count);
      prefetch_tail  <= prefetch_tail + prefetch_ptr_t'(prefetch_push);
      prefetch_level <= prefetch_level + prefetch_push - prefetch_level_t'(pop_count);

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

      free_count   <= free_count + COUNT_W'(lane_count) - COUNT_W'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (refill_start) begin
      refill_word <= addr_t'(fresh_word);
    end
  end

endmodule
