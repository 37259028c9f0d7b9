// Shadowed scheduler tier, shaper and aging settings with their live copies. The pages are
// decoded, and the read word and the write check are given, in the setup phase. Accepted
// writes land in the shadow copy at the end of the access cycle, and a commit copies every
// shadow to the live set of the scheduler and aging.
module ltm_csr_sched_set
  import ltm_pkg::*;
#(
    parameter int unsigned WDATA_W = 24
) (
    input logic clk,
    input logic rst_n,

    // Setup phase
    input  logic                  setup,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic                  hit,
    output logic                  write_ok,
    output logic [APB_DATA_W-1:0] read_data,

    // End of the access cycle
    input logic               apply,
    input logic [WDATA_W-1:0] wdata,
    input logic               commit,

    // Live settings
    ltm_sched_cfg_if.csr sched_cfg
);

  localparam logic [BURST_W-1:0] BURST_RESET = BURST_W'(18432);
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = PERIOD_W'(65536);
  localparam logic [AGE_TICK_W-1:0] AGE_TICK_RESET = AGE_TICK_W'(384);

  // Pages, paddr[15:8]
  localparam logic [7:0] PAGE_P_SHAPE = 8'h03;
  localparam logic [7:0] PAGE_TIER = 8'h05;
  localparam logic [7:0] PAGE_GUAR_BYTES = 8'h06;
  localparam logic [7:0] PAGE_AGE = 8'h07;

  // Queue shaper window 0x0800 to 0x09FF, paddr[15:9]
  localparam logic [6:0] WINDOW_Q_SHAPE = 7'b0000100;

  // Blocks of eight words, paddr[7:5]
  localparam logic [2:0] BLOCK_STRICT = 3'd0;
  localparam logic [2:0] BLOCK_PERIOD = 3'd1;
  localparam logic [2:0] BLOCK_AGE_LIMIT = 3'd1;
  localparam logic [5:0] WORD_AGE_TICK = 6'h00;

  typedef enum logic [3:0] {
    FIELD_NONE,
    FIELD_P_RATE,
    FIELD_P_BURST,
    FIELD_STRICT,
    FIELD_PERIOD,
    FIELD_GUAR_BYTES,
    FIELD_AGE_TICK,
    FIELD_AGE_LIMIT,
    FIELD_Q_RATE,
    FIELD_Q_BURST
  } field_e;

  // Address decode, a shaper takes eight bytes with its bucket size at +4, and port and
  // class settings come in blocks of eight words
  field_e               field;
  logic                 is_shaper;
  logic   [QUEUE_W-1:0] word;
  logic   [QUEUE_W-1:0] shaper;
  logic   [        2:0] entry;
  port_t                port_shaper;

  assign word = paddr[7:2];
  assign shaper = paddr[8:3];
  assign entry = paddr[4:2];
  assign port_shaper = paddr[PORT_W+2:3];
  assign is_shaper = paddr[15:9] == WINDOW_Q_SHAPE || paddr[15:8] == PAGE_P_SHAPE;

  always_comb begin
    field = FIELD_NONE;
    if (paddr[1:0] == 2'b00) begin
      if (paddr[15:9] == WINDOW_Q_SHAPE) begin
        field = paddr[2] ? FIELD_Q_BURST : FIELD_Q_RATE;
      end else begin
        case (paddr[15:8])
          PAGE_P_SHAPE: begin
            if (paddr[7:6] == 2'b00) field = paddr[2] ? FIELD_P_BURST : FIELD_P_RATE;
          end
          PAGE_TIER: begin
            if (paddr[7:5] == BLOCK_STRICT) field = FIELD_STRICT;
            else if (paddr[7:5] == BLOCK_PERIOD) field = FIELD_PERIOD;
          end
          PAGE_GUAR_BYTES: field = FIELD_GUAR_BYTES;
          PAGE_AGE: begin
            if (word == WORD_AGE_TICK) field = FIELD_AGE_TICK;
            else if (paddr[7:5] == BLOCK_AGE_LIMIT) field = FIELD_AGE_LIMIT;
          end
          default: field = FIELD_NONE;
        endcase
      end
    end
  end

  assign hit = field != FIELD_NONE;

  // Write checks on the setup-phase data
  logic in_rate;
  logic in_burst;
  logic in_period;
  logic in_guar;
  logic in_tick;
  logic in_limit;

  assign in_rate = pwdata[APB_DATA_W-1:RATE_W] == '0;
  assign in_burst = pwdata[APB_DATA_W-1:BURST_W] == '0 && pwdata != '0;
  assign in_period = pwdata[APB_DATA_W-1:PERIOD_W] == '0 && pwdata != '0;
  assign in_guar = pwdata[APB_DATA_W-1:GUAR_W] == '0;
  assign in_tick = pwdata[APB_DATA_W-1:AGE_TICK_W] == '0
      && pwdata[AGE_TICK_W-1:0] >= AGE_TICK_W'(MIN_AGE_TICK);
  assign in_limit = pwdata[APB_DATA_W-1:AGE_LIMIT_W] == '0;

  always_comb begin
    case (field)
      FIELD_P_RATE, FIELD_Q_RATE: write_ok = in_rate;
      FIELD_P_BURST, FIELD_Q_BURST: write_ok = in_burst;
      FIELD_STRICT: write_ok = 1'b1;
      FIELD_PERIOD: write_ok = in_period;
      FIELD_GUAR_BYTES: write_ok = in_guar;
      FIELD_AGE_TICK: write_ok = in_tick;
      FIELD_AGE_LIMIT: write_ok = in_limit;
      FIELD_NONE: write_ok = 1'b0;
      default: write_ok = 1'b0;
    endcase
  end

  // Write target, held from setup to the end of the access cycle
  field_e               field_q;
  logic   [QUEUE_W-1:0] index_q;

  always_ff @(posedge clk) begin
    if (setup) begin
      field_q <= field;
      index_q <= is_shaper ? shaper : word;
    end
  end

  function automatic logic writes(input logic valid, input field_e held, input field_e target);
    return valid && held == target;
  endfunction

  // Settings
  rate_t                    p_rate_read;
  burst_t                   p_burst_read;
  logic   [NUM_CLASSES-1:0] strict_read;
  logic   [   PERIOD_W-1:0] period_read;
  logic   [     GUAR_W-1:0] guar_bytes_read;
  logic   [ AGE_TICK_W-1:0] age_tick_read;
  logic   [AGE_LIMIT_W-1:0] age_limit_read;
  rate_t                    q_rate_read;
  burst_t                   q_burst_read;

  logic   [ AGE_TICK_W-1:0] age_tick_live   [1];

  ltm_csr_setting #(
      .WIDTH(RATE_W),
      .COUNT(NUM_PORTS),
      .RESET('0)
  ) u_p_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_P_RATE)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[RATE_W-1:0]),
      .commit     (commit),
      .read_index (port_shaper),
      .read_data  (p_rate_read),
      .live       (sched_cfg.p_rate)
  );

  ltm_csr_setting #(
      .WIDTH(BURST_W),
      .COUNT(NUM_PORTS),
      .RESET(BURST_RESET)
  ) u_p_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_P_BURST)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[BURST_W-1:0]),
      .commit     (commit),
      .read_index (port_shaper),
      .read_data  (p_burst_read),
      .live       (sched_cfg.p_burst)
  );

  ltm_csr_setting #(
      .WIDTH(NUM_CLASSES),
      .COUNT(NUM_PORTS),
      .RESET('0)
  ) u_strict (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_STRICT)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[NUM_CLASSES-1:0]),
      .commit     (commit),
      .read_index (entry),
      .read_data  (strict_read),
      .live       (sched_cfg.strict)
  );

  ltm_csr_setting #(
      .WIDTH(PERIOD_W),
      .COUNT(NUM_PORTS),
      .RESET(PERIOD_RESET)
  ) u_period (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_PERIOD)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[PERIOD_W-1:0]),
      .commit     (commit),
      .read_index (entry),
      .read_data  (period_read),
      .live       (sched_cfg.guar_period)
  );

  ltm_csr_setting #(
      .WIDTH(GUAR_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_guar_bytes (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_GUAR_BYTES)),
      .write_index(index_q),
      .write_data (wdata[GUAR_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (guar_bytes_read),
      .live       (sched_cfg.guar_bytes)
  );

  ltm_csr_setting #(
      .WIDTH(AGE_TICK_W),
      .COUNT(1),
      .RESET(AGE_TICK_RESET)
  ) u_age_tick (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_AGE_TICK)),
      .write_index(1'b0),
      .write_data (wdata[AGE_TICK_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (age_tick_read),
      .live       (age_tick_live)
  );

  ltm_csr_setting #(
      .WIDTH(AGE_LIMIT_W),
      .COUNT(NUM_CLASSES),
      .RESET('0)
  ) u_age_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_AGE_LIMIT)),
      .write_index(index_q[CLASS_W-1:0]),
      .write_data (wdata[AGE_LIMIT_W-1:0]),
      .commit     (commit),
      .read_index (entry),
      .read_data  (age_limit_read),
      .live       (sched_cfg.age_limit)
  );

  ltm_csr_setting #(
      .WIDTH(RATE_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_q_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_Q_RATE)),
      .write_index(index_q),
      .write_data (wdata[RATE_W-1:0]),
      .commit     (commit),
      .read_index (shaper),
      .read_data  (q_rate_read),
      .live       (sched_cfg.q_rate)
  );

  ltm_csr_setting #(
      .WIDTH(BURST_W),
      .COUNT(NUM_QUEUES),
      .RESET(BURST_RESET)
  ) u_q_burst (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_Q_BURST)),
      .write_index(index_q),
      .write_data (wdata[BURST_W-1:0]),
      .commit     (commit),
      .read_index (shaper),
      .read_data  (q_burst_read),
      .live       (sched_cfg.q_burst)
  );

  // Read word, zero for anything not ours

  always_comb begin
    case (field)
      FIELD_P_RATE: read_data = APB_DATA_W'(p_rate_read);
      FIELD_P_BURST: read_data = APB_DATA_W'(p_burst_read);
      FIELD_STRICT: read_data = APB_DATA_W'(strict_read);
      FIELD_PERIOD: read_data = APB_DATA_W'(period_read);
      FIELD_GUAR_BYTES: read_data = APB_DATA_W'(guar_bytes_read);
      FIELD_AGE_TICK: read_data = APB_DATA_W'(age_tick_read);
      FIELD_AGE_LIMIT: read_data = APB_DATA_W'(age_limit_read);
      FIELD_Q_RATE: read_data = APB_DATA_W'(q_rate_read);
      FIELD_Q_BURST: read_data = APB_DATA_W'(q_burst_read);
      FIELD_NONE: read_data = '0;
      default: read_data = '0;
    endcase
  end

  // Live set
  assign sched_cfg.age_tick = age_tick_live[0];

endmodule
