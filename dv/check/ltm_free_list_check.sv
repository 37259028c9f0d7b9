// Checker bound into every ltm_free_list: handshake, bounds and the ownership of every entry
module ltm_free_list_check #(
    parameter  int unsigned WIDTH            = 14,
    parameter  int unsigned COUNT            = 16384,
    localparam int unsigned LANES            = 2,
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
    input logic                        clk,
    input logic                        rst_n,
    input logic [           LANES-1:0] push_valid,
    input logic [           WIDTH-1:0] push_entry    [         LANES],
    input logic                        pop_valid,
    input logic                        pop_ready,
    input logic [           WIDTH-1:0] pop_entry,
    input logic [         COUNT_W-1:0] free_count,
    input logic [           WIDTH-1:0] prefetch      [PREFETCH_DEPTH],
    input logic [  PREFETCH_PTR_W-1:0] prefetch_head,
    input logic [PREFETCH_LEVEL_W-1:0] prefetch_level,
    input logic [           WIDTH-1:0] spill         [   SPILL_DEPTH],
    input logic [     SPILL_PTR_W-1:0] spill_head,
    input logic [   SPILL_LEVEL_W-1:0] spill_level,
    input logic                        spill_write,
    input logic [      PACK*WIDTH-1:0] spill_word,
    input logic [         LEVEL_W-1:0] ram_words,
    input logic [         LEVEL_W-1:0] fresh_word,
    input logic                        refill_valid,
    input logic                        refill_fresh,
    input logic [           WIDTH-1:0] refill_entry  [          PACK]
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

  logic               popped;

  assign popped = pop_valid && pop_ready;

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
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (push_valid[lane]) begin
          out[push_entry[lane]] <= 1'b0;
        end
      end
      if (popped) begin
        out[pop_entry] <= 1'b1;
      end
      out_total <= out_total + tally_t'(popped) - tally_t'(push_valid[0]) - tally_t'(push_valid[1]);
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

  // Offer handshake
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid);
  a_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> $stable(
      pop_entry
  ));
  a_pop_known :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !$isunknown(pop_entry));

  // Buffer bounds
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      prefetch_level <= PREFETCH_LEVEL_W'(PREFETCH_DEPTH));
  a_refill_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill_valid |-> prefetch_level <= PREFETCH_LEVEL_W'(PREFETCH_DEPTH - PACK));
  a_spill_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_level <= SPILL_LEVEL_W'(SPILL_DEPTH - LANES));
  // A whole spill word goes to the RAM as soon as it is complete
  a_spill_word_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      spill_level <= SPILL_LEVEL_W'(PACK + LANES - 1));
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
      push_valid[0]
  )) + COUNT_W'($past(
      push_valid[1]
  )) - COUNT_W'($past(
      pop_valid && pop_ready
  )));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing handed out twice, pushed back twice or lost
  a_alloc_free :
  assert property (popped |-> !out[pop_entry]);
  a_push_out_0 :
  assert property (push_valid[0] |-> out[push_entry[0]]);
  a_push_out_1 :
  assert property (push_valid[1] |-> out[push_entry[1]]);
  a_free_once :
  assert property (&push_valid |-> push_entry[0] != push_entry[1]);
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
