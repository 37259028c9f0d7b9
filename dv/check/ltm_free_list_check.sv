// Checker bound into every ltm_free_list
module ltm_free_list_check #(
    parameter  int unsigned WIDTH            = 14,
    parameter  int unsigned COUNT            = 16384,
    localparam int unsigned LANES            = 2,
    localparam int unsigned COUNT_W          = $clog2(COUNT + 1),
    localparam int unsigned PACK             = 4,
    localparam int unsigned WORDS            = COUNT / PACK,
    localparam int unsigned LEVEL_W          = $clog2(WORDS + 1),
    localparam int unsigned PREFETCH_DEPTH   = 16,
    localparam int unsigned PREFETCH_LEVEL_W = 5,
    localparam int unsigned SPILL_DEPTH      = 8,
    localparam int unsigned SPILL_LEVEL_W    = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [           LANES-1:0] push_valid,
    input logic                        pop_valid,
    input logic                        pop_ready,
    input logic [           WIDTH-1:0] pop_entry,
    input logic [         COUNT_W-1:0] free_count,
    input logic [PREFETCH_LEVEL_W-1:0] prefetch_level,
    input logic [   SPILL_LEVEL_W-1:0] spill_level,
    input logic [         LEVEL_W-1:0] ram_words,
    input logic [         LEVEL_W-1:0] fresh_word,
    input logic                        refill_valid,
    input logic                        spill_write
);

  logic [COUNT_W+2:0] held;

  assign held = (COUNT_W + 3)'(prefetch_level) + (COUNT_W + 3)'(spill_level)
      + (COUNT_W + 3)'(PACK) * ((COUNT_W + 3)'(ram_words) + (COUNT_W + 3)'(refill_valid)
      + (COUNT_W + 3)'(WORDS) - (COUNT_W + 3)'(fresh_word));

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

endmodule
