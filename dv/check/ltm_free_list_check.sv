// Checker bound into every ltm_free_list: handshake, bounds and the ownership of every entry
module ltm_free_list_check #(
    parameter  int unsigned WIDTH            = 14,
    parameter  int unsigned COUNT            = 16384,
    parameter  int unsigned PUSHES           = 2,
    parameter  int unsigned POPS             = 1,
    localparam int unsigned COUNT_W          = $clog2(COUNT + 1),
    localparam int unsigned PACK             = 4,
    localparam int unsigned WORDS            = COUNT / PACK,
    localparam int unsigned LEVEL_W          = $clog2(WORDS + 1),
    localparam int unsigned PREFETCH_DEPTH   = 16,
    localparam int unsigned PREFETCH_PTR_W   = 4,
    localparam int unsigned PREFETCH_LEVEL_W = 5,
    localparam int unsigned SPILL_DEPTH      = 8,
    localparam int unsigned SPILL_PTR_W      = 3,
    localparam int unsigned SPILL_LEVEL_W    = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [          PUSHES-1:0]            push_valid,
    input logic [           WIDTH-1:0]            push_entry    [        PUSHES],
    input logic [            POPS-1:0]            pop_valid,
    input logic [            POPS-1:0]            pop_ready,
    input logic [            POPS-1:0][WIDTH-1:0] pop_entry,
    input logic [         COUNT_W-1:0]            free_count,
    input logic [           WIDTH-1:0]            prefetch      [PREFETCH_DEPTH],
    input logic [  PREFETCH_PTR_W-1:0]            prefetch_head,
    input logic [PREFETCH_LEVEL_W-1:0]            prefetch_level,
    input logic [           WIDTH-1:0]            spill         [   SPILL_DEPTH],
    input logic [     SPILL_PTR_W-1:0]            spill_head,
    input logic [   SPILL_LEVEL_W-1:0]            spill_level,
    input logic                                   spill_write,
    input logic [      PACK*WIDTH-1:0]            spill_word,
    input logic [         LEVEL_W-1:0]            ram_words,
    input logic [         LEVEL_W-1:0]            fresh_word,
    input logic                                   refill_valid,
    input logic                                   refill_fresh,
    input logic [           WIDTH-1:0]            refill_entry  [          PACK]
);

  logic [COUNT_W+2:0] held;

  assign held = (COUNT_W + 3)'(prefetch_level) + (COUNT_W + 3)'(spill_level)
      + (COUNT_W + 3)'(PACK) * ((COUNT_W + 3)'(ram_words) + (COUNT_W + 3)'(refill_valid)
      + (COUNT_W + 3)'(WORDS) - (COUNT_W + 3)'(fresh_word));

  localparam int unsigned TALLY_W = COUNT_W + 2;

  typedef logic [WIDTH-1:0] entry_t;
  typedef logic [TALLY_W-1:0] tally_t;

  // Entries handed out and not yet pushed back
  logic   [COUNT-1:0] out;
  tally_t             out_total;

  // One watched entry, drawn at reset, and its copies in the RAM, counted as spill words
  // are written and refill words come back
  entry_t             watch;
  tally_t             ram_copies;
  tally_t             listed;

  logic   [ POPS-1:0] popped;
  tally_t             pushes;
  tally_t             pops;

  assign popped = pop_valid & pop_ready;

  always_comb begin
    pushes = '0;
    for (int unsigned lane = 0; lane < PUSHES; lane++) begin
      pushes = pushes + tally_t'(push_valid[lane]);
    end
    pops = '0;
    for (int unsigned index = 0; index < POPS; index++) begin
      pops = pops + tally_t'(popped[index]);
    end
  end

  function automatic tally_t copies_in_word(input logic [PACK*WIDTH-1:0] word, input entry_t entry);
    tally_t total;
    total = '0;
    for (int unsigned index = 0; index < PACK; index++) begin
      total = total + tally_t'(word[index*WIDTH+:WIDTH] == entry);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < COUNT; index++) begin
        out[index] <= 1'b0;
      end
      out_total  <= '0;
      watch      <= entry_t'($urandom_range(COUNT - 1));
      ram_copies <= '0;
    end else begin
      for (int unsigned lane = 0; lane < PUSHES; lane++) begin
        if (push_valid[lane]) begin
          out[push_entry[lane]] <= 1'b0;
        end
      end
      for (int unsigned index = 0; index < POPS; index++) begin
        if (popped[index]) begin
          out[pop_entry[index]] <= 1'b1;
        end
      end
      out_total <= out_total + pops - pushes;
      ram_copies <= ram_copies + (spill_write ? copies_in_word(
          spill_word, watch
      ) : '0) - ((refill_valid && !refill_fresh) ? copies_in_word(
          {refill_entry[3], refill_entry[2], refill_entry[1], refill_entry[0]}, watch
      ) : '0);
    end
  end

  always_comb begin
    listed = ram_copies;
    for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      if (PREFETCH_LEVEL_W'(slot) < prefetch_level
          && prefetch[prefetch_head+PREFETCH_PTR_W'(slot)] == watch) begin
        listed = listed + 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < SPILL_DEPTH; slot++) begin
      if (SPILL_LEVEL_W'(slot) < spill_level && spill[spill_head+SPILL_PTR_W'(slot)] == watch) begin
        listed = listed + 1'b1;
      end
    end
    // A word read from the RAM stays in ram_copies until its refill cycle ends
    if (refill_valid && refill_fresh) begin
      for (int unsigned index = 0; index < PACK; index++) begin
        if (refill_entry[index] == watch) begin
          listed = listed + 1'b1;
        end
      end
    end
    if (LEVEL_W'(watch >> 2) >= fresh_word) begin
      listed = listed + 1'b1;
    end
  end

  // Offer handshake. Offers are taken in order from the head, so an offer not
  // taken stays put while nothing ahead of it is taken.
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid[0] && !pop_ready[0] |=> pop_valid[0]);
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid[0] && !pop_ready[0] |=> $stable(
      pop_entry[0]
  ));
  for (genvar index = 0; index < POPS; index++) begin : g_offer
    a_pop_known :
    assert property (@(posedge clk) disable iff (!rst_n) pop_valid[index] |-> !$isunknown(
        pop_entry[index]
    ));
    if (index > 0) begin : g_later
      a_pop_in_order :
      assert property (@(posedge clk) disable iff (!rst_n) pop_valid[index] |-> pop_valid[index-1]);
      a_pop_prefix :
      assert property (@(posedge clk) disable iff (!rst_n) popped[index] |-> popped[index-1]);
      a_pop_distinct :
      assert property (@(posedge clk) disable iff (!rst_n) pop_valid[index] |-> pop_entry[index] != pop_entry[0]);
    end
  end

  // Buffer bounds
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_level <= PREFETCH_LEVEL_W'(PREFETCH_DEPTH));
  a_refill_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_valid |-> prefetch_level <= PREFETCH_LEVEL_W'(PREFETCH_DEPTH - PACK));
  a_spill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) spill_level < SPILL_LEVEL_W'(SPILL_DEPTH));
  // A whole spill word goes to the RAM as soon as it is complete
  a_spill_word_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_level <= SPILL_LEVEL_W'(PACK + PUSHES - 1));
  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_words <= LEVEL_W'(WORDS) && fresh_word <= LEVEL_W'(WORDS));
  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n) spill_write |-> ram_words < LEVEL_W'(WORDS));

  // Every free entry is in exactly one place
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= COUNT_W'(COUNT));
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held == (COUNT_W + 3)'(free_count));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> free_count == $past(
      free_count
  ) + COUNT_W'($past(
      pushes
  )) - COUNT_W'($past(
      pops
  )));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing handed out twice, pushed back twice or lost
  for (genvar index = 0; index < POPS; index++) begin : g_pop
    a_alloc_free :
    assert property (popped[index] |-> !out[pop_entry[index]]);
  end
  for (genvar lane = 0; lane < PUSHES; lane++) begin : g_push
    a_push_out :
    assert property (push_valid[lane] |-> out[push_entry[lane]]);
    for (genvar other = 0; other < lane; other++) begin : g_other
      a_free_once :
      assert property (push_valid[lane] && push_valid[other] |-> push_entry[lane] != push_entry[other]);
    end
  end
  a_listed_once :
  assert property (listed == tally_t'(!out[watch]))
  else
    $error(
        "entry %0d listed %0d times, out %0b, ram copies %0d",
        $sampled(
            watch
        ),
        $sampled(
            listed
        ),
        $sampled(
            out[watch]
        ),
        $sampled(
            ram_copies
        )
    );
  a_count :
  assert property (tally_t'(free_count) + out_total == tally_t'(COUNT));

endmodule
