// Proof harness of the replica id list of the two-lane build, with admission, both
// replicators and both dequeue halves played by the harness
module ltm_formal_repl_ids
  import ltm_pkg::*;
#(
    localparam int unsigned COUNT_INPUT_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk,

    // Admission: replica id reservations of each lane
    input logic [LANES-1:0]                    reserve_valid,
    input logic [LANES-1:0][COUNT_INPUT_W-1:0] reserve_count,
    input logic [LANES-1:0]                    cancel_valid,
    input logic [LANES-1:0][COUNT_INPUT_W-1:0] cancel_count,

    // Replicators: ids taken, and packets waiting for ids
    input logic [LANES-1:0] take_id,
    input logic [LANES-1:0] need_id,

    // Dequeue halves: ids of popped replicas
    input logic     [HALVES-1:0] return_valid,
    input replica_t [HALVES-1:0] return_id
);

  localparam int unsigned TALLY_W = $clog2(NUM_REPLICAS + 1) + 3;
  localparam int unsigned LIST_IDS = NUM_REPLICAS / LANES;
  localparam int unsigned PREFETCH_DEPTH = 16;
  localparam int unsigned PACK = 4;
  localparam int unsigned LIST_WORDS = LIST_IDS / PACK;
  localparam int unsigned AVAILABLE_MAX = LANES * NUM_PORTS;

  typedef logic [TALLY_W-1:0] tally_t;

  // One reset cycle at the start
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  ltm_replica_if replica ();
  ltm_replica_take_if take[LANES] ();
  ltm_id_return_if ret[HALVES] ();

  ltm_replica_ids u_ids (
      .clk    (clk),
      .rst_n  (rst_n),
      .replica(replica.repl),
      .take   (take),
      .ret    (ret)
  );

  assign replica.reserve_valid = reserve_valid;
  assign replica.reserve_count = reserve_count;
  assign replica.cancel_valid  = cancel_valid;
  assign replica.cancel_count  = cancel_count;

  logic     [LANES-1:0] offered;
  replica_t             offer_id[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign take[l].take = take_id[l];
    assign take[l].need = need_id[l];
    assign offered[l]   = take[l].avail;
    assign offer_id[l]  = take[l].id;
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign ret[h].valid = return_valid[h];
    assign ret[h].id    = return_id[h];
  end

  // Events of the cycle
  tally_t takes;
  tally_t returns;
  tally_t reserves;
  tally_t cancels;

  always_comb begin
    takes    = '0;
    reserves = '0;
    cancels  = '0;
    returns  = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      takes = takes + tally_t'(take_id[l]);
      if (reserve_valid[l]) begin
        reserves = reserves + tally_t'(reserve_count[l]);
      end
      if (cancel_valid[l]) begin
        cancels = cancels + tally_t'(cancel_count[l]);
      end
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      returns = returns + tally_t'(return_valid[h]);
    end
  end

  // Ids on loan and reserved ids not yet taken
  logic   [NUM_REPLICAS-1:0] id_out;
  tally_t                    out_count;
  tally_t                    reserved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_out    <= '0;
      out_count <= '0;
      reserved  <= '0;
    end else begin
      for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
        if ((take_id[0] && offer_id[0] == REPLICA_W'(id))
            || (take_id[1] && offer_id[1] == REPLICA_W'(id))) begin
          id_out[id] <= 1'b1;
        end else if ((return_valid[0] && return_id[0] == REPLICA_W'(id))
            || (return_valid[1] && return_id[1] == REPLICA_W'(id))) begin
          id_out[id] <= 1'b0;
        end
      end
      out_count <= out_count + takes - returns;
      reserved  <= reserved + reserves - cancels - takes;
    end
  end

  // Interface rules of admission: reservations of two to eight ids that fit the count of
  // their cycle together, and cancels of reserved ids only. A replicator takes an offered
  // id for a packet that reserved it in an earlier cycle, and has a packet waiting then.
  always_comb begin
    if (!rst_n) begin
      assume (reserve_valid == '0 && cancel_valid == '0 && take_id == '0 && return_valid == '0);
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (reserve_valid[l]) begin
          assume (reserve_count[l] >= COUNT_INPUT_W'(2)
              && reserve_count[l] <= COUNT_INPUT_W'(NUM_PORTS));
        end
        if (take_id[l]) begin
          assume (offered[l] && need_id[l]);
        end
      end
      assume (reserves <= tally_t'(replica.available));
      assume (takes + cancels <= reserved);
    end
  end

  // Interface rule of the dequeue halves: returns of two different ids on loan since an
  // earlier cycle
  always_comb begin
    if (rst_n) begin
      for (int unsigned h = 0; h < HALVES; h++) begin
        if (return_valid[h]) begin
          assume (id_out[return_id[h]]);
        end
      end
      if (&return_valid) begin
        assume (return_id[0] != return_id[1]);
      end
    end
  end

  // Each id in exactly one place: on loan, or in its own list as a never-used word, a
  // word on its way in or a prefetch entry. Eight ids per list never fill a prefetch FIFO,
  // so the spill buffers and the RAMs stay empty.
  logic [NUM_REPLICAS-1:0] id_once;

  always_comb begin
    for (int unsigned id = 0; id < NUM_REPLICAS; id++) begin
      tally_t places;
      places = tally_t'(id_out[id]);
      if (id < LIST_IDS) begin
        if ((id % LIST_IDS) / PACK >= u_ids.g_list[0].u_list.fresh_word) begin
          places = places + 1'b1;
        end
        if (u_ids.g_list[0].u_list.refill_valid
            && u_ids.g_list[0].u_list.refill_word == (id % LIST_IDS) / PACK) begin
          places = places + 1'b1;
        end
        for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
          logic [3:0] offset;
          offset = 4'(slot) - u_ids.g_list[0].u_list.prefetch_head;
          if (5'(offset) < u_ids.g_list[0].u_list.prefetch_level
              && u_ids.g_list[0].u_list.prefetch[slot] == (REPLICA_W - 1)'(id % LIST_IDS)) begin
            places = places + 1'b1;
          end
        end
      end else begin
        if ((id % LIST_IDS) / PACK >= u_ids.g_list[1].u_list.fresh_word) begin
          places = places + 1'b1;
        end
        if (u_ids.g_list[1].u_list.refill_valid
            && u_ids.g_list[1].u_list.refill_word == (id % LIST_IDS) / PACK) begin
          places = places + 1'b1;
        end
        for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
          logic [3:0] offset;
          offset = 4'(slot) - u_ids.g_list[1].u_list.prefetch_head;
          if (5'(offset) < u_ids.g_list[1].u_list.prefetch_level
              && u_ids.g_list[1].u_list.prefetch[slot] == (REPLICA_W - 1)'(id % LIST_IDS)) begin
            places = places + 1'b1;
          end
        end
      end
      id_once[id] = places == tally_t'(1);
    end
  end

  always_comb begin
    if (rst_n) begin
      l_ids_open :
      assert (tally_t'(u_ids.id_open) + out_count + reserved == tally_t'(NUM_REPLICAS));
      l_ranges :
      assert (reserved <= tally_t'(NUM_REPLICAS) && out_count <= tally_t'(NUM_REPLICAS)
          && u_ids.id_open <= NUM_REPLICAS && $countones(
          id_out
      ) == out_count);
      l_list_empty_0 :
      assert (u_ids.g_list[0].u_list.spill_level == '0 && u_ids.g_list[0].u_list.ram_words == '0);
      l_list_empty_1 :
      assert (u_ids.g_list[1].u_list.spill_level == '0 && u_ids.g_list[1].u_list.ram_words == '0);
      l_list_refill_0 :
      assert (!u_ids.g_list[0].u_list.refill_valid || (u_ids.g_list[0].u_list.refill_fresh
          && u_ids.g_list[0].u_list.refill_word == u_ids.g_list[0].u_list.fresh_word - 1'b1));
      l_list_refill_1 :
      assert (!u_ids.g_list[1].u_list.refill_valid || (u_ids.g_list[1].u_list.refill_fresh
          && u_ids.g_list[1].u_list.refill_word == u_ids.g_list[1].u_list.fresh_word - 1'b1));
      l_list_level_0 :
      assert (u_ids.g_list[0].u_list.prefetch_level <= LIST_IDS
          && 4'(u_ids.g_list[0].u_list.prefetch_tail - u_ids.g_list[0].u_list.prefetch_head)
          == 4'(u_ids.g_list[0].u_list.prefetch_level)
          && u_ids.g_list[0].u_list.fresh_word <= LIST_WORDS);
      l_list_level_1 :
      assert (u_ids.g_list[1].u_list.prefetch_level <= LIST_IDS
          && 4'(u_ids.g_list[1].u_list.prefetch_tail - u_ids.g_list[1].u_list.prefetch_head)
          == 4'(u_ids.g_list[1].u_list.prefetch_level)
          && u_ids.g_list[1].u_list.fresh_word <= LIST_WORDS);
      l_list_once : assert (id_once == '1);
      // Each list's own ids add up apart, which spares the solvers a counting argument
      l_list_share_0 :
      assert (tally_t'(u_ids.g_list[0].u_list.free_count)
          + tally_t'($countones(id_out[LIST_IDS-1:0])) == tally_t'(LIST_IDS));
      l_list_share_1 :
      assert (tally_t'(u_ids.g_list[1].u_list.free_count)
          + tally_t'($countones(id_out[NUM_REPLICAS-1:LIST_IDS])) == tally_t'(LIST_IDS));
      l_list_count_0 :
      assert (tally_t'(u_ids.g_list[0].u_list.free_count) == tally_t'(u_ids.g_list[0].u_list.prefetch_level)
          + (u_ids.g_list[0].u_list.refill_valid ? tally_t'(PACK) : '0)
          + tally_t'(PACK) * (tally_t'(LIST_WORDS) - tally_t'(u_ids.g_list[0].u_list.fresh_word)));
      l_list_count_1 :
      assert (tally_t'(u_ids.g_list[1].u_list.free_count) == tally_t'(u_ids.g_list[1].u_list.prefetch_level)
          + (u_ids.g_list[1].u_list.refill_valid ? tally_t'(PACK) : '0)
          + tally_t'(PACK) * (tally_t'(LIST_WORDS) - tally_t'(u_ids.g_list[1].u_list.fresh_word)));
    end
  end

  // An id taken is free until its return, two ids taken together differ, every id is free
  // or on loan, and the count offered to admission is exact. A lane alone in needing an id
  // is offered one whenever a list has one ready.
  for (genvar l = 0; l < LANES; l++) begin : g_check
    always_comb begin
      if (rst_n) begin
        if (take_id[l]) begin
          a_id_fresh : assert (!id_out[offer_id[l]]);
        end
        if (need_id[l] && $countones(need_id) == 1 && u_ids.list_valid != '0) begin
          a_lone_need : assert (offered[l]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (&take_id) begin
        a_takes_differ : assert (offer_id[0] != offer_id[1]);
      end
      a_id_count : assert (tally_t'(u_ids.id_free_count) + out_count == tally_t'(NUM_REPLICAS));
      a_available :
      assert (tally_t'(replica.available) == ((tally_t'(NUM_REPLICAS) - out_count
          - reserved > tally_t'(AVAILABLE_MAX)) ? tally_t'(AVAILABLE_MAX) :
          tally_t'(NUM_REPLICAS) - out_count - reserved));
    end
  end

`ifdef COVER
  // Both lanes take in one cycle, two returns in one cycle, every id on loan, and the
  // count back at its saturation after ids were taken
  logic ids_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ids_used <= 1'b0;
    end else if (takes != '0) begin
      ids_used <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_two_takes : cover (&take_id);
      c_two_returns : cover (&return_valid);
      c_all_out : cover (out_count == tally_t'(NUM_REPLICAS));
      c_available_full : cover (ids_used && replica.available == AVAILABLE_MAX);
    end
  end
`endif

endmodule
