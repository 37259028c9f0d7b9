// Register block against the testbench's own table of shadowed settings and live statuses,
// and its per-queue counters against a model fed from the same event pins
module tb_csr;
  import ltm_pkg::*;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  always #1 clk = ~clk;

  ltm_thresh_if thresh ();
  ltm_sched_cfg_if sched_cfg ();
  ltm_cfg_if cfg ();
  ltm_qevent_if qevent[LANES] ();
  ltm_queue_if queue[HALVES] ();
  ltm_wd_if wd ();

  ltm_csr u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .thresh   (thresh.csr),
      .sched_cfg(sched_cfg.csr),
      .cfg      (cfg.csr),
      .qevent   (qevent),
      .queue    (queue),
      .wd       (wd.csr)
  );

  // Enqueue lanes and dequeue halves, reached by index
  virtual ltm_qevent_if lane_if[ LANES];
  virtual ltm_queue_if  half_if[HALVES];

  // Shadowed settings as the register map gives them
  typedef enum int unsigned {
    RULE_RANGE,
    RULE_ALPHA,
    RULE_MASK,
    RULE_LOSSLESS,
    RULE_ID_FIELDS
  } rule_e;

  typedef enum int unsigned {
    S_EGRESS_POOL,
    S_INGRESS_POOL,
    S_Q_MIN,
    S_Q_ALPHA,
    S_G_ALPHA,
    S_G_HEADROOM,
    S_G_XON_HYST,
    S_ECN_KMIN,
    S_ECN_KMAX,
    S_ECN_PMAX,
    S_ECN_SLOPE,
    S_ECN_CTRL,
    S_LOSSLESS,
    S_PFC_QUANTA,
    S_PFC_REFRESH,
    S_STRICT_CLASSES,
    S_GUAR_PERIOD,
    S_GUAR_BYTES,
    S_AGE_TICK,
    S_AGE_LIMIT,
    S_P_SHAPE_RATE,
    S_P_SHAPE_BURST,
    S_Q_SHAPE_RATE,
    S_Q_SHAPE_BURST,
    S_WD_TIMEOUT,
    S_WD_RESTORE,
    S_MC_ID_POOL,
    S_G_MC_IDS,
    NUM_SETTINGS
  } setting_e;

  typedef struct {
    string       name;
    int unsigned base;
    int unsigned stride;
    int unsigned count;
    rule_e       rule;
    longint      low;
    longint      high;
    int unsigned mask_bits;
    int unsigned reset;
  } setting_t;

  localparam int unsigned COMMIT = 32'h2000;
  localparam int unsigned EGRESS_USED = 32'h200c;
  localparam int unsigned INGRESS_USED = 32'h2010;
  localparam int unsigned MC_IDS_USED = 32'h2018;
  localparam int unsigned G_MC_IDS_USED = 32'h2c00;
  localparam int unsigned G_STAT = 32'h1400;
  localparam int unsigned PFC_XOFF_LO = 32'h0c60;
  localparam int unsigned PFC_XOFF_HI = 32'h0c64;
  localparam int unsigned INT_STATUS = 32'h0030;
  localparam int unsigned INT_ENABLE = 32'h0034;
  localparam int unsigned COUNTER_BASE = 32'h0100;
  localparam int unsigned MODE = 32'h0000;
  localparam int unsigned PORT_ENABLE = 32'h0004;
  localparam int unsigned DWRR_QUANTUM = 32'h000c;
  localparam int unsigned CREDIT_DEPTH_BASE = 32'h0200;
  localparam int unsigned DWRR_WEIGHT_BASE = 32'h0400;
  localparam int unsigned WD_STATUS_LO = 32'h1804;
  localparam int unsigned WD_STATUS_HI = 32'h1808;
  localparam int unsigned Q_COUNTERS = 32'h3000;
  localparam int unsigned Q_COUNTERS_END = 32'h5000;
  localparam int unsigned Q_SLOT = 128;
  localparam int unsigned CELLS = NUM_CELLS;
  // Partition term at reset, per lane: 32 held addresses, 9 cells and twelve failed packets of
  // 36 cells
  localparam int unsigned RESET_POOL = CELLS - LANES * (32 + 9 + 12 * 36);
  localparam int unsigned IDS = NUM_REPLICAS;
  localparam int unsigned ID_FIELD_MASK = 32'h3fff;
  localparam int unsigned HEADROOM_SHIFT = 16;
  localparam int unsigned MAX_24 = 24'hffffff;
  localparam int unsigned MAX_20 = 20'hfffff;

  setting_t    table_of    [NUM_SETTINGS];
  int unsigned shadow_model[NUM_SETTINGS] [NUM_QUEUES];
  int unsigned live_model  [NUM_SETTINGS] [NUM_QUEUES];
  int unsigned cycle;
  int unsigned checks;

  task automatic fail(input string text);
    $fatal(1, "FAIL cycle %0d: %s", cycle, text);
  endtask

  function automatic setting_t entry(input string name, input int unsigned base,
                                     input int unsigned stride, input int unsigned count,
                                     input rule_e rule, input longint low, input longint high,
                                     input int unsigned mask_bits, input int unsigned reset);
    setting_t value;
    value.name = name;
    value.base = base;
    value.stride = stride;
    value.count = count;
    value.rule = rule;
    value.low = low;
    value.high = high;
    value.mask_bits = mask_bits;
    value.reset = reset;
    return value;
  endfunction

  task automatic build_table();
    table_of[S_EGRESS_POOL] = entry("EGRESS_POOL", 'h2004, 0, 1, RULE_RANGE, 0, CELLS, 0, CELLS);
    table_of[S_INGRESS_POOL] =
        entry("INGRESS_POOL", 'h2008, 0, 1, RULE_RANGE, 0, CELLS, 0, RESET_POOL);
    table_of[S_Q_MIN] = entry("Q_MIN", 'h2100, 4, 64, RULE_RANGE, 0, CELLS, 0, 0);
    table_of[S_Q_ALPHA] = entry("Q_ALPHA", 'h2200, 4, 64, RULE_ALPHA, 0, 15, 0, 15);
    table_of[S_G_ALPHA] = entry("G_ALPHA", 'h2300, 4, 64, RULE_ALPHA, 0, 15, 0, 15);
    table_of[S_G_HEADROOM] = entry("G_HEADROOM", 'h2400, 4, 64, RULE_RANGE, 0, CELLS, 0, 0);
    table_of[S_G_XON_HYST] = entry("G_XON_HYST", 'h2500, 4, 64, RULE_RANGE, 0, CELLS, 0, 0);
    table_of[S_ECN_KMIN] = entry("ECN_KMIN", 'h2600, 16, 64, RULE_RANGE, 0, CELLS, 0, 0);
    table_of[S_ECN_KMAX] = entry("ECN_KMAX", 'h2604, 16, 64, RULE_RANGE, 0, CELLS, 0, 0);
    table_of[S_ECN_PMAX] = entry("ECN_PMAX", 'h2608, 16, 64, RULE_RANGE, 0, 65535, 0, 0);
    table_of[S_ECN_SLOPE] = entry("ECN_SLOPE", 'h260c, 16, 64, RULE_RANGE, 0, 65535, 0, 0);
    table_of[S_ECN_CTRL] = entry("ECN_CTRL", 'h2a00, 4, 64, RULE_MASK, 0, 0, 2, 0);
    table_of[S_LOSSLESS] = entry("LOSSLESS", 'h0c00, 4, 8, RULE_LOSSLESS, 0, 0, 8, 0);
    table_of[S_PFC_QUANTA] = entry("PFC_QUANTA", 'h0c20, 4, 8, RULE_RANGE, 0, 65535, 0, 'hffff);
    table_of[S_PFC_REFRESH] = entry("PFC_REFRESH", 'h0c40, 4, 8, RULE_RANGE, 1, MAX_24, 0, 65536);
    table_of[S_STRICT_CLASSES] = entry("STRICT_CLASSES", 'h0500, 4, 8, RULE_MASK, 0, 0, 8, 0);
    table_of[S_GUAR_PERIOD] = entry("GUAR_PERIOD", 'h0520, 4, 8, RULE_RANGE, 1, MAX_24, 0, 65536);
    table_of[S_GUAR_BYTES] = entry("GUAR_BYTES", 'h0600, 4, 64, RULE_RANGE, 0, MAX_24, 0, 0);
    table_of[S_AGE_TICK] = entry("AGE_TICK", 'h0700, 0, 1, RULE_RANGE, 64, 65535, 0, 384);
    table_of[S_AGE_LIMIT] = entry("AGE_LIMIT", 'h0720, 4, 8, RULE_RANGE, 0, 32767, 0, 0);
    table_of[S_P_SHAPE_RATE] = entry("P_SHAPE_RATE", 'h0300, 8, 8, RULE_RANGE, 0, MAX_24, 0, 0);
    table_of[S_P_SHAPE_BURST] =
        entry("P_SHAPE_BURST", 'h0304, 8, 8, RULE_RANGE, 1, MAX_20, 0, 18432);
    table_of[S_Q_SHAPE_RATE] = entry("Q_SHAPE_RATE", 'h0800, 8, 64, RULE_RANGE, 0, MAX_24, 0, 0);
    table_of[S_Q_SHAPE_BURST] =
        entry("Q_SHAPE_BURST", 'h0804, 8, 64, RULE_RANGE, 1, MAX_20, 0, 18432);
    table_of[S_WD_TIMEOUT] = entry("WD_TIMEOUT", 'h1800, 0, 1, RULE_RANGE, 0, MAX_24, 0, 0);
    table_of[S_WD_RESTORE] = entry("WD_RESTORE", 'h180c, 0, 1, RULE_RANGE, 0, MAX_24, 0, 0);
    table_of[S_MC_ID_POOL] = entry("MC_ID_POOL", 'h2014, 0, 1, RULE_RANGE, 0, IDS, 0, IDS);
    table_of[S_G_MC_IDS] = entry("G_MC_IDS", 'h2b00, 4, 64, RULE_ID_FIELDS, 0, IDS, 0, IDS);
  endtask

  function automatic int unsigned address_of(input setting_e id, input int unsigned index);
    return table_of[id].base + table_of[id].stride * index;
  endfunction

  function automatic int unsigned ones(input int unsigned value);
    int unsigned total;
    total = 0;
    for (int unsigned i = 0; i < 32; i++) total += (value >> i) & 1;
    return total;
  endfunction

  // Whether the map accepts a value, and what reads back after it
  function automatic bit accepts(input setting_e id, input int unsigned value);
    case (table_of[id].rule)
      RULE_RANGE:
      return longint'(value) >= table_of[id].low && longint'(value) <= table_of[id].high;
      RULE_ALPHA: return value <= 10 || value == 15;
      RULE_MASK: return 1'b1;
      RULE_LOSSLESS: return ones(value & 'hff) <= 4;
      RULE_ID_FIELDS: begin
        return (value & ~(ID_FIELD_MASK | (ID_FIELD_MASK << HEADROOM_SHIFT))) == 0
            && (value & ID_FIELD_MASK) <= IDS && ((value >> HEADROOM_SHIFT) & ID_FIELD_MASK) <= IDS;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic int unsigned stored(input setting_e id, input int unsigned value);
    if (table_of[id].rule == RULE_MASK || table_of[id].rule == RULE_LOSSLESS) begin
      return value & ((1 << table_of[id].mask_bits) - 1);
    end
    return value;
  endfunction

  // Live value of one setting at the block's outputs
  function automatic int unsigned live_of(input setting_e id, input int unsigned i);
    case (id)
      S_EGRESS_POOL: return 32'(thresh.egress_pool);
      S_INGRESS_POOL: return 32'(thresh.ingress_pool);
      S_Q_MIN: return 32'(thresh.q_min[i]);
      S_Q_ALPHA: return 32'(thresh.q_alpha[i]);
      S_G_ALPHA: return 32'(thresh.g_alpha[i]);
      S_G_HEADROOM: return 32'(thresh.g_headroom[i]);
      S_G_XON_HYST: return 32'(thresh.g_hyst[i]);
      S_ECN_KMIN: return 32'(thresh.ecn_kmin[i]);
      S_ECN_KMAX: return 32'(thresh.ecn_kmax[i]);
      S_ECN_PMAX: return 32'(thresh.ecn_pmax[i]);
      S_ECN_SLOPE: return 32'(thresh.ecn_slope[i]);
      S_ECN_CTRL: return {30'b0, thresh.ecn_drop[i], thresh.ecn_enable[i]};
      S_LOSSLESS: return 32'(thresh.lossless[i]);
      S_PFC_QUANTA: return 32'(thresh.pfc_quanta[i]);
      S_PFC_REFRESH: return 32'(thresh.pfc_refresh[i]);
      S_STRICT_CLASSES: return 32'(sched_cfg.strict[i]);
      S_GUAR_PERIOD: return 32'(sched_cfg.guar_period[i]);
      S_GUAR_BYTES: return 32'(sched_cfg.guar_bytes[i]);
      S_AGE_TICK: return 32'(sched_cfg.age_tick);
      S_AGE_LIMIT: return 32'(sched_cfg.age_limit[i]);
      S_P_SHAPE_RATE: return 32'(sched_cfg.p_rate[i]);
      S_P_SHAPE_BURST: return 32'(sched_cfg.p_burst[i]);
      S_Q_SHAPE_RATE: return 32'(sched_cfg.q_rate[i]);
      S_Q_SHAPE_BURST: return 32'(sched_cfg.q_burst[i]);
      S_WD_TIMEOUT: return 32'(wd.timeout);
      S_WD_RESTORE: return 32'(wd.restore);
      S_MC_ID_POOL: return 32'(thresh.mc_id_pool);
      S_G_MC_IDS: begin
        return 32'(thresh.g_mc_id_limit[i]) | (32'(thresh.g_mc_id_headroom[i]) << HEADROOM_SHIFT);
      end
      default: return 0;
    endcase
  endfunction

  // Wait states of a transfer: one for statistics and group ids, three for the low word of
  // a counter
  function automatic int unsigned waits_of(input bit write, input int unsigned addr);
    if (write || (addr & 3) != 0) return 0;
    if (addr >= 'h1000 && addr < 'h1800) return 1;
    if (addr >= G_MC_IDS_USED && addr < G_MC_IDS_USED + 'h100) return 1;
    if (addr >= Q_COUNTERS && addr < Q_COUNTERS_END && (addr % Q_SLOT) < 'h58 && (addr & 'h7) == 0)
      return 3;
    return 0;
  endfunction

  // APB requester, driven on the falling edge. A call made right after another starts its
  // setup phase in the cycle after the previous access, so calls run back to back.
  task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                     input logic [3:0] strb, output int unsigned rdata, output bit error);
    int unsigned seen;
    int unsigned waits;
    waits = waits_of(write, addr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    seen = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      seen++;
      if (seen > 3) fail($sformatf("0x%04x: pready never came", addr));
    end
    if (seen != waits) fail($sformatf("0x%04x: %0d wait states, expected %0d", addr, seen, waits));
    rdata = prdata;
    error = pslverr;
    checks++;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic write_expect(input int unsigned addr, input int unsigned data, input bit refused,
                              input logic [3:0] strb = 4'hf);
    int unsigned rdata;
    bit error;
    apb(1'b1, addr, data, strb, rdata, error);
    if (error != refused) begin
      fail($sformatf("write 0x%08x to 0x%04x: pslverr %0d, expected %0d", data, addr, error, refused
           ));
    end
  endtask

  task automatic read_expect(input int unsigned addr, input int unsigned expected,
                             input bit refused = 1'b0);
    int unsigned rdata;
    bit error;
    apb(1'b0, addr, 0, 4'h0, rdata, error);
    if (error != refused) fail($sformatf("read of 0x%04x: pslverr %0d", addr, error));
    if (!refused && rdata != expected) begin
      fail($sformatf("read of 0x%04x: 0x%08x, expected 0x%08x", addr, rdata, expected));
    end
  endtask

  task automatic check_setting(input setting_e id, input int unsigned i);
    read_expect(address_of(id, i), shadow_model[id][i]);
  endtask

  task automatic check_live();
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      for (int unsigned i = 0; i < table_of[s].count; i++) begin
        if (live_of(setting_e'(s), i) != live_model[s][i]) begin
          fail($sformatf(
               "live %s[%0d] is 0x%0x, expected 0x%0x",
               table_of[s].name,
               i,
               live_of(
                   setting_e'(s), i
               ),
               live_model[s][i]
               ));
        end
      end
    end
  endtask

  // Writes one setting and follows the model, then reads it back
  task automatic write_setting(input setting_e id, input int unsigned i, input int unsigned value,
                               input bit read_back = 1'b1);
    bit refused;
    refused = !accepts(id, value);
    write_expect(address_of(id, i), value, refused);
    if (!refused) shadow_model[id][i] = stored(id, value);
    if (read_back) check_setting(id, i);
  endtask

  function automatic int unsigned legal_value(input setting_e id);
    int unsigned value;
    case (table_of[id].rule)
      RULE_RANGE: begin
        value = int'(table_of[id].low) + $urandom_range(int'(table_of[id].high - table_of[id].low));
      end
      RULE_ALPHA: value = ($urandom_range(11) == 11) ? 15 : $urandom_range(10);
      RULE_MASK: value = $urandom;
      RULE_LOSSLESS: begin
        do value = $urandom; while (!accepts(id, value));
      end
      RULE_ID_FIELDS: value = $urandom_range(IDS) | ($urandom_range(IDS) << HEADROOM_SHIFT);
      default: value = 0;
    endcase
    return value;
  endfunction

  // Commit, with the pulse and the copy seen in the cycle after the write's access cycle
  task automatic commit(input int unsigned data);
    bit applies;
    int unsigned rdata;
    bit error;
    applies = data[0];
    fork
      apb(1'b1, COMMIT, data, 4'hf, rdata, error);
      begin
        // Live set still old at the edge that ends the access cycle, new after it
        @(posedge clk);
        if (thresh.commit || sched_cfg.commit || wd.commit) fail("commit pulse in the setup phase");
        @(posedge clk);
        if (thresh.commit || sched_cfg.commit || wd.commit)
          fail("commit pulse in the access cycle");
        check_live();
        @(negedge clk);
        if (thresh.commit != applies || sched_cfg.commit != applies || wd.commit != applies) begin
          fail(
              $sformatf(
              "COMMIT <= 0x%0x: pulse %0d %0d %0d", data, thresh.commit, sched_cfg.commit, wd.commit
              ));
        end
        if (applies) live_model = shadow_model;
        check_live();
        @(negedge clk);
        if (thresh.commit || sched_cfg.commit || wd.commit)
          fail("commit pulse longer than one cycle");
      end
    join
    if (error) fail($sformatf("COMMIT <= 0x%0x refused", data));
  endtask

  // Live statuses and event inputs, changed on the falling edge
  task automatic quiet_inputs();
    cfg.init_done = 1'b1;
    cfg.free_count = '0;
    cfg.pool_empty = 1'b0;
    cfg.rel_early = 1'b0;
    cfg.drained = '1;
    cfg.credit_over = '0;
    cfg.credit_early = '0;
    cfg.flush_done = '1;
    cfg.adm_event = '0;
    cfg.stat_q_resv = '0;
    cfg.stat_q_shared = '0;
    cfg.stat_g_resv = '0;
    cfg.stat_g_headroom = '0;
    cfg.stat_q_packets = '0;
    cfg.age_event = '0;
    cfg.pfc_xoff = '0;
    thresh.egress_used = '0;
    thresh.ingress_used = '0;
    thresh.mc_ids_used = '0;
    wd.storm = '0;
    wd.storm_event = 1'b0;
    quiet_events();
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Tests
  task automatic test_reset_values();
    read_expect(INT_STATUS, 0);
    read_expect(INT_ENABLE, 0);
    if (irq) fail("irq after reset");
    for (int unsigned i = 0; i < 17; i++) read_expect(COUNTER_BASE + 4 * i, 0);
    read_expect(PORT_ENABLE, 0);
    read_expect(DWRR_QUANTUM, 32'h4800);
    for (int unsigned p = 0; p < NUM_PORTS; p++) read_expect(CREDIT_DEPTH_BASE + 4 * p, 16);
    for (int unsigned q = 0; q < NUM_QUEUES; q++) read_expect(DWRR_WEIGHT_BASE + 4 * q, 1);
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      for (int unsigned i = 0; i < table_of[s].count; i++) begin
        shadow_model[s][i] = table_of[s].reset;
        live_model[s][i]   = table_of[s].reset;
        check_setting(setting_e'(s), i);
      end
    end
    check_live();
    if (thresh.commit || sched_cfg.commit || wd.commit) fail("commit pulse after reset");
    read_expect(COMMIT, 0);
  endtask

  task automatic test_ranges();
    int unsigned values[$];
    int unsigned i;
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      values = {0, 1, 32'hffffffff, 32'h80000000, $urandom};
      case (table_of[s].rule)
        RULE_RANGE: begin
          values.push_back(int'(table_of[s].high));
          values.push_back(int'(table_of[s].high) + 1);
          values.push_back(int'(table_of[s].low));
          if (table_of[s].low > 0) values.push_back(int'(table_of[s].low) - 1);
          values.push_back(int'(table_of[s].high) | (1 << 24));
        end
        RULE_ALPHA: values = {values, 9, 10, 11, 14, 15, 16, 31, 32'h1000000f};
        RULE_MASK: values = {values, 32'h1ff, 32'hfffffffe, 32'h2};
        RULE_LOSSLESS:
        values = {values, 32'h0f, 32'hf0, 32'h1f, 32'hf8, 32'hff, 32'h100, 32'hffffff0f, 32'h155};
        RULE_ID_FIELDS: begin
          values = {
            values,
            IDS,
            IDS + 1,
            IDS << HEADROOM_SHIFT,
            (IDS + 1) << HEADROOM_SHIFT,
            IDS | (IDS << HEADROOM_SHIFT),
            ID_FIELD_MASK,
            ID_FIELD_MASK << HEADROOM_SHIFT,
            32'h4000,
            32'h8000,
            32'h4000_0000,
            32'h8000_0000 | IDS,
            32'h0001_0001
          };
        end
        default: ;
      endcase
      foreach (values[v]) begin
        i = $urandom_range(table_of[s].count - 1);
        write_setting(setting_e'(s), i, values[v]);
      end
      // Every entry decoded on its own
      i = $urandom_range(table_of[s].count - 1);
      write_expect(address_of(setting_e'(s), i), legal_value(setting_e'(s)), 1'b1, 4'b0111);
      check_setting(setting_e'(s), i);
    end
    check_live();
  endtask

  task automatic test_lossless();
    // Five priorities refused, four accepted, bits above the field ignored
    write_setting(S_LOSSLESS, 3, 32'h0f);
    write_setting(S_LOSSLESS, 3, 32'h1f);
    write_setting(S_LOSSLESS, 3, 32'h3e);
    write_setting(S_LOSSLESS, 3, 32'hfff0);
    write_setting(S_LOSSLESS, 3, 32'hff00_0081);
    if (shadow_model[S_LOSSLESS][3] != 32'h81) fail("LOSSLESS model out of step");
  endtask

  task automatic test_fill_and_commit();
    int unsigned order[$];
    setting_e id;
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      for (int unsigned i = 0; i < table_of[s].count; i++) order.push_back(s * 64 + i);
    end
    order.shuffle();
    foreach (order[k]) begin
      id = setting_e'(order[k] / 64);
      write_setting(id, order[k] % 64, legal_value(id), 1'b0);
    end
    for (int s = 0; s < NUM_SETTINGS; s++) begin
      for (int unsigned i = 0; i < table_of[s].count; i++) check_setting(setting_e'(s), i);
    end
    check_live();
    commit(0);
    commit(32'hfffffffe);
    check_live();
    commit(1);
    check_live();
    // Shadow keeps its values after the commit, a second commit changes nothing
    for (int s = 0; s < NUM_SETTINGS; s++) check_setting(setting_e'(s), 0);
    commit(32'hffffffff);
  endtask

  task automatic test_unmapped();
    int unsigned addresses[$];
    addresses = {
      'h0340,
      'h03fc,
      'h0540,
      'h05fc,
      'h0704,
      'h071c,
      'h0740,
      'h07fc,
      'h0a00,
      'h0bfc,
      'h0c68,
      'h0c6c,
      'h0c7c,
      'h0c80,
      'h0ffc,
      'h201c,
      'h20fc,
      'h2d00,
      'h2ffc,
      'h2b02,
      'h2c01,
      'h0c02,
      'h2101,
      'h2603,
      'h1810,
      'h18fc,
      'h1900,
      'h1ffc,
      'h1802,
      'h3058,
      'h305c,
      'h307c,
      'h3ff8,
      'h3ffc,
      'h4fd8,
      'h4ffc,
      'h3001,
      'h3006,
      'h5000,
      'h5004,
      'h8000,
      'hfffc
    };
    foreach (addresses[a]) begin
      read_expect(addresses[a], 0, 1'b1);
      write_expect(addresses[a], 1, 1'b1);
    end
    // Read-only statuses refuse writes
    write_expect(EGRESS_USED, 0, 1'b1);
    write_expect(INGRESS_USED, 0, 1'b1);
    write_expect(MC_IDS_USED, 0, 1'b1);
    write_expect(G_MC_IDS_USED, 0, 1'b1);
    write_expect(G_MC_IDS_USED + 4 * 63, 0, 1'b1);
    write_expect(PFC_XOFF_LO, 0, 1'b1);
    write_expect(PFC_XOFF_HI, 0, 1'b1);
    write_expect(WD_STATUS_LO, 0, 1'b1);
    write_expect(WD_STATUS_HI, 0, 1'b1);
    write_expect(COMMIT, 1, 1'b1, 4'b1110);
    // Counter slots refuse writes
    write_expect(Q_COUNTERS, 0, 1'b1);
    write_expect(Q_COUNTERS + Q_SLOT * 31 + 'h54, 0, 1'b1);
    write_expect(Q_COUNTERS + Q_SLOT * 32, 0, 1'b1);
    write_expect(Q_COUNTERS + Q_SLOT * 63 + 'h54, 0, 1'b1);
    check_live();
  endtask

  task automatic test_statuses();
    logic [NUM_GROUPS-1:0] xoff;
    logic [NUM_QUEUES-1:0] storm;
    for (int round = 0; round < 8; round++) begin
      xoff = {$urandom, $urandom};
      cfg.pfc_xoff = xoff;
      storm = {$urandom, $urandom};
      wd.storm = storm;
      read_expect(WD_STATUS_LO, storm[31:0]);
      read_expect(WD_STATUS_HI, storm[63:32]);
      thresh.egress_used  = occ_t'($urandom_range(CELLS));
      thresh.ingress_used = occ_t'($urandom_range(CELLS));
      read_expect(EGRESS_USED, 32'(thresh.egress_used));
      read_expect(INGRESS_USED, 32'(thresh.ingress_used));
      thresh.mc_ids_used = ids_t'($urandom_range(IDS));
      read_expect(MC_IDS_USED, 32'(thresh.mc_ids_used));
      read_expect(PFC_XOFF_LO, xoff[31:0]);
      read_expect(PFC_XOFF_HI, xoff[63:32]);
    end
    cfg.pfc_xoff = '0;
    wd.storm = '0;
  endtask

  // Counters 12 to 16 and status bits 11 and 12
  task automatic test_events();
    int unsigned lossless;
    int unsigned marks;
    int unsigned ecn_drops;
    int unsigned aged;
    int unsigned rdata;
    bit error;
    lossless = 0;
    marks = 0;
    ecn_drops = 0;
    aged = 0;
    write_expect(INT_ENABLE, 32'hffffffff, 1'b0);
    read_expect(INT_ENABLE, LANES > 1 ? 32'h3fff : 32'h1fff);
    write_expect(INT_STATUS, 32'h1fff, 1'b0);
    idle(4);
    read_expect(INT_STATUS, 0);
    if (irq) fail("irq with no status bit set");
    for (int n = 0; n < 200; n++) begin
      cfg.adm_event = '0;
      cfg.adm_event[0][EV_LOSSLESS] = $urandom_range(3) == 0;
      cfg.adm_event[0][EV_ECN_MARK] = $urandom_range(1);
      cfg.adm_event[0][EV_ECN_DROP] = $urandom_range(2) == 0;
      cfg.age_event[0] = $urandom_range(1);
      lossless += cfg.adm_event[0][EV_LOSSLESS];
      marks += cfg.adm_event[0][EV_ECN_MARK];
      ecn_drops += cfg.adm_event[0][EV_ECN_DROP];
      aged += cfg.age_event[0];
      @(negedge clk);
    end
    cfg.adm_event = '0;
    cfg.age_event = '0;
    idle(3);
    read_expect(COUNTER_BASE + 4 * 12, lossless);
    read_expect(COUNTER_BASE + 4 * 13, marks);
    read_expect(COUNTER_BASE + 4 * 14, ecn_drops);
    read_expect(COUNTER_BASE + 4 * 15, aged);
    read_expect(COUNTER_BASE + 4 * 9, 0);
    read_expect(COUNTER_BASE + 4 * 10, 0);
    // CNT_WD_DROP counts nothing until admission reports the event
    read_expect(COUNTER_BASE + 4 * 16, 0);
    read_expect(COUNTER_BASE + 4 * 17, 0, LANES == 1);
    if (LANES > 1) read_expect(COUNTER_BASE + 4 * 18, 0, 1'b1);
    if (lossless == 0) fail("no lossless drop driven");
    read_expect(INT_STATUS, 32'h800);
    if (!irq) fail("irq low with LOSSLESS_DROP set and enabled");
    apb(1'b1, INT_STATUS, 32'h7ff, 4'hf, rdata, error);
    read_expect(INT_STATUS, 32'h800);
    apb(1'b1, INT_STATUS, 32'hfffff800, 4'hf, rdata, error);
    read_expect(INT_STATUS, 0);
    idle(2);
    if (irq) fail("irq high after LOSSLESS_DROP was cleared");
    // STORM follows the watchdog's entry pulse, seen two cycles later
    wd.storm_event = 1'b1;
    @(negedge clk);
    wd.storm_event = 1'b0;
    idle(1);
    read_expect(INT_STATUS, 32'h1000);
    idle(1);
    if (!irq) fail("irq low with STORM set and enabled");
    apb(1'b1, INT_STATUS, 32'h1000, 4'hf, rdata, error);
    read_expect(INT_STATUS, 0);
    write_expect(INT_ENABLE, 0, 1'b0);
  endtask

  // Group ids and shared cells as admission gives them, registered from the statistics
  // select in the first access cycle
  ids_t        group_ids        [NUM_GROUPS];
  ids_t        group_id_headroom[NUM_GROUPS];
  occ_t        group_shared     [NUM_GROUPS];
  int unsigned mark_clears;

  always @(posedge clk) begin
    cfg.stat_g_ids <= group_ids[cfg.stat_group];
    cfg.stat_g_id_headroom <= group_id_headroom[cfg.stat_group];
    cfg.stat_g_shared <= group_shared[cfg.stat_group];
    if (cfg.stat_g_mark_clear || cfg.stat_q_mark_clear) mark_clears++;
  end

  function automatic int unsigned ids_word(input int unsigned g);
    return 32'(group_ids[g]) | (32'(group_id_headroom[g]) << HEADROOM_SHIFT);
  endfunction

  task automatic test_group_ids();
    int unsigned group;
    int unsigned other;
    mark_clears = 0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_ids[g] = ids_t'($urandom_range(IDS));
      group_id_headroom[g] = ids_t'($urandom_range(IDS));
      group_shared[g] = occ_t'($urandom_range(CELLS));
    end
    group_ids[0] = ids_t'(IDS);
    group_id_headroom[0] = ids_t'(IDS);
    group_ids[NUM_GROUPS-1] = '0;
    group_id_headroom[NUM_GROUPS-1] = '0;

    // Every group, then random groups mixed with group statistics, back to back
    for (int unsigned g = 0; g < NUM_GROUPS; g++) read_expect(G_MC_IDS_USED + 4 * g, ids_word(g));
    for (int n = 0; n < 200; n++) begin
      group = $urandom_range(NUM_GROUPS - 1);
      other = $urandom_range(NUM_GROUPS - 1);
      if ($urandom_range(2) == 0) read_expect(G_STAT + 16 * other + 4, 32'(group_shared[other]));
      read_expect(G_MC_IDS_USED + 4 * group, ids_word(group));
    end
    if (mark_clears != 0) fail("a group id read cleared a watermark");
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_ids[g] = '0;
      group_id_headroom[g] = '0;
      group_shared[g] = '0;
    end
  endtask

  // Per-queue counters
  localparam int unsigned NUM_KINDS = 11;
  localparam int unsigned K_ENQ_PKTS = 0;
  localparam int unsigned K_ENQ_BYTES = 1;
  localparam int unsigned K_MARK_PKTS = 2;
  localparam int unsigned K_MARK_BYTES = 3;
  localparam int unsigned K_DROP_BYTES = 4;
  localparam int unsigned K_DROP_THRESHOLD = 5;
  localparam int unsigned K_DROP_LOSSLESS = 6;
  localparam int unsigned K_DROP_STREAM = 7;
  localparam int unsigned K_DROP_PORT_DOWN = 8;
  localparam int unsigned K_DROP_AGED = 9;
  localparam int unsigned K_DROP_STORM = 10;
  localparam longint unsigned WRAP = 64'h0000_ffff_ffff_ffff;
  localparam int unsigned MAX_LEN = (1 << LEN_W) - 1;

  // Where one port of a decision goes
  typedef enum int unsigned {
    CAUSE_NONE,
    CAUSE_KEPT,
    CAUSE_THRESHOLD,
    CAUSE_LOSSLESS,
    CAUSE_STREAM,
    CAUSE_DOWN,
    CAUSE_STORM
  } cause_e;

  // Maintenance removals by class
  typedef enum int unsigned {
    REMOVED_FLUSH,
    REMOVED_AGED,
    REMOVED_PORT_DOWN,
    REMOVED_STORM
  } removal_e;

  longint unsigned                  counter_model         [NUM_QUEUES] [NUM_KINDS];
  longint unsigned                  held_model;
  int unsigned                      expected_read;
  logic            [NUM_QUEUES-1:0] storm_seen_1;
  logic            [NUM_QUEUES-1:0] storm_seen_2;
  logic            [ NUM_PORTS-1:0] up_seen_1;
  logic            [ NUM_PORTS-1:0] up_seen_2;
  logic            [ NUM_PORTS-1:0] up_seen_3;
  logic            [ NUM_PORTS-1:0] enable_model;
  int unsigned                      mode_model;
  bit                               traffic_on;
  int unsigned                      traffic_mode;
  int unsigned                      hot_queue;
  cause_e                           hot_cause;
  tier_e                            hot_tier;
  int unsigned                      counter_reads;
  int unsigned                      eight_queue_decisions;
  int unsigned                      removals              [         4];
  int unsigned                      pair_decisions;
  int unsigned                      pair_removals;
  bit                               down_pop_half         [    HALVES];
  bit                               storm_pop_half        [    HALVES];
  int unsigned                      drops_by_cause        [         7];
  bit                               queue_saw             [NUM_QUEUES] [        7];

  function automatic void count(input int unsigned q, input int unsigned kind,
                                input longint unsigned amount);
    counter_model[q][kind] = (counter_model[q][kind] + amount) & WRAP;
  endfunction

  // Ports inside a breakout mode: two, four or eight
  function automatic logic [NUM_PORTS-1:0] mode_ports(input int unsigned mode);
    return NUM_PORTS'((1 << (2 << mode)) - 1);
  endfunction

  function automatic int unsigned half_of(input int unsigned q);
    return int'(half_of_queue(queue_t'(q)));
  endfunction

  function automatic cause_e cause_of(input int unsigned lane, input int unsigned port);
    if (lane_if[lane].dec_kept[port]) return CAUSE_KEPT;
    if (lane_if[lane].dec_threshold[port]) return CAUSE_THRESHOLD;
    if (lane_if[lane].dec_lossless[port]) return CAUSE_LOSSLESS;
    if (lane_if[lane].dec_stream[port]) return CAUSE_STREAM;
    if (lane_if[lane].dec_down[port]) return CAUSE_DOWN;
    if (lane_if[lane].dec_storm[port]) return CAUSE_STORM;
    return CAUSE_NONE;
  endfunction

  // Events as the pins show them, counted at the edge that samples them, and the value a
  // counter read returns, taken at the edge that ends its setup phase. A maintenance pop is
  // classed by the port settings and storm bits of the cycle the scheduler sampled its drain
  // request, two cycles ahead of the pop, and the calendar's port state lags the settings by
  // one more cycle.
  always @(posedge clk) begin
    int unsigned q;
    int unsigned kind;
    cause_e cause;
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_QUEUES; i++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) counter_model[i][k] = 0;
      end
      held_model = 0;
      storm_seen_1 = '0;
      storm_seen_2 = '0;
      up_seen_1 = '0;
      up_seen_2 = '0;
      up_seen_3 = '0;
      enable_model = '0;
      mode_model = LANES > 1 ? 1 : 0;
      down_pop_half = '{default: 1'b0};
      storm_pop_half = '{default: 1'b0};
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (lane_if[l].dec_valid) begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            q = p * NUM_CLASSES + lane_if[l].dec_class;
            cause = cause_of(l, p);
            drops_by_cause[cause]++;
            queue_saw[q][cause] = 1'b1;
            case (cause)
              CAUSE_KEPT: begin
                count(q, K_ENQ_PKTS, 1);
                count(q, K_ENQ_BYTES, lane_if[l].dec_len);
                if (lane_if[l].dec_ce[p]) begin
                  count(q, K_MARK_PKTS, 1);
                  count(q, K_MARK_BYTES, lane_if[l].dec_len);
                end
              end
              CAUSE_THRESHOLD: count(q, K_DROP_THRESHOLD, 1);
              CAUSE_LOSSLESS: count(q, K_DROP_LOSSLESS, 1);
              CAUSE_STREAM: count(q, K_DROP_STREAM, 1);
              CAUSE_DOWN: count(q, K_DROP_PORT_DOWN, 1);
              CAUSE_STORM: count(q, K_DROP_STORM, 1);
              default: ;
            endcase
            if (cause != CAUSE_NONE && cause != CAUSE_KEPT) begin
              count(q, K_DROP_BYTES, lane_if[l].dec_len);
            end
          end
        end
        if (lane_if[l].fail_valid) begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (lane_if[l].fail_ports[p]) begin
              q = p * NUM_CLASSES + lane_if[l].fail_class;
              count(q, K_DROP_BYTES, lane_if[l].fail_len);
              count(q, K_DROP_STREAM, 1);
            end
          end
        end
      end
      if (LANES > 1 && lane_if[0].dec_valid && lane_if[LANES-1].dec_valid) pair_decisions++;
      if (HALVES > 1 && half_if[0].done_valid && half_if[HALVES-1].done_valid) pair_removals++;
      for (int unsigned h = 0; h < HALVES; h++) begin
        q = half_if[h].done_queue;
        if (half_if[h].done_valid && half_if[h].done_tier == TIER_AGE) begin
          count(q, K_DROP_BYTES, half_if[h].done_desc.len);
          count(q, K_DROP_AGED, 1);
          removals[REMOVED_AGED]++;
        end else if (half_if[h].done_valid && half_if[h].done_tier == TIER_MAINT
                     && down_pop_half[h]) begin
          count(q, K_DROP_BYTES, half_if[h].done_desc.len);
          count(q, K_DROP_PORT_DOWN, 1);
          removals[REMOVED_PORT_DOWN]++;
        end else if (half_if[h].done_valid && half_if[h].done_tier == TIER_MAINT
                     && storm_pop_half[h]) begin
          count(q, K_DROP_BYTES, half_if[h].done_desc.len);
          count(q, K_DROP_STORM, 1);
          removals[REMOVED_STORM]++;
        end else if (half_if[h].done_valid && half_if[h].done_tier == TIER_MAINT) begin
          removals[REMOVED_FLUSH]++;
        end
        down_pop_half[h] = half_if[h].pop_valid && half_if[h].pop_tier == TIER_MAINT
            && !up_seen_3[half_if[h].pop_queue/NUM_CLASSES];
        storm_pop_half[h] = half_if[h].pop_valid && half_if[h].pop_tier == TIER_MAINT
            && storm_seen_2[half_if[h].pop_queue];
      end
      up_seen_3 = up_seen_2;
      up_seen_2 = up_seen_1;
      up_seen_1 = enable_model & mode_ports(mode_model);
      storm_seen_2 = storm_seen_1;
      storm_seen_1 = wd.storm;

      // A write takes effect at the edge that ends its access cycle
      if (psel && penable && pready && pwrite && !pslverr) begin
        if (paddr == APB_ADDR_W'(MODE)) mode_model = pwdata & 3;
        if (paddr == APB_ADDR_W'(PORT_ENABLE)) enable_model = pwdata[NUM_PORTS-1:0];
      end

      if (psel && !penable && !pwrite && paddr >= Q_COUNTERS && paddr < Q_COUNTERS_END) begin
        q = (paddr - Q_COUNTERS) / Q_SLOT;
        kind = (paddr % Q_SLOT) >> 3;
        if (kind < NUM_KINDS && paddr[1:0] == 2'b00) begin
          if (!paddr[2]) begin
            expected_read = 32'(counter_model[q][kind]);
            held_model = counter_model[q][kind] >> 32;
          end else begin
            expected_read = 32'(held_model);
          end
        end
      end
    end
  end

  task automatic quiet_events();
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_if[l].dec_valid = 1'b0;
      lane_if[l].dec_class = '0;
      clear_masks(l);
      lane_if[l].dec_len = '0;
      lane_if[l].dec_ce = '0;
      lane_if[l].fail_valid = 1'b0;
      lane_if[l].fail_class = '0;
      lane_if[l].fail_ports = '0;
      lane_if[l].fail_len = '0;
    end
    for (int unsigned h = 0; h < HALVES; h++) begin
      half_if[h].pop_valid = 1'b0;
      half_if[h].pop_queue = '0;
      half_if[h].pop_tier = TIER_DWRR;
      half_if[h].done_valid = 1'b0;
      half_if[h].done_queue = '0;
      half_if[h].done_desc = '0;
      half_if[h].done_tier = TIER_DWRR;
      half_if[h].app_valid = '0;
      half_if[h].app_queue = '0;
      half_if[h].empty = '1;
    end
  endtask

  task automatic clear_masks(input int unsigned lane);
    lane_if[lane].dec_kept = '0;
    lane_if[lane].dec_threshold = '0;
    lane_if[lane].dec_lossless = '0;
    lane_if[lane].dec_stream = '0;
    lane_if[lane].dec_down = '0;
    lane_if[lane].dec_storm = '0;
  endtask

  // Puts one port of the decision under one cause, so the masks stay disjoint
  task automatic set_cause(input int unsigned lane, input int unsigned port, input cause_e cause);
    case (cause)
      CAUSE_KEPT: lane_if[lane].dec_kept[port] = 1'b1;
      CAUSE_THRESHOLD: lane_if[lane].dec_threshold[port] = 1'b1;
      CAUSE_LOSSLESS: lane_if[lane].dec_lossless[port] = 1'b1;
      CAUSE_STREAM: lane_if[lane].dec_stream[port] = 1'b1;
      CAUSE_DOWN: lane_if[lane].dec_down[port] = 1'b1;
      CAUSE_STORM: lane_if[lane].dec_storm[port] = 1'b1;
      default: ;
    endcase
  endtask

  function automatic cause_e random_drop();
    return cause_e'($urandom_range(CAUSE_STORM, CAUSE_THRESHOLD));
  endfunction

  function automatic logic [LEN_W-1:0] random_len();
    case ($urandom_range(
        3
    ))
      0: return LEN_W'(MAX_LEN);
      1: return LEN_W'($urandom_range(MAX_LEN, 1));
      default: return LEN_W'($urandom_range(256, 1));
    endcase
  endfunction

  // Pop of queue q by its own half
  task automatic pop(input int unsigned q, input tier_e tier);
    half_if[half_of(q)].pop_valid = 1'b1;
    half_if[half_of(q)].pop_queue = queue_t'(q);
    half_if[half_of(q)].pop_tier  = tier;
  endtask

  // One lane's decision and failure report in the random mode
  task automatic random_decision(input int unsigned lane);
    lane_if[lane].dec_valid = $urandom_range(1);
    lane_if[lane].dec_class = CLASS_W'($urandom);
    if ($urandom_range(3) == 0) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) set_cause(lane, p, cause_e'($urandom_range(6)));
    end else begin
      set_cause(lane, $urandom_range(NUM_PORTS - 1), cause_e'($urandom_range(6, 1)));
    end
    lane_if[lane].dec_len = random_len();
    lane_if[lane].dec_ce = NUM_PORTS'($urandom);
    lane_if[lane].fail_valid = $urandom_range(3) == 0;
    lane_if[lane].fail_class = CLASS_W'($urandom);
    lane_if[lane].fail_ports = 8'(1 << $urandom_range(7));
    lane_if[lane].fail_len = random_len();
  endtask

  // A decision to eight queues at once, and a failure on eight queues now and then
  task automatic eight_queue_decision(input int unsigned lane);
    lane_if[lane].dec_valid = 1'b1;
    lane_if[lane].dec_class = CLASS_W'($urandom);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      set_cause(lane, p, $urandom_range(1) ? CAUSE_KEPT : random_drop());
    end
    lane_if[lane].dec_len = random_len();
    lane_if[lane].dec_ce = NUM_PORTS'($urandom);
    lane_if[lane].fail_valid = $urandom_range(1);
    lane_if[lane].fail_class = CLASS_W'($urandom);
    lane_if[lane].fail_ports = '1;
    lane_if[lane].fail_len = random_len();
  endtask

  // Every event of one lane on the hot queue with the longest length
  task automatic hot_decision(input int unsigned lane);
    lane_if[lane].dec_valid = 1'b1;
    lane_if[lane].dec_class = CLASS_W'(hot_queue % NUM_CLASSES);
    set_cause(lane, hot_queue / NUM_CLASSES, hot_cause);
    lane_if[lane].dec_len = LEN_W'(MAX_LEN);
    lane_if[lane].dec_ce = '1;
    lane_if[lane].fail_valid = 1'b1;
    lane_if[lane].fail_class = CLASS_W'(hot_queue % NUM_CLASSES);
    lane_if[lane].fail_ports = '0;
    lane_if[lane].fail_ports[hot_queue/NUM_CLASSES] = 1'b1;
    lane_if[lane].fail_len = LEN_W'(MAX_LEN);
  endtask

  // Event pins, driven on every falling edge while traffic is on. Mode 0 is random, mode 1
  // puts every event on one queue with the longest length, mode 2 sends decisions to eight
  // queues at once, and mode 3 only pops one queue by maintenance with the storm bits kept.
  // Every lane decides in every mode, and each half pops only its own queues.
  task automatic drive_events();
    tier_e tiers[4];
    int unsigned q;
    tiers = '{TIER_MAINT, TIER_AGE, TIER_DWRR, TIER_STRICT};
    forever begin
      @(negedge clk);
      // A pop comes back exactly one cycle later
      for (int unsigned h = 0; h < HALVES; h++) begin
        half_if[h].done_valid = half_if[h].pop_valid;
        half_if[h].done_queue = half_if[h].pop_queue;
        half_if[h].done_tier = half_if[h].pop_tier;
        half_if[h].done_desc = '0;
        half_if[h].done_desc.len = random_len();
      end
      if (!traffic_on) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          lane_if[l].dec_valid  = 1'b0;
          lane_if[l].fail_valid = 1'b0;
        end
        for (int unsigned h = 0; h < HALVES; h++) half_if[h].pop_valid = 1'b0;
        continue;
      end
      if ((traffic_mode == 0 || traffic_mode == 2) && $urandom_range(63) == 0) begin
        wd.storm[$urandom_range(NUM_QUEUES-1)] ^= 1'b1;
      end
      for (int unsigned l = 0; l < LANES; l++) clear_masks(l);
      for (int unsigned h = 0; h < HALVES; h++) half_if[h].pop_valid = 1'b0;
      case (traffic_mode)
        1: begin
          for (int unsigned l = 0; l < LANES; l++) hot_decision(l);
          pop(hot_queue, hot_tier);
          half_if[half_of(hot_queue)].done_desc.len = LEN_W'(MAX_LEN);
        end
        2: begin
          eight_queue_decision(0);
          eight_queue_decisions++;
          for (int unsigned l = 1; l < LANES; l++) begin
            eight_queue_decision(l);
            eight_queue_decisions++;
          end
        end
        3: begin
          for (int unsigned l = 0; l < LANES; l++) begin
            lane_if[l].dec_valid  = 1'b0;
            lane_if[l].fail_valid = 1'b0;
          end
          pop(hot_queue, TIER_MAINT);
        end
        default: begin
          random_decision(0);
          if ($urandom_range(1)) begin
            q = int'(queue_t'($urandom));
            pop(q, tiers[$urandom_range(3)]);
          end else begin
            void'($urandom);
            void'($urandom_range(3));
          end

          // The other lanes, and a pop in a half that has none yet
          for (int unsigned l = 1; l < LANES; l++) random_decision(l);
          for (int unsigned h = 0; HALVES > 1 && h < HALVES; h++) begin
            if (!half_if[h].pop_valid && $urandom_range(1)) begin
              q = int'(queue_t'($urandom));
              q[CLASS_W] = h[0];
              pop(q, tiers[$urandom_range(3)]);
            end
          end
        end
      endcase
    end
  endtask

  function automatic int unsigned counter_address(input int unsigned q, input int unsigned kind);
    return Q_COUNTERS + Q_SLOT * q + 8 * kind;
  endfunction

  // Low word, then high word, each against the model's value at its setup edge
  task automatic read_counter(input int unsigned q, input int unsigned kind);
    int unsigned rdata;
    bit error;
    apb(1'b0, counter_address(q, kind), 0, 4'h0, rdata, error);
    if (error || rdata != expected_read) begin
      fail($sformatf(
           "queue %0d counter %0d low: 0x%08x pslverr %0d, expected 0x%08x",
           q,
           kind,
           rdata,
           error,
           expected_read
           ));
    end
    // Any high word returns the half latched by the last low-word read
    apb(1'b0, counter_address($urandom_range(NUM_QUEUES - 1), $urandom_range(NUM_KINDS - 1)) + 4, 0,
        4'h0, rdata, error);
    if (error || rdata != expected_read) begin
      fail($sformatf(
           "queue %0d counter %0d high: 0x%08x pslverr %0d, expected 0x%08x",
           q,
           kind,
           rdata,
           error,
           expected_read
           ));
    end
    counter_reads++;
  endtask

  task automatic read_all_counters();
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) read_counter(q, k);
    end
  endtask

  // Port settings written while traffic runs, every port drained so every value is accepted
  task automatic write_ports(input int unsigned mode, input int unsigned enable);
    write_expect(MODE, mode, 1'b0);
    write_expect(PORT_ENABLE, enable, 1'b0);
  endtask

  // Breakout codes a build takes: 0 to 2 with one lane, 1 (4x100G) and 2 (8x50G) with two
  function automatic bit mode_accepted(input int unsigned mode);
    return LANES > 1 ? mode == 1 || mode == 2 : mode <= 2;
  endfunction

  task automatic random_port_write();
    int unsigned mode;
    if ($urandom_range(1)) begin
      mode = $urandom_range(2);
      write_expect(MODE, mode, !mode_accepted(mode));
    end else begin
      write_expect(PORT_ENABLE, $urandom_range(255), 1'b0);
    end
  endtask

  // Loads a queue's two counter rows straight into the RAM macros, between two folds of its
  // queue and with no read in flight
  task automatic preset_row(input int unsigned q, input longint unsigned values[NUM_KINDS]);
    logic [5*64-1:0] rows[2];
    rows = '{default: '0};
    for (int unsigned k = 0; k < NUM_KINDS; k++) rows[k/6][(k%6)*48+:48] = values[k][47:0];
    while (u_dut.u_counters.pass_row != 7'(2 * (q + 8))) @(negedge clk);
    for (int unsigned half = 0; half < 2; half++) begin
      u_dut.u_counters.u_ram.g_macros.g_rows[0].g_cols[0].u_macro.mem[2*q+half] = rows[half][0+:64];
      u_dut.u_counters.u_ram.g_macros.g_rows[0].g_cols[1].u_macro.mem[2*q+half] = rows[half][64+:64];
      u_dut.u_counters.u_ram.g_macros.g_rows[0].g_cols[2].u_macro.mem[2*q+half] = rows[half][128+:64];
      u_dut.u_counters.u_ram.g_macros.g_rows[0].g_cols[3].u_macro.mem[2*q+half] = rows[half][192+:64];
      u_dut.u_counters.u_ram.g_macros.g_rows[0].g_cols[4].u_macro.mem[2*q+half] = rows[half][256+:64];
    end
    // The bound checker keeps its own counters, and takes the preset too
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      counter_model[q][k] = values[k] & WRAP;
      u_dut.u_counters.u_counters_check.total[q][k] = values[k] & WRAP;
    end
  endtask

  // One queue under one cause and one removal tier at full rate, read as often as the bus
  // allows so the pass is held. The port and storm state make the maintenance pops flushes,
  // port-down or storm removals.
  task automatic hot_burst(input cause_e cause, input tier_e tier, input bit port_up,
                           input bit in_storm, input int unsigned reads);
    int unsigned port;
    hot_queue = $urandom_range(NUM_QUEUES - 1);
    port = hot_queue / NUM_CLASSES;
    write_ports(2, port_up ? 8'hff : ~(8'(1) << port));
    wd.storm = '0;
    wd.storm[hot_queue] = in_storm;
    idle(4);
    hot_cause = cause;
    hot_tier = tier;
    traffic_mode = 1;
    traffic_on = 1'b1;
    repeat (reads) read_counter($urandom_range(NUM_QUEUES - 1), $urandom_range(NUM_KINDS - 1));
    repeat (reads / 4) read_counter(hot_queue, $urandom_range(NUM_KINDS - 1));
    traffic_on = 1'b0;
    idle(4);
    for (int unsigned k = 0; k < NUM_KINDS; k++) read_counter(hot_queue, k);
    wd.storm = '0;
  endtask

  task automatic test_counters();
    longint unsigned values[NUM_KINDS];
    counter_reads = 0;
    eight_queue_decisions = 0;
    removals = '{default: 0};
    pair_decisions = 0;
    pair_removals = 0;
    drops_by_cause = '{default: 0};
    queue_saw = '{default: 1'b0};
    traffic_on = 1'b0;
    traffic_mode = 0;
    hot_queue = 0;
    hot_cause = CAUSE_KEPT;
    hot_tier = TIER_AGE;

    // Zero after reset, then counted from the pins
    read_counter(0, 0);
    read_counter(31, NUM_KINDS - 1);
    read_counter(32, 0);
    read_counter(63, NUM_KINDS - 1);
    fork
      drive_events();
    join_none

    // Random events with reads racing them, and port settings changed under the pops
    traffic_on = 1'b1;
    for (int n = 0; n < 800; n++) begin
      if ($urandom_range(7) == 0) random_port_write();
      else read_counter($urandom_range(NUM_QUEUES - 1), $urandom_range(NUM_KINDS - 1));
    end
    traffic_on = 1'b0;
    idle(4);
    read_all_counters();

    // Decisions to eight queues every cycle
    traffic_mode = 2;
    traffic_on   = 1'b1;
    repeat (300) read_counter($urandom_range(NUM_QUEUES - 1), $urandom_range(NUM_KINDS - 1));
    traffic_on = 1'b0;
    idle(4);
    read_all_counters();

    // Every cause and every removal class at full rate on one queue
    hot_burst(CAUSE_KEPT, TIER_AGE, 1'b1, 1'b0, 200);
    hot_burst(CAUSE_STREAM, TIER_MAINT, 1'b1, 1'b0, 200);
    hot_burst(CAUSE_DOWN, TIER_MAINT, 1'b0, 1'b1, 200);
    hot_burst(CAUSE_STORM, TIER_MAINT, 1'b1, 1'b1, 200);
    hot_burst(CAUSE_THRESHOLD, TIER_AGE, 1'b0, 1'b0, 100);
    hot_burst(CAUSE_LOSSLESS, TIER_MAINT, 1'b1, 1'b0, 100);

    // Carry into the high word and the wrap at 2^48, from preset rows
    for (int unsigned n = 0; n < 6; n++) begin
      traffic_mode = 0;
      hot_queue = $urandom_range(NUM_QUEUES - 1);
      for (int unsigned k = 0; k < NUM_KINDS; k++) begin
        values[k] = (n % 2 == 0) ? WRAP - $urandom_range(20000) :
            64'h0000_0000_ffff_ffff - $urandom_range(20000) + (longint'($urandom_range(3)) << 32);
      end
      preset_row(hot_queue, values);
      for (int unsigned k = 0; k < NUM_KINDS; k++) read_counter(hot_queue, k);
      hot_cause = cause_e'($urandom_range(6, 1));
      hot_tier = $urandom_range(1) ? TIER_AGE : TIER_MAINT;
      wd.storm[hot_queue] = $urandom_range(1);
      traffic_mode = 1;
      traffic_on = 1'b1;
      idle(40);
      repeat (10) read_counter(hot_queue, $urandom_range(NUM_KINDS - 1));
      traffic_on = 1'b0;
      idle(4);
      for (int unsigned k = 0; k < NUM_KINDS; k++) read_counter(hot_queue, k);
    end
    traffic_mode = 0;
    wd.storm = '0;
    read_all_counters();

    $display(
        "%0d counter reads, %0d eight-queue decisions, removals %0d flushed %0d aged %0d down %0d storm",
        counter_reads, eight_queue_decisions, removals[REMOVED_FLUSH], removals[REMOVED_AGED],
        removals[REMOVED_PORT_DOWN], removals[REMOVED_STORM]);
    if (eight_queue_decisions < 100) fail("counter traffic missed eight-queue decisions");
    if (LANES > 1) begin
      $display("%0d cycles with decisions on both lanes, %0d with removals in both halves",
               pair_decisions, pair_removals);
      if (pair_decisions < 1000 || pair_removals < 200) fail("counter traffic missed lane pairs");
    end
    foreach (removals[r]) begin
      if (removals[r] < 50) fail($sformatf("counter traffic missed removal class %0d", r));
    end
    for (int c = CAUSE_KEPT; c <= CAUSE_STORM; c++) begin
      if (drops_by_cause[c] < 50) fail($sformatf("counter traffic missed cause %0d", c));
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (!queue_saw[q][c])
          fail($sformatf("counter traffic missed cause %0d on queue %0d", c, q));
      end
    end
  endtask

  // Maintenance pops from the first cycle after reset count as port down, because reset
  // leaves every port disabled
  task automatic test_reset_pops();
    hot_queue = $urandom_range(NUM_QUEUES - 1);
    write_ports(2, 8'hff);
    wd.storm = '0;
    wd.storm[hot_queue] = 1'b1;
    traffic_mode = 3;
    traffic_on = 1'b1;
    idle(8);
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    idle(8);
    traffic_on   = 1'b0;
    traffic_mode = 0;
    idle(4);
    read_expect(INT_STATUS, 0);
    for (int unsigned k = 0; k < NUM_KINDS; k++) read_counter(hot_queue, k);
    if (counter_model[hot_queue][K_DROP_PORT_DOWN] == 0) fail("no pop counted after reset");
    wd.storm = '0;
  endtask

  // Mode codes of the build, from reset, with every port drained and then with one not
  task automatic test_modes();
    int unsigned current;
    current = LANES > 1 ? 1 : 0;
    read_expect(MODE, current);
    if (cfg.mode != breakout_e'(current)) fail("MODE output differs from its reset value");
    for (int unsigned m = 0; m < 5; m++) begin
      write_expect(MODE, m, !mode_accepted(m));
      if (mode_accepted(m)) current = m;
      read_expect(MODE, current);
      if (cfg.mode != breakout_e'(current)) fail($sformatf("MODE output after writing %0d", m));
    end
    for (int unsigned m = 0; m < 4; m++) write_expect(MODE, m | 32'h4, 1'b1);
    write_expect(MODE, 1, 1'b0);
    cfg.drained = 8'hf7;
    write_expect(MODE, 2, 1'b1);
    write_expect(MODE, 1, 1'b0);
    cfg.drained = '1;
    write_expect(MODE, 2, 1'b0);
    read_expect(MODE, 2);
  endtask

  // Two-lane build: events of both lanes and of both halves' aging in one cycle, and the
  // wrong-lane drop with its counter, status bit and interrupt
  localparam int unsigned CNT_ADMIT = 0;
  localparam int unsigned CNT_NO_SOP = 1;
  localparam int unsigned CNT_AGED = 15;
  localparam int unsigned CNT_WRONG_LANE = 17;
  localparam int unsigned INT_WRONG_LANE = 32'h2000;
  localparam int unsigned INT_NO_SOP = 32'h0002;

  task automatic read_word(input int unsigned addr, output int unsigned value);
    bit error;
    apb(1'b0, addr, 0, 4'h0, value, error);
    if (error) fail($sformatf("read of 0x%04x refused", addr));
  endtask

  task automatic test_lane_events();
    int unsigned wrong;
    int unsigned admits;
    int unsigned no_sops;
    int unsigned aged;
    int unsigned both;
    int unsigned base[4];
    read_word(COUNTER_BASE + 4 * CNT_WRONG_LANE, base[0]);
    read_word(COUNTER_BASE + 4 * CNT_ADMIT, base[1]);
    read_word(COUNTER_BASE + 4 * CNT_NO_SOP, base[2]);
    read_word(COUNTER_BASE + 4 * CNT_AGED, base[3]);
    write_expect(INT_ENABLE, 32'hffffffff, 1'b0);
    read_expect(INT_ENABLE, 32'h3fff);
    write_expect(INT_STATUS, 32'h3fff, 1'b0);
    idle(4);
    read_expect(INT_STATUS, 0);
    wrong = 0;
    admits = 0;
    no_sops = 0;
    aged = 0;
    both = 0;
    for (int n = 0; n < 300; n++) begin
      cfg.adm_event = '0;
      cfg.age_event = '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        cfg.adm_event[l][EV_WRONG_LANE] = $urandom_range(1);
        cfg.adm_event[l][EV_ADMIT] = !cfg.adm_event[l][EV_WRONG_LANE] && $urandom_range(1);
        wrong += cfg.adm_event[l][EV_WRONG_LANE];
        admits += cfg.adm_event[l][EV_ADMIT];
      end
      for (int unsigned h = 0; h < HALVES; h++) begin
        cfg.age_event[h] = $urandom_range(1);
        aged += cfg.age_event[h];
      end
      if (cfg.adm_event[0][EV_WRONG_LANE] && cfg.adm_event[LANES-1][EV_WRONG_LANE]) both++;
      @(negedge clk);
    end
    cfg.adm_event = '0;
    cfg.age_event = '0;
    idle(3);
    read_expect(COUNTER_BASE + 4 * CNT_WRONG_LANE, base[0] + wrong);
    read_expect(COUNTER_BASE + 4 * CNT_ADMIT, base[1] + admits);
    read_expect(COUNTER_BASE + 4 * CNT_AGED, base[3] + aged);
    read_expect(INT_STATUS, INT_WRONG_LANE);
    if (!irq) fail("irq low with WRONG_LANE set and enabled");
    if (both < 30) fail("too few cycles with a wrong-lane drop on both lanes");
    write_expect(INT_STATUS, INT_WRONG_LANE, 1'b0);
    read_expect(INT_STATUS, 0);

    // Each lane alone sets its status bits, and a stream error on lane 1 counts like lane 0's
    for (int unsigned l = 0; l < LANES; l++) begin
      cfg.adm_event[l][EV_WRONG_LANE] = 1'b1;
      cfg.adm_event[l][EV_NO_SOP] = 1'b1;
      @(negedge clk);
      cfg.adm_event = '0;
      no_sops++;
      idle(2);
      read_expect(INT_STATUS, INT_WRONG_LANE | INT_NO_SOP);
      write_expect(INT_STATUS, INT_WRONG_LANE | INT_NO_SOP, 1'b0);
      read_expect(INT_STATUS, 0);
    end
    read_expect(COUNTER_BASE + 4 * CNT_WRONG_LANE, base[0] + wrong + LANES);
    read_expect(COUNTER_BASE + 4 * CNT_NO_SOP, base[2] + no_sops);
    write_expect(INT_ENABLE, 0, 1'b0);
    idle(2);
    if (irq) fail("irq high with every bit disabled");
    $display("lane events: %0d wrong-lane drops, %0d cycles with two", wrong, both);
  endtask

  // Watchdog drops of every lane reach CNT_WD_DROP, which has no status bit
  localparam int unsigned CNT_WD_DROP = 16;

  task automatic test_wd_drops();
    int unsigned drops;
    int unsigned base;
    read_word(COUNTER_BASE + 4 * CNT_WD_DROP, base);
    drops = 0;
    for (int n = 0; n < 200; n++) begin
      cfg.adm_event = '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        cfg.adm_event[l][EV_WD_DROP] = $urandom_range(2) == 0;
        drops += cfg.adm_event[l][EV_WD_DROP];
      end
      @(negedge clk);
    end
    cfg.adm_event = '0;
    idle(3);
    if (drops == 0) fail("no watchdog drop driven");
    read_expect(COUNTER_BASE + 4 * CNT_WD_DROP, base + drops);
    read_expect(INT_STATUS, 0);
  endtask

  initial begin
    lane_if[0] = qevent[0];
    lane_if[LANES-1] = qevent[LANES-1];
    half_if[0] = queue[0];
    half_if[HALVES-1] = queue[HALVES-1];
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    checks = 0;
    quiet_inputs();
    build_table();
    group_ids = '{default: '0};
    group_id_headroom = '{default: '0};
    group_shared = '{default: '0};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_ranges();
    test_lossless();
    test_unmapped();
    test_statuses();
    test_group_ids();
    test_fill_and_commit();
    test_ranges();
    commit(1);
    test_events();
    check_live();
    test_counters();

    // Reset returns shadow and live sets to their reset values
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    @(negedge clk);
    test_reset_values();
    test_reset_pops();
    test_modes();
    test_wd_drops();
    if (LANES > 1) test_lane_events();

    $display("PASS tb_csr, %0d transfers, NUM_CELLS %0d", checks, NUM_CELLS);
    $finish;
  end

endmodule
