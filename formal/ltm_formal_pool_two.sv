// Proof harness of the cell pool of the two-lane build: two allocation streams, two
// egress release lanes, both internal ports and the partial release counts
module ltm_formal_pool_two
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic cell, held constant
    input cell_t watch_cell,

    // Allocation on each stream, with the number of releases the cell will get
    input logic  [LANES-1:0]               alloc_take,
    input logic  [LANES-1:0][RCOUNT_W-1:0] alloc_rcount_m1,

    // Releases on the egress lanes, drops of each lane and the walkers of each half
    input logic  [ LANES-1:0] return_valid,
    input cell_t [ LANES-1:0] return_cell,
    input logic  [ LANES-1:0] drop_offer,
    input cell_t [ LANES-1:0] drop_offer_cell,
    input logic  [HALVES-1:0] maint_offer,
    input cell_t [HALVES-1:0] maint_offer_cell,
    input logic  [HALVES-1:0] maint_offer_charged
);

  localparam int unsigned TALLY_W = $clog2(NUM_CELLS + 1) + 1;
  localparam int unsigned SUM_W = RCOUNT_W + 4;
  localparam int unsigned PLACES = 46;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [RCOUNT_W:0] refs_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [RCOUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    W_FREE  = 2'd0,
    W_OUT   = 2'd1,
    W_FINAL = 2'd2
  } where_e;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  cell_t watch_held;

  always_ff @(posedge clk) begin
    watch_held <= watch_cell;
  end

  ltm_release_if drop_rel[LANES] ();
  ltm_release_if maint_rel[HALVES] ();
  ltm_discharge_if discharge ();
  ltm_cfg_if cfg ();

  logic  [LANES-1:0] alloc_valid;
  cell_t [LANES-1:0] alloc_cell;
  tag_t  [LANES-1:0] rel_tag;

  ltm_cell_pool u_cell_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_take),
      .alloc_cell (alloc_cell),
      .rel_valid  (return_valid),
      .rel_cell   (return_cell),
      .rel_tag    (rel_tag),
      .drop_rel   (drop_rel),
      .maint_rel  (maint_rel),
      .discharge  (discharge.pool),
      .cfg        (cfg.pool)
  );

  // Cells outside: the releases each still owes, and the tag it carries
  logic   [NUM_CELLS-1:0] out;
  refs_t                  owed          [NUM_CELLS];
  count_t                 cell_rcount_m1[NUM_CELLS];
  refs_t                  releases_now  [NUM_CELLS];
  logic   [    LANES-1:0] alloc_done;
  logic   [    LANES-1:0] drop_valid;
  cell_t                  drop_cell     [    LANES];
  logic   [    LANES-1:0] drop_taken;
  logic   [   HALVES-1:0] maint_valid;
  cell_t                  maint_cell    [   HALVES];
  logic   [   HALVES-1:0] maint_charged;
  logic   [   HALVES-1:0] maint_taken;

  function automatic tag_t tag_of(input cell_t which);
    tag_t tag;
    tag           = '0;
    tag.mcast     = cell_rcount_m1[which] != '0;
    tag.rcount_m1 = cell_rcount_m1[which];
    return tag;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_io
    assign alloc_done[lane]       = alloc_valid[lane] && alloc_take[lane];
    assign rel_tag[lane]          = tag_of(return_cell[lane]);
    assign drop_taken[lane]       = drop_valid[lane] && drop_rel[lane].ready;
    assign drop_rel[lane].valid   = drop_valid[lane];
    assign drop_rel[lane].ptr     = drop_cell[lane];
    assign drop_rel[lane].tag     = '0;
    assign drop_rel[lane].charged = 1'b0;
  end

  for (genvar half = 0; half < HALVES; half++) begin : g_half_io
    assign maint_taken[half]       = maint_valid[half] && maint_rel[half].ready;
    assign maint_rel[half].valid   = maint_valid[half];
    assign maint_rel[half].ptr     = maint_cell[half];
    assign maint_rel[half].tag     = tag_of(maint_cell[half]);
    assign maint_rel[half].charged = maint_charged[half];
  end

  // New releases of each cell in this cycle, on any lane or port
  always_comb begin
    for (int unsigned number = 0; number < NUM_CELLS; number++) begin
      releases_now[number] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        releases_now[number] = releases_now[number]
            + refs_t'(return_valid[lane] && return_cell[lane] == cell_t'(number))
            + refs_t'(drop_offer[lane] && drop_offer_cell[lane] == cell_t'(number));
      end
      for (int unsigned half = 0; half < HALVES; half++) begin
        releases_now[number] = releases_now[number]
            + refs_t'(maint_offer[half] && maint_offer_cell[half] == cell_t'(number));
      end
    end
  end

  // Release rules: a cell gets no more releases than it still owes, and two of them may
  // come in one cycle on different lanes or ports. Drops and uncharged walker releases
  // free a cell of one replica, and the internal sources hold an offer until it is taken.
  always_comb begin
    if (rst_n) begin
      assume (watch_cell == watch_held);
      for (int unsigned number = 0; number < NUM_CELLS; number++) begin
        if (releases_now[number] != '0) begin
          assume (out[number] && releases_now[number] <= owed[number]);
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (drop_offer[lane]) begin
          assume (!drop_valid[lane] || drop_taken[lane]);
          assume (owed[drop_offer_cell[lane]] == refs_t'(1)
              && cell_rcount_m1[drop_offer_cell[lane]] == '0);
        end
      end
      for (int unsigned half = 0; half < HALVES; half++) begin
        if (maint_offer[half]) begin
          assume (!maint_valid[half] || maint_taken[half]);
          if (!maint_offer_charged[half]) begin
            assume (owed[maint_offer_cell[half]] == refs_t'(1)
                && cell_rcount_m1[maint_offer_cell[half]] == '0);
          end
        end
      end
    end
  end

  logic [NUM_CELLS-1:0] freed_any;

  always_comb begin
    for (int unsigned number = 0; number < NUM_CELLS; number++) begin
      freed_any[number] = 1'b0;
      for (int unsigned port = 0; port < REL_PORTS; port++) begin
        if (u_cell_pool.free_valid[port] && u_cell_pool.free_cell[port] == cell_t'(number)) begin
          freed_any[number] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out         <= '0;
      drop_valid  <= '0;
      maint_valid <= '0;
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        owed[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        owed[index] <= owed[index] - releases_now[index];
        if (freed_any[index]) begin
          out[index] <= 1'b0;
        end
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          if (alloc_done[lane] && alloc_cell[lane] == cell_t'(index)) begin
            out[index]            <= 1'b1;
            owed[index]           <= refs_t'(alloc_rcount_m1[lane]) + 1'b1;
            cell_rcount_m1[index] <= alloc_rcount_m1[lane];
          end
        end
      end

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (drop_offer[lane]) begin
          drop_valid[lane] <= 1'b1;
        end else if (drop_taken[lane]) begin
          drop_valid[lane] <= 1'b0;
        end
      end
      for (int unsigned half = 0; half < HALVES; half++) begin
        if (maint_offer[half]) begin
          maint_valid[half] <= 1'b1;
        end else if (maint_taken[half]) begin
          maint_valid[half] <= 1'b0;
        end
      end
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (drop_offer[lane]) begin
        drop_cell[lane] <= drop_offer_cell[lane];
      end
    end
    for (int unsigned half = 0; half < HALVES; half++) begin
      if (maint_offer[half]) begin
        maint_cell[half]    <= maint_offer_cell[half];
        maint_charged[half] <= maint_offer_charged[half];
      end
    end
  end

  // Where the watched cell is
  where_e                  where;
  refs_t                   watch_pending;
  logic                    watch_single;
  logic   [   LANES-1:0]   watch_alloc;
  refs_t                   watch_arrivals;
  logic   [REL_PORTS-1:0]  watch_freed;

  always_comb begin
    watch_arrivals = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      watch_alloc[lane] = alloc_done[lane] && alloc_cell[lane] == watch_cell;
      watch_arrivals = watch_arrivals
          + refs_t'(return_valid[lane] && return_cell[lane] == watch_cell)
          + refs_t'(drop_taken[lane] && drop_cell[lane] == watch_cell);
    end
    for (int unsigned half = 0; half < HALVES; half++) begin
      watch_arrivals = watch_arrivals + refs_t'(maint_taken[half] && maint_cell[half] == watch_cell);
    end
    for (int unsigned port = 0; port < REL_PORTS; port++) begin
      watch_freed[port] = u_cell_pool.free_valid[port] && u_cell_pool.free_cell[port] == watch_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      where <= W_FREE;
    end else begin
      case (where)
        W_FREE: begin
          if (watch_alloc != '0) begin
            where <= W_OUT;
          end
        end
        W_OUT: begin
          if (watch_arrivals >= watch_pending) begin
            where <= W_FINAL;
          end
        end
        default: begin
          if (watch_freed != '0) begin
            where <= W_FREE;
          end
        end
      endcase
    end

    if (watch_alloc[0]) begin
      watch_single  <= alloc_rcount_m1[0] == '0;
      watch_pending <= refs_t'(alloc_rcount_m1[0]) + 1'b1;
    end else if (watch_alloc[1]) begin
      watch_single  <= alloc_rcount_m1[1] == '0;
      watch_pending <= refs_t'(alloc_rcount_m1[1]) + 1'b1;
    end else begin
      watch_pending <= watch_pending - watch_arrivals;
    end
  end

  tally_t out_total;

  always_comb begin
    out_total = '0;
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      out_total = out_total + tally_t'(out[index]);
    end
  end

  // The invariants below hold for every cell. The bounded proof checks them for the
  // symbolic cell only, which covers every cell and keeps the model small, and the
  // induction attempt states them for all 16.
`ifdef POOL_EVERY_CELL
  localparam int unsigned CHECKED = NUM_CELLS;
`else
  localparam int unsigned CHECKED = 1;
`endif

  cell_t checked_cell[CHECKED];

  for (genvar index = 0; index < CHECKED; index++) begin : g_checked
    assign checked_cell[index] = (CHECKED == 1) ? watch_cell : cell_t'(index);
  end

  // Free list places: prefetch slots, spill slots, RAM entries, the refill word and the
  // offer register of each stream
  logic  [      15:0] prefetch_live;
  logic  [       7:0] spill_live;
  logic  [       3:0] ram_live;
  logic  [PLACES-1:0] place_live;
  cell_t              place_cell   [PLACES];
  logic  [       6:0] listed       [CHECKED];

  always_comb begin
    for (int unsigned slot = 0; slot < 16; slot++) begin
      logic [3:0] offset;
      offset = 4'(slot) - u_cell_pool.u_free_list.prefetch_head;
      prefetch_live[slot] = 5'(offset) < u_cell_pool.u_free_list.prefetch_level;
    end
    for (int unsigned slot = 0; slot < 8; slot++) begin
      logic [2:0] offset;
      offset = 3'(slot) - u_cell_pool.u_free_list.spill_head;
      spill_live[slot] = 4'(offset) < u_cell_pool.u_free_list.spill_level;
    end
    for (int unsigned word = 0; word < 4; word++) begin
      logic [1:0] offset;
      offset = 2'(word) - u_cell_pool.u_free_list.ram_head;
      ram_live[word] = 3'(offset) < u_cell_pool.u_free_list.ram_words;
    end

    for (int unsigned slot = 0; slot < 16; slot++) begin
      place_live[slot] = prefetch_live[slot];
      place_cell[slot] = u_cell_pool.u_free_list.prefetch[slot];
    end
    for (int unsigned slot = 0; slot < 8; slot++) begin
      place_live[16+slot] = spill_live[slot];
      place_cell[16+slot] = u_cell_pool.u_free_list.spill[slot];
    end
    for (int unsigned word = 0; word < 4; word++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        place_live[24+4*word+index] = ram_live[word];
        place_cell[24+4*word+index] =
            u_cell_pool.u_free_list.u_ram.g_flops.mem[word][index*CELL_W+:CELL_W];
      end
    end
    for (int unsigned index = 0; index < 4; index++) begin
      place_live[40+index] = u_cell_pool.u_free_list.refill_valid;
      place_cell[40+index] = u_cell_pool.u_free_list.refill_entry[index];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      place_live[44+lane] = u_cell_pool.g_alloc_lanes.held[lane];
      place_cell[44+lane] = u_cell_pool.g_alloc_lanes.held_cell[lane];
    end

    for (int unsigned index = 0; index < CHECKED; index++) begin
      listed[index] = 7'(3'(checked_cell[index] >> 2) >= u_cell_pool.u_free_list.fresh_word);
      for (int unsigned place = 0; place < PLACES; place++) begin
        listed[index] = listed[index]
            + 7'(place_live[place] && place_cell[place] == checked_cell[index]);
      end
    end
  end

  // Partial count RAMs, each lane's with a copy per reading lane
  count_t copy_mem[LANES][LANES][NUM_CELLS];

  for (genvar writer = 0; writer < LANES; writer++) begin : g_copy_writer
    for (genvar reader = 0; reader < LANES; reader++) begin : g_copy_reader
      assign copy_mem[writer][reader] =
          u_cell_pool.u_release_count.g_writer[writer].g_reader[reader].u_counts.g_flops.mem;
    end
  end

  // Releases in flight and the count each cell has reached, the sum of its two partial
  // counts with a pending write taken as written
  sum_t         moving   [CHECKED];
  logic   [2:0] freeing  [CHECKED];
  count_t       partial  [LANES][NUM_CELLS];
  count_t       count_now[NUM_CELLS];

  always_comb begin
    for (int unsigned index = 0; index < CHECKED; index++) begin
      moving[index] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        moving[index] = moving[index]
            + sum_t'(drop_valid[lane] && drop_cell[lane] == checked_cell[index])
            + sum_t'(maint_valid[lane] && maint_cell[lane] == checked_cell[index])
            + sum_t'(u_cell_pool.egress_valid[lane]
            && u_cell_pool.egress_cell[lane] == checked_cell[index])
            + sum_t'(u_cell_pool.drop_held[lane] && u_cell_pool.drop_cell[lane] == checked_cell[index])
            + sum_t'(u_cell_pool.maint_held[lane]
            && u_cell_pool.maint_cell[lane] == checked_cell[index]);
      end
      freeing[index] = '0;
      for (int unsigned port = 0; port < REL_PORTS; port++) begin
        moving[index] = moving[index]
            + sum_t'(u_cell_pool.u_release_count.update_valid[port]
            && u_cell_pool.u_release_count.update_cell[port] == checked_cell[index]);
        freeing[index] = freeing[index] + 3'(u_cell_pool.free_valid[port]
            && u_cell_pool.free_cell[port] == checked_cell[index]);
      end
    end

    for (int unsigned number = 0; number < NUM_CELLS; number++) begin
      if (u_cell_pool.u_release_count.write_valid[0]
          && u_cell_pool.u_release_count.write_addr[0] == cell_t'(number)) begin
        partial[0][number] = u_cell_pool.u_release_count.write_count[0];
      end else begin
        partial[0][number] = copy_mem[0][0][number];
      end
      if (u_cell_pool.u_release_count.write_valid[1]
          && u_cell_pool.u_release_count.write_addr[1] == cell_t'(number)) begin
        partial[1][number] = u_cell_pool.u_release_count.write_count[1];
      end else begin
        partial[1][number] = copy_mem[1][0][number];
      end
      count_now[number] = partial[0][number] + partial[1][number];
    end
  end

  // Every cell in exactly one place: listed once in the free list or an offer register
  // while free, and otherwise held outside or on its way back, with the releases still
  // owed, the releases in flight and the sum of the partial counts adding up to R
  for (genvar index = 0; index < CHECKED; index++) begin : g_cell
    cell_t number;

    assign number = checked_cell[index];

    always_comb begin
      if (rst_n) begin
        a_listed_once : assert (listed[index] == (out[number] ? 7'd0 : 7'd1));
        if (!out[number]) begin
          a_free_idle :
          assert (owed[number] == '0 && moving[index] == '0 && freeing[index] == '0
              && (count_now[number] == '0 || !u_cell_pool.init_done));
        end else if (freeing[index] != '0) begin
          a_freeing_last :
          assert (freeing[index] == 3'd1 && owed[number] == '0 && moving[index] == '0
              && count_now[number] == '0);
        end else begin
          a_releases_add :
          assert (sum_t'(owed[number]) + moving[index] + sum_t'(count_now[number])
              == sum_t'(cell_rcount_m1[number]) + 1'b1
              && sum_t'(owed[number]) + moving[index] != '0);
        end
        if (u_cell_pool.init_done || number < u_cell_pool.u_release_count.sweep_cell) begin
          a_copies :
          assert (copy_mem[0][0][number] == copy_mem[0][1][number]
              && copy_mem[1][0][number] == copy_mem[1][1][number]);
        end
        if (!u_cell_pool.init_done) begin
          a_swept_idle :
          assert (!out[number] && (number >= u_cell_pool.u_release_count.sweep_cell
              || (copy_mem[0][0][number] == '0 && copy_mem[1][0][number] == '0)));
        end
      end
    end
  end

  // Tags of the releases in flight, and the two count lanes of one cell in one cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_flight
    always_comb begin
      if (rst_n) begin
        if (drop_valid[lane]) begin
          a_drop_offer_single : assert (cell_rcount_m1[drop_cell[lane]] == '0);
        end
        if (maint_valid[lane]) begin
          a_maint_offer_tag : assert (maint_charged[lane] || cell_rcount_m1[maint_cell[lane]] == '0);
        end
        if (u_cell_pool.egress_valid[lane]) begin
          a_egress_tag :
          assert (u_cell_pool.egress_tag[lane].rcount_m1
              == cell_rcount_m1[u_cell_pool.egress_cell[lane]]
              && u_cell_pool.egress_tag[lane].mcast
              == (cell_rcount_m1[u_cell_pool.egress_cell[lane]] != '0));
        end
        if (u_cell_pool.drop_held[lane]) begin
          a_drop_held_tag :
          assert (!u_cell_pool.drop_counted[lane]
              && cell_rcount_m1[u_cell_pool.drop_cell[lane]] == '0);
        end
        if (u_cell_pool.maint_held[lane]) begin
          a_maint_held_tag :
          assert (u_cell_pool.maint_tag[lane].rcount_m1
              == cell_rcount_m1[u_cell_pool.maint_cell[lane]]
              && u_cell_pool.maint_counted[lane]
              == (cell_rcount_m1[u_cell_pool.maint_cell[lane]] != '0));
        end
        a_update_one :
        assert (!(u_cell_pool.u_release_count.update_valid[lane]
            && u_cell_pool.u_release_count.update_counted[lane]
            && u_cell_pool.u_release_count.update_valid[LANES+lane]
            && u_cell_pool.u_release_count.update_counted[LANES+lane]));
        a_update_read :
        assert (u_cell_pool.u_release_count.update_read[lane]
            == (u_cell_pool.u_release_count.update_valid[lane]
            && u_cell_pool.u_release_count.update_counted[lane]
            || u_cell_pool.u_release_count.update_valid[LANES+lane]
            && u_cell_pool.u_release_count.update_counted[LANES+lane]));
      end
    end
  end

  for (genvar port = 0; port < REL_PORTS; port++) begin : g_update
    always_comb begin
      if (rst_n && u_cell_pool.u_release_count.update_valid[port]) begin
        a_update_counted :
        assert (u_cell_pool.u_release_count.update_counted[port]
            == (cell_rcount_m1[u_cell_pool.u_release_count.update_cell[port]] != '0));
      end
    end
  end

  // A counted update reads the count its cell has reached, and lane 1 sees lane 0's
  // update of the same cell in the same cycle as already made
  for (genvar lane = 0; lane < LANES; lane++) begin : g_count_lane
    always_comb begin
      if (rst_n && u_cell_pool.u_release_count.update_read[lane]) begin
        a_update_count :
        assert (u_cell_pool.u_release_count.count_sum[lane]
            == count_now[u_cell_pool.u_release_count.update_addr[lane]]
            + count_t'(lane == 1 && u_cell_pool.u_release_count.update_read[0]
            && u_cell_pool.u_release_count.update_addr[0]
            == u_cell_pool.u_release_count.update_addr[lane])
            && u_cell_pool.u_release_count.update_limit[lane]
            == cell_rcount_m1[u_cell_pool.u_release_count.update_addr[lane]]);
      end
    end
  end

`ifdef POOL_EVERY_CELL
  // Lemmas of the induction attempt on the count pipeline: each count lane reads the
  // cell of its own update, and every partial count it takes is the newest one, from
  // the RAM output, the write in flight, the write of the last cycle or lane 0's update
  // of the same cycle
  logic  last_write_valid[LANES];
  cell_t last_write_addr [LANES];

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      last_write_valid[lane] <= rst_n && u_cell_pool.u_release_count.write_valid[lane];
      last_write_addr[lane]  <= u_cell_pool.u_release_count.write_addr[lane];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_read_lane
    cell_t addr;

    assign addr = u_cell_pool.u_release_count.update_addr[lane];

    always_comb begin
      if (rst_n && u_cell_pool.u_release_count.update_read[lane]) begin
        a_update_addr :
        assert (addr == ((u_cell_pool.u_release_count.update_valid[lane]
            && u_cell_pool.u_release_count.update_counted[lane])
            ? u_cell_pool.u_release_count.update_cell[lane]
            : u_cell_pool.u_release_count.update_cell[LANES+lane]));
        if (lane == 1) begin
          a_update_same :
          assert (u_cell_pool.u_release_count.update_same
              == (u_cell_pool.u_release_count.update_read[0]
              && u_cell_pool.u_release_count.update_addr[0] == addr));
        end
      end
    end

    for (genvar writer = 0; writer < LANES; writer++) begin : g_writer
      always_comb begin
        if (rst_n && u_cell_pool.u_release_count.update_read[lane]) begin
          a_hit_write :
          assert (u_cell_pool.u_release_count.update_hit_write[lane][writer]
              == (u_cell_pool.u_release_count.write_valid[writer]
              && u_cell_pool.u_release_count.write_addr[writer] == addr));
          a_hit_last :
          assert (u_cell_pool.u_release_count.update_hit_last[lane][writer]
              == (last_write_valid[writer] && last_write_addr[writer] == addr));
          if (u_cell_pool.u_release_count.update_hit_last[lane][writer]) begin
            a_last_count :
            assert (u_cell_pool.u_release_count.last_count[writer] == copy_mem[writer][lane][addr]);
          end else begin
            a_read_data :
            assert (u_cell_pool.u_release_count.read_data[lane][writer]
                == copy_mem[writer][lane][addr]);
          end
          if (lane == 1 && writer == 0 && u_cell_pool.u_release_count.update_same) begin
            a_old_same : assert (u_cell_pool.u_release_count.g_update[lane].old[writer]
                == u_cell_pool.u_release_count.next_count[0]);
          end else begin
            a_old_newest : assert (u_cell_pool.u_release_count.g_update[lane].old[writer]
                == partial[writer][addr]);
          end
        end
      end
    end
  end
`endif

  // Free list pointers and levels, and the count that admission sees
  logic [7:0] listed_total;

  always_comb begin
    listed_total = 8'(u_cell_pool.u_free_list.prefetch_level)
        + 8'(u_cell_pool.u_free_list.spill_level)
        + 8'(4) * (8'(u_cell_pool.u_free_list.ram_words) + 8'(u_cell_pool.u_free_list.refill_valid)
        + 8'(4) - 8'(u_cell_pool.u_free_list.fresh_word));
    if (rst_n) begin
      a_prefetch_level :
      assert (u_cell_pool.u_free_list.prefetch_level <= 5'd16
          && 4'(u_cell_pool.u_free_list.prefetch_level)
          == u_cell_pool.u_free_list.prefetch_tail - u_cell_pool.u_free_list.prefetch_head);
      a_spill_level :
      assert (u_cell_pool.u_free_list.spill_level < 4'd8
          && 3'(u_cell_pool.u_free_list.spill_level)
          == u_cell_pool.u_free_list.spill_tail - u_cell_pool.u_free_list.spill_head);
      a_ram_level :
      assert (u_cell_pool.u_free_list.ram_words <= 3'd4
          && u_cell_pool.u_free_list.fresh_word <= 3'd4
          && 2'(u_cell_pool.u_free_list.ram_words)
          == u_cell_pool.u_free_list.ram_tail - u_cell_pool.u_free_list.ram_head);
      a_listed_total : assert (listed_total == 8'(u_cell_pool.list_count));
    end
  end

  // Where the watched cell is, in the harness shadow
  refs_t watch_offered;

  always_comb begin
    watch_offered = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      watch_offered = watch_offered + refs_t'(drop_valid[lane] && drop_cell[lane] == watch_cell)
          + refs_t'(maint_valid[lane] && maint_cell[lane] == watch_cell);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_where_known : assert (where != 2'd3);
      a_out_shadow : assert (out[watch_cell] == (where != W_FREE));
      if (where != W_FREE) begin
        a_single_shadow : assert ((cell_rcount_m1[watch_cell] == '0) == watch_single);
      end
      if (where == W_OUT) begin
        a_owed_shadow :
        assert (owed[watch_cell] + watch_offered == watch_pending && watch_pending != '0);
      end else begin
        a_owed_none : assert (owed[watch_cell] == '0 && watch_offered == '0);
      end
    end
  end

  // Nothing handed out twice or on both streams, freed twice or early, or lost
  always_comb begin
    if (rst_n) begin
      a_alloc_free : assert (watch_alloc == '0 || (where == W_FREE && watch_alloc != '1));
      a_free_last : assert (watch_freed == '0 || where == W_FINAL);
      a_free_once : assert ((watch_freed & (watch_freed - 1'b1)) == '0);
      a_count :
      assert (tally_t'(cfg.free_count) + out_total == tally_t'(NUM_CELLS)
          && tally_t'(u_cell_pool.list_count) + tally_t'(u_cell_pool.g_alloc_lanes.held_count)
          + out_total == tally_t'(NUM_CELLS));
    end
  end

`ifdef COVER
  // Two counted releases of one cell in one cycle, egress with egress and egress with
  // an internal port, and a multicast cell freed by its last release on each count lane
  logic [REL_PORTS-1:0] update_live;
  logic                 update_pair;

  assign update_live = u_cell_pool.u_release_count.update_valid
      & u_cell_pool.u_release_count.update_counted;
  assign update_pair = u_cell_pool.u_release_count.update_same;

  always_comb begin
    if (rst_n) begin
      c_pair_egress : cover (update_pair && update_live[0] && update_live[1]);
      c_pair_egress_internal : cover (update_pair && update_live[0] && update_live[3]);
      c_pair_internal_egress : cover (update_pair && update_live[2] && update_live[1]);
      c_pair_frees_on_lane_1 :
      cover (update_pair && (&u_cell_pool.u_release_count.update_read)
          && u_cell_pool.u_release_count.complete[1]);
      c_freed_lane_0 : cover ((watch_freed[0] || watch_freed[2]) && !watch_single);
      c_freed_lane_1 : cover ((watch_freed[1] || watch_freed[3]) && !watch_single);
      c_two_allocs : cover (alloc_done == '1);
    end
  end
`endif

endmodule
