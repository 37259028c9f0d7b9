// Proof harness of the cell pointer manager: free list, prefetch, release counts and both
// release ports
module ltm_formal_pool
  import ltm_pkg::*;
(
    input logic clk,

    // Symbolic cell, held constant
    input cell_t watch_cell,

    // Allocation, with the number of releases the cell will get (one, or R of a multicast
    // packet)
    input logic                alloc_take,
    input logic [RCOUNT_W-1:0] alloc_rcount_m1,

    // Releases on the egress port and the two internal sources
    input logic  return_valid,
    input cell_t return_cell,
    input logic  drop_offer,
    input cell_t drop_offer_cell,
    input logic  maint_offer,
    input cell_t maint_offer_cell,
    input logic  maint_offer_charged
);

  localparam int unsigned TALLY_W = $clog2(NUM_CELLS + 1) + 1;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [RCOUNT_W:0] refs_t;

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

  logic  alloc_valid;
  cell_t alloc_cell;
  tag_t  rel_tag;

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
  logic  [NUM_CELLS-1:0] out;
  refs_t                 owed      [NUM_CELLS];
  logic  [ RCOUNT_W-1:0] cell_rcount_m1[NUM_CELLS];
  logic                  alloc_done;
  logic                  drop_valid;
  cell_t                 drop_cell;
  logic                  maint_valid;
  cell_t                 maint_cell;
  logic                  maint_charged;
  logic                  drop_taken;
  logic                  maint_taken;

  assign alloc_done = alloc_valid && alloc_take;
  assign drop_taken = drop_valid && drop_rel[0].ready;
  assign maint_taken = maint_valid && maint_rel[0].ready;

  function automatic tag_t tag_of(input cell_t which);
    tag_t tag;
    tag           = '0;
    tag.mcast     = cell_rcount_m1[which] != '0;
    tag.rcount_m1 = cell_rcount_m1[which];
    return tag;
  endfunction

  assign rel_tag = tag_of(return_cell);
  assign drop_rel[0].valid = drop_valid;
  assign drop_rel[0].ptr = drop_cell;
  assign drop_rel[0].tag = '0;
  assign drop_rel[0].charged = 1'b0;
  assign maint_rel[0].valid = maint_valid;
  assign maint_rel[0].ptr = maint_cell;
  assign maint_rel[0].tag = tag_of(maint_cell);
  assign maint_rel[0].charged = maint_charged;

  // Release rules: every release is owed by its cell. A drop and an uncharged release
  // free a cell that has exactly one owner, and the internal sources hold an offer until
  // it is taken.
  always_comb begin
    if (rst_n) begin
      assume (watch_cell == watch_held);
      if (return_valid) begin
        assume (out[return_cell] && owed[return_cell] != '0);
        assume (!(drop_offer && drop_offer_cell == return_cell));
        assume (!(maint_offer && maint_offer_cell == return_cell));
      end
      if (drop_offer) begin
        assume (!drop_valid || drop_taken);
        assume (out[drop_offer_cell] && owed[drop_offer_cell] == refs_t'(1));
        assume (cell_rcount_m1[drop_offer_cell] == '0);
        assume (!(maint_offer && maint_offer_cell == drop_offer_cell));
      end
      if (maint_offer) begin
        assume (!maint_valid || maint_taken);
        assume (out[maint_offer_cell] && owed[maint_offer_cell] != '0);
        if (!maint_offer_charged) begin
          assume (owed[maint_offer_cell] == refs_t'(1) && cell_rcount_m1[maint_offer_cell] == '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out         <= '0;
      drop_valid  <= 1'b0;
      maint_valid <= 1'b0;
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        owed[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NUM_CELLS; index++) begin
        if (alloc_done && alloc_cell == cell_t'(index)) begin
          out[index]            <= 1'b1;
          owed[index]           <= refs_t'(alloc_rcount_m1) + 1'b1;
          cell_rcount_m1[index] <= alloc_rcount_m1;
        end else begin
          owed[index] <= owed[index]
              - refs_t'(return_valid && return_cell == cell_t'(index))
              - refs_t'(drop_offer && drop_offer_cell == cell_t'(index))
              - refs_t'(maint_offer && maint_offer_cell == cell_t'(index));
          if (u_cell_pool.free_valid[0] && u_cell_pool.free_cell[0] == cell_t'(index)
              || u_cell_pool.free_valid[1] && u_cell_pool.free_cell[1] == cell_t'(index)) begin
            out[index] <= 1'b0;
          end
        end
      end

      if (drop_offer) begin
        drop_valid <= 1'b1;
      end else if (drop_taken) begin
        drop_valid <= 1'b0;
      end
      if (maint_offer) begin
        maint_valid <= 1'b1;
      end else if (maint_taken) begin
        maint_valid <= 1'b0;
      end
    end

    if (drop_offer) begin
      drop_cell <= drop_offer_cell;
    end
    if (maint_offer) begin
      maint_cell    <= maint_offer_cell;
      maint_charged <= maint_offer_charged;
    end
  end

  // Where the watched cell is
  where_e                   where;
  refs_t                    watch_pending;
  logic                     watch_single;
  logic                     watch_alloc;
  logic   [            2:0] watch_arrivals;
  logic   [            1:0] watch_freed;

  assign watch_alloc = alloc_done && alloc_cell == watch_cell;
  assign watch_arrivals = 3'(return_valid && return_cell == watch_cell)
      + 3'(drop_taken && drop_cell == watch_cell) + 3'(maint_taken && maint_cell == watch_cell);

  for (genvar lane = 0; lane < 2; lane++) begin : g_watch_freed
    assign watch_freed[lane] = u_cell_pool.free_valid[lane]
        && u_cell_pool.free_cell[lane] == watch_cell;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      where     <= W_FREE;
    end else begin
      case (where)
        W_FREE: begin
          if (watch_alloc) begin
            where <= W_OUT;
          end
        end
        W_OUT: begin
          if ((RCOUNT_W + 1)'(watch_arrivals) >= watch_pending) begin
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

    if (watch_alloc) begin
      watch_single  <= alloc_rcount_m1 == '0;
      watch_pending <= refs_t'(alloc_rcount_m1) + 1'b1;
    end else begin
      watch_pending <= watch_pending - refs_t'(watch_arrivals);
    end
  end

  tally_t out_total;

  always_comb begin
    out_total = '0;
    for (int unsigned index = 0; index < NUM_CELLS; index++) begin
      out_total = out_total + tally_t'(out[index]);
    end
  end

`ifdef PROVE_CONSERVATION
  // Invariants over every cell, the ones an induction needs. They say where each cell is:
  // listed once in the free list while free, and otherwise held by the environment or on
  // its way back, with the releases still owed, the releases in flight and the release
  // count adding up to R.
  localparam int unsigned PLACES = 44;
  localparam int unsigned SUM_W = RCOUNT_W + 3;

  typedef logic [SUM_W-1:0] sum_t;

  logic  [        15:0] prefetch_live;
  logic  [         7:0] spill_live;
  logic  [         3:0] ram_live;
  logic  [  PLACES-1:0] place_live;
  cell_t                place_cell    [   PLACES];
  logic                 listed_twice;
  sum_t                 moving        [NUM_CELLS];
  logic  [         1:0] freeing       [NUM_CELLS];
  logic  [RCOUNT_W-1:0] count_now     [NUM_CELLS];
  logic  [         7:0] listed_total;
  logic                 update_first;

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
  end

  // Free list places: prefetch slots, spill slots, RAM entries and the refill word
  always_comb begin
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

    listed_twice = 1'b0;
    for (int unsigned first = 0; first < PLACES; first++) begin
      for (int unsigned second = first + 1; second < PLACES; second++) begin
        if (place_live[first] && place_live[second] && place_cell[first] == place_cell[second]) begin
          listed_twice = 1'b1;
        end
      end
    end
  end

  // A listed cell is free and was used before, and no cell is listed twice
  for (genvar place = 0; place < PLACES; place++) begin : g_place
    always_comb begin
      if (rst_n && place_live[place]) begin
        a_place_free :
        assert (!out[place_cell[place]]
            && 3'(place_cell[place] >> 2) < u_cell_pool.u_free_list.fresh_word);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_listed_apart : assert (!listed_twice);
    end
  end

  // Occurrences of the watched cell in the free list and the never-used words
  logic [3:0] listed;

  always_comb begin
    listed = 4'(3'(watch_cell >> 2) >= u_cell_pool.u_free_list.fresh_word);
    for (int unsigned place = 0; place < PLACES; place++) begin
      listed = listed + 4'(place_live[place] && place_cell[place] == watch_cell);
    end
  end

  // Releases in flight and the count each cell has reached
  always_comb begin
    for (int unsigned number = 0; number < NUM_CELLS; number++) begin
      moving[number] = sum_t'(drop_valid && drop_cell == cell_t'(number))
          + sum_t'(maint_valid && maint_cell == cell_t'(number))
          + sum_t'(u_cell_pool.egress_valid && u_cell_pool.egress_cell[0] == cell_t'(number))
          + sum_t'(u_cell_pool.drop_held && u_cell_pool.drop_cell[0] == cell_t'(number))
          + sum_t'(u_cell_pool.maint_held && u_cell_pool.maint_cell[0] == cell_t'(number))
          + sum_t'(u_cell_pool.u_release_count.update_valid[0]
          && u_cell_pool.u_release_count.update_cell[0] == cell_t'(number))
          + sum_t'(u_cell_pool.u_release_count.update_valid[1]
          && u_cell_pool.u_release_count.update_cell[1] == cell_t'(number));
      freeing[number] = 2'(u_cell_pool.free_valid[0] && u_cell_pool.free_cell[0] == cell_t'(number))
          + 2'(u_cell_pool.free_valid[1] && u_cell_pool.free_cell[1] == cell_t'(number));
      if (u_cell_pool.u_release_count.write_valid
          && u_cell_pool.u_release_count.write_addr[0] == cell_t'(number)) begin
        count_now[number] = u_cell_pool.u_release_count.write_count[0];
      end else begin
        count_now[number] = u_cell_pool.u_release_count.g_writer[0].g_reader[0].u_counts.g_flops.mem[number];
      end
    end
  end

  assign update_first = u_cell_pool.u_release_count.update_valid[0]
      && u_cell_pool.u_release_count.update_counted[0];

  for (genvar number = 0; number < NUM_CELLS; number++) begin : g_cell
    always_comb begin
      if (rst_n) begin
        if (3'(number >> 2) >= u_cell_pool.u_free_list.fresh_word) begin
          a_fresh_free : assert (!out[number]);
        end
        if (!out[number]) begin
          a_free_idle :
          assert (owed[number] == '0 && moving[number] == '0
              && freeing[number] == '0 && (count_now[number] == '0 || !u_cell_pool.init_done));
        end else if (freeing[number] != '0) begin
          a_freeing_last :
          assert (freeing[number] == 2'd1 && owed[number] == '0
              && moving[number] == '0 && count_now[number] == '0);
        end else begin
          a_releases_add :
          assert (sum_t'(owed[number]) + moving[number] + sum_t'(count_now[number])
              == sum_t'(cell_rcount_m1[number]) + 1'b1 && sum_t'(owed[number]) + moving[number] != '0);
        end
        if (!u_cell_pool.init_done) begin
          a_swept_idle :
          assert (!out[number] && (cell_t'(number) >= u_cell_pool.u_release_count.sweep_cell
              || u_cell_pool.u_release_count.g_writer[0].g_reader[0].u_counts.g_flops.mem[number] == '0));
        end
      end
    end
  end

  // Tags and count lanes of the releases in flight
  always_comb begin
    if (rst_n) begin
      if (drop_valid) begin
        a_drop_offer_single : assert (cell_rcount_m1[drop_cell] == '0);
      end
      if (maint_valid) begin
        a_maint_offer_tag : assert (maint_charged || cell_rcount_m1[maint_cell] == '0);
      end
      if (u_cell_pool.egress_valid) begin
        a_egress_tag :
        assert (u_cell_pool.egress_tag[0].rcount_m1 == cell_rcount_m1[u_cell_pool.egress_cell[0]]
            && u_cell_pool.egress_tag[0].mcast == (cell_rcount_m1[u_cell_pool.egress_cell[0]] != '0));
      end
      if (u_cell_pool.drop_held) begin
        a_drop_held_tag :
        assert (!u_cell_pool.drop_counted && cell_rcount_m1[u_cell_pool.drop_cell[0]] == '0);
      end
      if (u_cell_pool.maint_held) begin
        a_maint_held_tag :
        assert (u_cell_pool.maint_tag[0].rcount_m1
            == cell_rcount_m1[u_cell_pool.maint_cell[0]]
            && u_cell_pool.maint_counted == (cell_rcount_m1[u_cell_pool.maint_cell[0]] != '0));
      end
      a_update_one :
      assert (!(&(u_cell_pool.u_release_count.update_valid
          & u_cell_pool.u_release_count.update_counted)));
      a_update_read :
      assert (u_cell_pool.u_release_count.update_read
          == |(u_cell_pool.u_release_count.update_valid
          & u_cell_pool.u_release_count.update_counted));
      if (u_cell_pool.u_release_count.update_read) begin
        a_update_addr :
        assert (u_cell_pool.u_release_count.update_addr[0]
            == u_cell_pool.u_release_count.update_cell[update_first ? 0 : 1]
            && u_cell_pool.u_release_count.update_limit[0]
            == cell_rcount_m1[u_cell_pool.u_release_count.update_addr[0]]);
        a_update_count :
        assert (u_cell_pool.u_release_count.count_sum[0]
            == count_now[u_cell_pool.u_release_count.update_addr[0]]);
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_update
    always_comb begin
      if (rst_n && u_cell_pool.u_release_count.update_valid[lane]) begin
        a_update_counted :
        assert (u_cell_pool.u_release_count.update_counted[lane]
            == (cell_rcount_m1[u_cell_pool.u_release_count.update_cell[lane]] != '0));
      end
    end
  end

  // Free list pointers and levels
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
      assert (u_cell_pool.u_free_list.spill_level <= 4'd5
          && 3'(u_cell_pool.u_free_list.spill_level)
          == u_cell_pool.u_free_list.spill_tail - u_cell_pool.u_free_list.spill_head);
      a_ram_level :
      assert (u_cell_pool.u_free_list.ram_words <= 3'd4
          && u_cell_pool.u_free_list.fresh_word <= 3'd4
          && 2'(u_cell_pool.u_free_list.ram_words)
          == u_cell_pool.u_free_list.ram_tail - u_cell_pool.u_free_list.ram_head);
      if (u_cell_pool.u_free_list.refill_valid) begin
        a_refill_room : assert (u_cell_pool.u_free_list.prefetch_level <= 5'd12);
        if (u_cell_pool.u_free_list.refill_fresh) begin
          a_refill_fresh :
          assert (3'(u_cell_pool.u_free_list.refill_word) + 1'b1
              == u_cell_pool.u_free_list.fresh_word);
        end else begin
          a_refill_ram : assert (u_cell_pool.u_free_list.fresh_word == 3'd4);
        end
      end
      a_listed_total : assert (listed_total == 8'(cfg.free_count));
    end
  end

  // Where the watched cell is, in the harness shadow
  refs_t watch_offered;

  assign watch_offered = refs_t'(drop_valid && drop_cell == watch_cell)
      + refs_t'(maint_valid && maint_cell == watch_cell);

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

  // Nothing handed out twice, freed twice or early, or lost
  always_comb begin
    if (rst_n) begin
      a_alloc_free : assert (!watch_alloc || where == W_FREE);
      a_free_last : assert (watch_freed == '0 || where == W_FINAL);
      a_free_once : assert (watch_freed != 2'b11);
      a_listed_once : assert (listed == 4'((where == W_FREE) ? 1 : 0));
      a_count : assert (tally_t'(cfg.free_count) + out_total == tally_t'(NUM_CELLS));
    end
  end
`endif

`ifdef PROVE_MAINT_SHARE
  // A release held from the maintenance walker is taken within eight cycles that have no
  // counted egress release, as the specification now states
  logic [3:0] share_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !u_cell_pool.maint_held || u_cell_pool.grant_maint) begin
      share_wait <= '0;
    end else if (!u_cell_pool.egress_counted && share_wait != '1) begin
      share_wait <= share_wait + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_maint_share : assert (share_wait < 4'd8);
      // Every such cycle without the walker's grant is a granted drop, which the turn
      // counter counts
      a_share_counted : assert (!u_cell_pool.maint_held
          || share_wait <= 4'(u_cell_pool.share_count[0]));
    end
  end
`endif

`ifdef COVER
  always_comb begin
    if (rst_n) begin
      c_unicast_freed : cover (watch_freed != '0 && watch_single);
      c_multicast_freed : cover (watch_freed != '0 && !watch_single);
      c_internal_freed : cover (watch_freed[1]);
    end
  end
`endif

`ifdef PROVE_PROGRESS
  // Releases move on without waiting: an egress release enters the release-count
  // pipeline in the next cycle, a held drop is taken within one cycle, and a release that
  // is not counted reaches the free list two cycles after it enters the pipeline
  logic       egress_last;
  cell_t      egress_last_cell;
  logic       drop_waited;
  logic [1:0] plain_1;
  logic [1:0] plain_2;
  cell_t      plain_cell_1 [2];
  cell_t      plain_cell_2 [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_last <= 1'b0;
      drop_waited <= 1'b0;
      plain_1     <= '0;
      plain_2     <= '0;
    end else begin
      egress_last <= return_valid && u_cell_pool.init_done;
      drop_waited <= u_cell_pool.drop_held && !u_cell_pool.grant_drop;
      plain_1     <= u_cell_pool.lane_valid & ~u_cell_pool.lane_counted;
      plain_2     <= plain_1;
    end
    egress_last_cell <= return_cell;
    plain_cell_1     <= u_cell_pool.lane_cell;
    plain_cell_2     <= plain_cell_1;
  end

  always_comb begin
    if (rst_n) begin
      if (egress_last) begin
        a_egress_to_lane : assert (u_cell_pool.lane_valid[0]
            && u_cell_pool.lane_cell[0] == egress_last_cell);
      end
      if (drop_waited) begin
        a_drop_wait : assert (u_cell_pool.grant_drop);
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_plain
    always_comb begin
      if (rst_n && plain_2[lane]) begin
        a_plain_frees : assert (u_cell_pool.free_valid[lane]
            && u_cell_pool.free_cell[lane] == plain_cell_2[lane]);
      end
    end
  end
`endif

endmodule
