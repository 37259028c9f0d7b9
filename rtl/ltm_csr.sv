// Configuration and status registers behind the APB4 slave, fed by every enqueue lane and
// dequeue half.
// We decode every transfer in its setup phase and register its error, its write target and
// its read word, which the register groups give in that phase, so the access cycle only
// adds the statistics or the counter word onto prdata. A statistics or group id read loads
// the queue or group select in its setup phase and returns the owner's registered value
// after one wait state, and a per-queue counter read of a low word takes three. The
// shadowed settings sit in ltm_csr_adm_set, ltm_csr_sched_set and ltm_csr_wd_set, and a
// COMMIT write copies all three to their live sets.
module ltm_csr
  import ltm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic                [  APB_ADDR_W-1:0] paddr,
    input  logic                [  APB_DATA_W-1:0] pwdata,
    input  logic                [APB_DATA_W/8-1:0] pstrb,
    // Every protection level is granted, so pprot is not looked at
    (* maybe_unused *)
    input  logic                [             2:0] pprot,
    output logic                [  APB_DATA_W-1:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    output logic                                   irq,
           ltm_thresh_if.csr                       thresh,
           ltm_sched_cfg_if.csr                    sched_cfg,
           ltm_cfg_if.csr                          cfg,
           ltm_qevent_if.csr                       qevent   [ LANES],
           ltm_queue_if.mon                        queue    [HALVES],
           ltm_wd_if.csr                           wd
);

  // The wrong-lane bit and counter exist only in the two-lane build, so the one-lane map
  // reads exactly as before
  localparam int unsigned INT_W = LANES > 1 ? 14 : 13;
  localparam int unsigned NUM_COUNTERS = LANES > 1 ? 18 : 17;
  localparam int unsigned COUNTER_W = $clog2(NUM_COUNTERS);
  localparam int unsigned INDEX_W = 6;
  // Written data kept for the access cycle, up to the id headroom field of G_MC_IDS. The
  // scheduler and watchdog groups take only the low 24 bits.
  localparam int unsigned SETTING_W = 24;
  localparam int unsigned WDATA_W = (16 + IDS_W > SETTING_W) ? 16 + IDS_W : SETTING_W;
  localparam logic [CREDIT_W-1:0] CREDIT_RESET = CREDIT_W'(16);
  localparam int unsigned MAX_WEIGHT = 2 ** WEIGHT_W;
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] STAT_WAITS = WAIT_W'(1);
  localparam logic [WAIT_W-1:0] COUNTER_WAITS = WAIT_W'(3);
  localparam logic [WAIT_W-1:0] LAST_WAIT = WAIT_W'(1);

  // Address pages, paddr[15:8]
  localparam logic [7:0] PAGE_GLOBAL = 8'h00;
  localparam logic [7:0] PAGE_COUNTER = 8'h01;
  localparam logic [7:0] PAGE_PORT = 8'h02;
  localparam logic [7:0] PAGE_WEIGHT = 8'h04;
  localparam logic [7:0] PAGE_POOL = 8'h20;
  localparam logic [7:0] PAGE_G_IDS = 8'h2c;

  // Statistics windows, paddr[15:10]
  localparam logic [5:0] WINDOW_Q_STAT = 6'b000100;
  localparam logic [5:0] WINDOW_G_STAT = 6'b000101;

  // Global registers, word offset paddr[7:2]
  localparam logic [5:0] WORD_MODE = 6'h00;
  localparam logic [5:0] WORD_PORT_ENABLE = 6'h01;
  localparam logic [5:0] WORD_PORT_DRAINED = 6'h02;
  localparam logic [5:0] WORD_QUANTUM = 6'h03;
  localparam logic [5:0] WORD_FLUSH = 6'h04;
  localparam logic [5:0] WORD_FLUSH_DONE_LO = 6'h05;
  localparam logic [5:0] WORD_FLUSH_DONE_HI = 6'h06;
  localparam logic [5:0] WORD_STATUS = 6'h08;
  localparam logic [5:0] WORD_FREE_CELLS = 6'h09;
  localparam logic [5:0] WORD_INT_STATUS = 6'h0c;
  localparam logic [5:0] WORD_INT_ENABLE = 6'h0d;
  localparam logic [5:0] WORD_COMMIT = 6'h00;

  // Statistics fields, paddr[3:2]
  localparam logic [1:0] FIELD_Q_PACKETS = 2'd0;
  localparam logic [1:0] FIELD_Q_RESV = 2'd1;
  localparam logic [1:0] FIELD_Q_SHARED = 2'd2;
  localparam logic [1:0] FIELD_G_RESV = 2'd0;
  localparam logic [1:0] FIELD_G_SHARED = 2'd1;
  localparam logic [1:0] FIELD_G_HEADROOM = 2'd2;
  localparam logic [1:0] FIELD_WATERMARK = 2'd3;

  // Fields of G_MC_IDS_USED
  localparam int unsigned IDS_SHARED_LSB = 0;
  localparam int unsigned IDS_HEADROOM_LSB = 16;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_MODE,
    REG_PORT_ENABLE,
    REG_PORT_DRAINED,
    REG_QUANTUM,
    REG_FLUSH,
    REG_FLUSH_DONE_LO,
    REG_FLUSH_DONE_HI,
    REG_STATUS,
    REG_FREE_CELLS,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_COUNTER,
    REG_CREDIT_DEPTH,
    REG_WEIGHT,
    REG_Q_STAT,
    REG_G_STAT,
    REG_G_IDS,
    REG_COMMIT
  } reg_e;

  // Register state
  breakout_e                  mode_q;
  logic      [ NUM_PORTS-1:0] port_enable_q;
  logic      [ QUANTUM_W-1:0] quantum_q;
  logic      [  CREDIT_W-1:0] credit_depth_q    [   NUM_PORTS];
  logic      [  WEIGHT_W-1:0] weight_m1_q       [  NUM_QUEUES];
  logic      [     INT_W-1:0] int_enable_q;
  logic                       flush_valid_q;
  queue_t                     flush_queue_q;
  queue_t                     stat_queue_q;
  logic      [   GROUP_W-1:0] stat_group_q;

  logic      [     INT_W-1:0] int_status;
  logic      [APB_DATA_W-1:0] count             [NUM_COUNTERS];

  // Transfer state
  logic                       setup;
  logic                       apply;
  logic                       pready_q;
  logic      [    WAIT_W-1:0] waits_left;
  logic                       pslverr_q;
  logic      [APB_DATA_W-1:0] prdata_q;
  logic                       write_q;
  reg_e                       kind_q;
  logic      [   INDEX_W-1:0] index_q;
  logic      [   WDATA_W-1:0] wdata_q;
  logic                       stat_read_q;
  logic                       stat_group_read_q;
  logic                       stat_ids_read_q;
  logic      [           1:0] stat_field_q;

  assign setup = psel && !penable;
  assign apply = psel && penable && pready_q && write_q;

  // Address decode
  reg_e               kind;
  logic [INDEX_W-1:0] index;
  logic [        1:0] stat_field;
  logic               is_slot;
  logic               is_stat;

  assign stat_field = paddr[3:2];
  assign is_slot = kind == REG_Q_STAT || kind == REG_G_STAT;
  assign is_stat = is_slot || kind == REG_G_IDS;
  assign index = is_slot ? paddr[9:4] : paddr[7:2];

  always_comb begin
    kind = REG_NONE;
    if (paddr[1:0] == 2'b00) begin
      if (paddr[15:8] == PAGE_GLOBAL) begin
        case (paddr[7:2])
          WORD_MODE:          kind = REG_MODE;
          WORD_PORT_ENABLE:   kind = REG_PORT_ENABLE;
          WORD_PORT_DRAINED:  kind = REG_PORT_DRAINED;
          WORD_QUANTUM:       kind = REG_QUANTUM;
          WORD_FLUSH:         kind = REG_FLUSH;
          WORD_FLUSH_DONE_LO: kind = REG_FLUSH_DONE_LO;
          WORD_FLUSH_DONE_HI: kind = REG_FLUSH_DONE_HI;
          WORD_STATUS:        kind = REG_STATUS;
          WORD_FREE_CELLS:    kind = REG_FREE_CELLS;
          WORD_INT_STATUS:    kind = REG_INT_STATUS;
          WORD_INT_ENABLE:    kind = REG_INT_ENABLE;
          default:            kind = REG_NONE;
        endcase
      end else if (paddr[15:8] == PAGE_COUNTER) begin
        if (paddr[7:2] < INDEX_W'(NUM_COUNTERS)) kind = REG_COUNTER;
      end else if (paddr[15:8] == PAGE_PORT) begin
        if (paddr[7:2] < INDEX_W'(NUM_PORTS)) kind = REG_CREDIT_DEPTH;
      end else if (paddr[15:8] == PAGE_WEIGHT) begin
        kind = REG_WEIGHT;
      end else if (paddr[15:8] == PAGE_POOL) begin
        if (paddr[7:2] == WORD_COMMIT) kind = REG_COMMIT;
      end else if (paddr[15:8] == PAGE_G_IDS) begin
        kind = REG_G_IDS;
      end else if (paddr[15:10] == WINDOW_Q_STAT) begin
        kind = REG_Q_STAT;
      end else if (paddr[15:10] == WINDOW_G_STAT) begin
        kind = REG_G_STAT;
      end
    end
  end

  // Read data, taken in the setup phase
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] counter_value;
  logic [  CREDIT_W-1:0] credit_value;
  logic [  WEIGHT_W-1:0] weight_m1_value;

  assign credit_value = credit_depth_q[paddr[PORT_W+1:2]];
  assign weight_m1_value = weight_m1_q[paddr[QUEUE_W+1:2]];

  always_comb begin
    counter_value = '0;
    for (int unsigned i = 0; i < NUM_COUNTERS; i++) begin
      if (paddr[COUNTER_W+1:2] == COUNTER_W'(i)) counter_value = count[i];
    end
  end

  always_comb begin
    read_value = '0;
    case (kind)
      REG_MODE: read_value = APB_DATA_W'(mode_q);
      REG_PORT_ENABLE: read_value = APB_DATA_W'(port_enable_q);
      REG_PORT_DRAINED: read_value = APB_DATA_W'(cfg.drained);
      REG_QUANTUM: read_value = APB_DATA_W'(quantum_q);
      REG_FLUSH_DONE_LO: read_value = cfg.flush_done[APB_DATA_W-1:0];
      REG_FLUSH_DONE_HI: read_value = cfg.flush_done[NUM_QUEUES-1:APB_DATA_W];
      REG_STATUS: read_value = APB_DATA_W'({cfg.pool_empty, cfg.init_done});
      REG_FREE_CELLS: read_value = APB_DATA_W'(cfg.free_count);
      REG_INT_STATUS: read_value = APB_DATA_W'(int_status);
      REG_INT_ENABLE: read_value = APB_DATA_W'(int_enable_q);
      REG_COUNTER: read_value = counter_value;
      REG_CREDIT_DEPTH: read_value = APB_DATA_W'(credit_value);
      REG_WEIGHT: read_value = APB_DATA_W'({1'b0, weight_m1_value} + 1'b1);
      REG_NONE, REG_FLUSH, REG_Q_STAT, REG_G_STAT, REG_G_IDS, REG_COMMIT: read_value = '0;
      default: read_value = '0;
    endcase
  end

  // Write checks, also taken in the setup phase
  breakout_e                 new_mode;
  logic      [NUM_PORTS-1:0] mode_ports;
  logic      [NUM_PORTS-1:0] turned_on;
  logic                      write_ok;
  logic                      access_error;

  assign new_mode   = breakout_e'(pwdata[1:0]);
  assign mode_ports = ports_of_mode(mode_q) | ports_of_mode(new_mode);
  assign turned_on  = pwdata[NUM_PORTS-1:0] & ~port_enable_q;

  always_comb begin
    write_ok = 1'b0;
    case (kind)
      REG_MODE: begin
        write_ok = pwdata[APB_DATA_W-1:2] == '0 && mode_legal(new_mode) &&
            (new_mode == mode_q || (mode_ports & ~cfg.drained) == '0);
      end
      REG_PORT_ENABLE: write_ok = (turned_on & ~cfg.drained) == '0;
      REG_QUANTUM: begin
        write_ok = pwdata[APB_DATA_W-1:QUANTUM_W] == '0
            && pwdata[QUANTUM_W-1:0] >= QUANTUM_W'(MIN_QUANTUM);
      end
      REG_FLUSH: write_ok = pwdata[APB_DATA_W-1:QUEUE_W] == '0;
      REG_INT_STATUS: write_ok = 1'b1;
      REG_INT_ENABLE: write_ok = 1'b1;
      REG_COMMIT: write_ok = 1'b1;
      REG_CREDIT_DEPTH: begin
        write_ok = pwdata[APB_DATA_W-1:CREDIT_W] == '0 && pwdata[CREDIT_W-1:0] != '0;
      end
      REG_WEIGHT: begin
        write_ok = pwdata[APB_DATA_W-1:WEIGHT_W+1] == '0 && pwdata[WEIGHT_W:0] != '0
            && pwdata[WEIGHT_W:0] <= (WEIGHT_W + 1)'(MAX_WEIGHT);
      end
      REG_NONE, REG_PORT_DRAINED, REG_FLUSH_DONE_LO, REG_FLUSH_DONE_HI, REG_STATUS,
          REG_FREE_CELLS, REG_COUNTER, REG_Q_STAT, REG_G_STAT, REG_G_IDS:
      write_ok = 1'b0;
      default: write_ok = 1'b0;
    endcase
  end

  // Shadowed settings and their statuses answer for their own pages
  logic                  adm_hit;
  logic                  adm_write_ok;
  logic [APB_DATA_W-1:0] adm_read;
  logic                  sched_hit;
  logic                  sched_write_ok;
  logic [APB_DATA_W-1:0] sched_read;
  logic                  wd_hit;
  logic                  wd_write_ok;
  logic [APB_DATA_W-1:0] wd_read;
  logic                  counter_hit;
  logic                  counter_slow;
  logic [APB_DATA_W-1:0] counter_read_q;
  logic                  mapped;
  logic                  any_write_ok;
  logic [    WAIT_W-1:0] waits;

  assign mapped = kind != REG_NONE || adm_hit || sched_hit || wd_hit || counter_hit;
  assign any_write_ok = write_ok || adm_write_ok || sched_write_ok || wd_write_ok;
  assign access_error = !mapped || (pwrite && (!any_write_ok || pstrb != '1));

  // Wait states of a read
  always_comb begin
    if (pwrite) begin
      waits = '0;
    end else if (is_stat) begin
      waits = STAT_WAITS;
    end else if (counter_slow) begin
      waits = COUNTER_WAITS;
    end else begin
      waits = '0;
    end
  end

  // Transfer control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      write_q     <= 1'b0;
      stat_read_q <= 1'b0;
      waits_left  <= '0;
    end else if (setup) begin
      pready_q    <= waits == '0;
      pslverr_q   <= access_error;
      prdata_q    <= pwrite ? '0 : read_value | adm_read | sched_read | wd_read;
      write_q     <= pwrite && !access_error;
      stat_read_q <= !pwrite && is_stat;
      waits_left  <= waits;
    end else if (psel && penable && !pready_q) begin
      pready_q   <= waits_left == LAST_WAIT;
      waits_left <= waits_left - 1'b1;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      write_q   <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      kind_q            <= kind;
      index_q           <= index;
      wdata_q           <= pwdata[WDATA_W-1:0];
      stat_group_read_q <= kind == REG_G_STAT;
      stat_ids_read_q   <= kind == REG_G_IDS;
      stat_field_q      <= stat_field;
    end
  end

  // Watermark clear, in the access cycle in which the owner registers the value
  logic q_mark_clear_q;
  logic g_mark_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_mark_clear_q <= 1'b0;
      g_mark_clear_q <= 1'b0;
    end else begin
      q_mark_clear_q <= setup && !pwrite && kind == REG_Q_STAT && stat_field == FIELD_WATERMARK;
      g_mark_clear_q <= setup && !pwrite && kind == REG_G_STAT && stat_field == FIELD_WATERMARK;
    end
  end

  assign cfg.stat_q_mark_clear = q_mark_clear_q;
  assign cfg.stat_g_mark_clear = g_mark_clear_q;

  // Statistics select, held until the next statistics access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_queue_q <= '0;
      stat_group_q <= '0;
    end else if (setup && kind == REG_Q_STAT) begin
      stat_queue_q <= queue_t'(index);
    end else if (setup && (kind == REG_G_STAT || kind == REG_G_IDS)) begin
      stat_group_q <= index;
    end
  end

  // Register writes at the end of the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q         <= RESET_MODE;
      port_enable_q  <= '0;
      quantum_q      <= QUANTUM_W'(MIN_QUANTUM);
      credit_depth_q <= '{default: CREDIT_RESET};
      weight_m1_q    <= '{default: '0};
      int_enable_q   <= '0;
      flush_valid_q  <= 1'b0;
      flush_queue_q  <= '0;
    end else begin
      flush_valid_q <= apply && kind_q == REG_FLUSH;
      if (apply) begin
        case (kind_q)
          REG_MODE: mode_q <= breakout_e'(wdata_q[1:0]);
          REG_PORT_ENABLE: port_enable_q <= wdata_q[NUM_PORTS-1:0];
          REG_QUANTUM: quantum_q <= wdata_q[QUANTUM_W-1:0];
          REG_FLUSH: flush_queue_q <= queue_t'(wdata_q);
          REG_INT_ENABLE: int_enable_q <= wdata_q[INT_W-1:0];
          REG_CREDIT_DEPTH: credit_depth_q[index_q[PORT_W-1:0]] <= wdata_q[CREDIT_W-1:0];
          REG_WEIGHT: weight_m1_q[index_q] <= WEIGHT_W'(wdata_q[WEIGHT_W:0] - 1'b1);
          REG_NONE, REG_PORT_DRAINED, REG_FLUSH_DONE_LO, REG_FLUSH_DONE_HI, REG_STATUS,
              REG_FREE_CELLS, REG_INT_STATUS, REG_COUNTER, REG_Q_STAT, REG_G_STAT, REG_G_IDS,
              REG_COMMIT:
          ;
          default: ;
        endcase
      end
    end
  end

  // Event counters and sticky status
  ltm_csr_events #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .INT_W       (INT_W),
      .COUNT_W     (APB_DATA_W)
  ) u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .adm_event   (cfg.adm_event),
      .rel_early   (cfg.rel_early),
      .credit_early(cfg.credit_early),
      .credit_over (cfg.credit_over),
      .age_event   (cfg.age_event),
      .storm_event (wd.storm_event),
      .init_done   (cfg.init_done),
      .pool_empty  (cfg.pool_empty),
      .clear_valid (apply && kind_q == REG_INT_STATUS),
      .clear_mask  (wdata_q[INT_W-1:0]),
      .int_status  (int_status),
      .count       (count)
  );

  // Interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(int_status & int_enable_q);
    end
  end

  // Statistics come from the owners' registers after the wait state
  logic [APB_DATA_W-1:0] stat_value;
  logic [APB_DATA_W-1:0] ids_value;

  always_comb begin
    ids_value = '0;
    ids_value[IDS_SHARED_LSB+:IDS_W] = cfg.stat_g_ids;
    ids_value[IDS_HEADROOM_LSB+:IDS_W] = cfg.stat_g_id_headroom;
  end

  always_comb begin
    stat_value = '0;
    if (stat_ids_read_q) begin
      stat_value = ids_value;
    end else if (stat_group_read_q) begin
      case (stat_field_q)
        FIELD_G_RESV:     stat_value = APB_DATA_W'(cfg.stat_g_resv);
        FIELD_G_SHARED:   stat_value = APB_DATA_W'(cfg.stat_g_shared);
        FIELD_G_HEADROOM: stat_value = APB_DATA_W'(cfg.stat_g_headroom);
        FIELD_WATERMARK:  stat_value = APB_DATA_W'(cfg.stat_g_watermark);
        default:          stat_value = '0;
      endcase
    end else begin
      case (stat_field_q)
        FIELD_Q_PACKETS: stat_value = APB_DATA_W'(cfg.stat_q_packets);
        FIELD_Q_RESV:    stat_value = APB_DATA_W'(cfg.stat_q_resv);
        FIELD_Q_SHARED:  stat_value = APB_DATA_W'(cfg.stat_q_shared);
        FIELD_WATERMARK: stat_value = APB_DATA_W'(cfg.stat_q_watermark);
        default:         stat_value = '0;
      endcase
    end
  end

  // Outputs
  assign pready = pready_q;
  assign pslverr = pslverr_q;
  assign prdata = stat_read_q ? stat_value : prdata_q | counter_read_q;

  assign cfg.mode = mode_q;
  assign cfg.port_enable = port_enable_q;
  assign cfg.credit_depth = credit_depth_q;
  assign cfg.dwrr_weight = weight_m1_q;
  assign cfg.dwrr_quantum = quantum_q;
  assign cfg.flush_valid = flush_valid_q;
  assign cfg.flush_queue = flush_queue_q;
  assign cfg.stat_queue = stat_queue_q;
  assign cfg.stat_group = stat_group_q;

  // Shadowed settings, a COMMIT write with bit 0 set applies every set at once. The units
  // see the commit pulse in the cycle after the copy.
  logic commit_write;
  logic commit_q;

  assign commit_write = apply && kind_q == REG_COMMIT && wdata_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit_write;
    end
  end

  assign thresh.commit = commit_q;
  assign sched_cfg.commit = commit_q;
  assign wd.commit = commit_q;

  ltm_csr_adm_set #(
      .WDATA_W(WDATA_W)
  ) u_adm_set (
      .clk      (clk),
      .rst_n    (rst_n),
      .setup    (setup),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .hit      (adm_hit),
      .write_ok (adm_write_ok),
      .read_data(adm_read),
      .apply    (apply),
      .wdata    (wdata_q),
      .commit   (commit_write),
      .pfc_xoff (cfg.pfc_xoff),
      .thresh   (thresh)
  );

  ltm_csr_sched_set #(
      .WDATA_W(SETTING_W)
  ) u_sched_set (
      .clk      (clk),
      .rst_n    (rst_n),
      .setup    (setup),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .hit      (sched_hit),
      .write_ok (sched_write_ok),
      .read_data(sched_read),
      .apply    (apply),
      .wdata    (wdata_q[SETTING_W-1:0]),
      .commit   (commit_write),
      .sched_cfg(sched_cfg)
  );

  ltm_csr_wd_set #(
      .WDATA_W(SETTING_W)
  ) u_wd_set (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .paddr      (paddr),
      .wdata_above(pwdata[APB_DATA_W-1:WD_TIME_W]),
      .hit        (wd_hit),
      .write_ok   (wd_write_ok),
      .read_data  (wd_read),
      .apply      (apply),
      .wdata      (wdata_q[SETTING_W-1:0]),
      .commit     (commit_write),
      .wd         (wd)
  );

  // Per-queue counters
  ltm_csr_counters u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .hit        (counter_hit),
      .slow_read  (counter_slow),
      .read_data  (counter_read_q),
      .qevent     (qevent),
      .queue      (queue),
      .mode       (mode_q),
      .port_enable(port_enable_q),
      .storm      (wd.storm)
  );

endmodule
