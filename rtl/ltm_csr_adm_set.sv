// Shadowed admission, replica id and PFC settings with their live copies, and the pool use
// and XOFF statuses. We decode our pages in the setup phase and give the read word and the
// write check there. Accepted writes land in the shadow copy at the end of the access
// cycle, and a commit copies every shadow to the live set that drives admission and the PFC
// generator.
module ltm_csr_adm_set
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

    // Statuses and live settings
    input logic             [NUM_GROUPS-1:0] pfc_xoff,
          ltm_thresh_if.csr                  thresh
);

  localparam int unsigned MAX_LOSSLESS = 4;
  localparam int unsigned ONES_W = $clog2(NUM_PRIS + 1);
  localparam int unsigned CTRL_W = 2;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_DROP = 1;
  localparam logic [REFRESH_W-1:0] REFRESH_RESET = REFRESH_W'(65536);

  // Pages, paddr[15:8]
  localparam logic [7:0] PAGE_PFC = 8'h0c;
  localparam logic [7:0] PAGE_POOL = 8'h20;
  localparam logic [7:0] PAGE_Q_MIN = 8'h21;
  localparam logic [7:0] PAGE_Q_ALPHA = 8'h22;
  localparam logic [7:0] PAGE_G_ALPHA = 8'h23;
  localparam logic [7:0] PAGE_G_HEADROOM = 8'h24;
  localparam logic [7:0] PAGE_G_HYST = 8'h25;
  localparam logic [7:0] PAGE_ECN_CTRL = 8'h2a;
  localparam logic [7:0] PAGE_G_MC_IDS = 8'h2b;

  // ECN ramp pages 0x26 to 0x29
  localparam logic [7:0] PAGE_ECN_FIRST = 8'h26;
  localparam logic [7:0] PAGE_ECN_LAST = 8'h29;

  // Port blocks of the PFC page, paddr[7:5]
  localparam logic [2:0] BLOCK_LOSSLESS = 3'd0;
  localparam logic [2:0] BLOCK_QUANTA = 3'd1;
  localparam logic [2:0] BLOCK_REFRESH = 3'd2;

  // Single words, paddr[7:2]
  localparam logic [5:0] WORD_XOFF_LO = 6'h18;
  localparam logic [5:0] WORD_XOFF_HI = 6'h19;
  localparam logic [5:0] WORD_EGRESS_POOL = 6'h01;
  localparam logic [5:0] WORD_INGRESS_POOL = 6'h02;
  localparam logic [5:0] WORD_EGRESS_USED = 6'h03;
  localparam logic [5:0] WORD_INGRESS_USED = 6'h04;
  localparam logic [5:0] WORD_MC_ID_POOL = 6'h05;
  localparam logic [5:0] WORD_MC_IDS_USED = 6'h06;

  // Fields of G_MC_IDS, each 0 to NUM_REPLICAS in 14 bits whatever the build
  localparam int unsigned ID_FIELD_W = 14;
  localparam int unsigned LIMIT_LSB = 0;
  localparam int unsigned HEADROOM_LSB = 16;

  // ECN fields, paddr[3:2]
  localparam logic [1:0] ECN_KMIN = 2'd0;
  localparam logic [1:0] ECN_KMAX = 2'd1;
  localparam logic [1:0] ECN_PMAX = 2'd2;
  localparam logic [1:0] ECN_SLOPE = 2'd3;

  typedef enum logic [4:0] {
    FIELD_NONE,
    FIELD_EGRESS_POOL,
    FIELD_INGRESS_POOL,
    FIELD_EGRESS_USED,
    FIELD_INGRESS_USED,
    FIELD_Q_MIN,
    FIELD_Q_ALPHA,
    FIELD_G_ALPHA,
    FIELD_G_HEADROOM,
    FIELD_G_HYST,
    FIELD_ECN_KMIN,
    FIELD_ECN_KMAX,
    FIELD_ECN_PMAX,
    FIELD_ECN_SLOPE,
    FIELD_ECN_CTRL,
    FIELD_LOSSLESS,
    FIELD_QUANTA,
    FIELD_REFRESH,
    FIELD_XOFF_LO,
    FIELD_XOFF_HI,
    FIELD_MC_ID_POOL,
    FIELD_MC_IDS_USED,
    FIELD_G_MC_IDS
  } field_e;

  function automatic logic [ONES_W-1:0] ones(input logic [NUM_PRIS-1:0] bits);
    logic [ONES_W-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < NUM_PRIS; i++) begin
      total = total + ONES_W'(bits[i]);
    end
    return total;
  endfunction

  // Address decode
  field_e       field;
  logic         is_ecn;
  logic   [5:0] word;
  queue_t       ecn_queue;
  port_t        port;

  assign is_ecn = paddr[15:8] >= PAGE_ECN_FIRST && paddr[15:8] <= PAGE_ECN_LAST;
  assign word = paddr[7:2];
  assign port = paddr[PORT_W+1:2];

  // The ramps start at 0x2600, half way into a 1 KiB block, so the queue number is the
  // 16-byte slot number with its top bit inverted
  assign ecn_queue = {~paddr[9], paddr[8:4]};

  always_comb begin
    field = FIELD_NONE;
    if (paddr[1:0] == 2'b00) begin
      if (is_ecn) begin
        case (paddr[3:2])
          ECN_KMIN:  field = FIELD_ECN_KMIN;
          ECN_KMAX:  field = FIELD_ECN_KMAX;
          ECN_PMAX:  field = FIELD_ECN_PMAX;
          ECN_SLOPE: field = FIELD_ECN_SLOPE;
          default:   field = FIELD_NONE;
        endcase
      end else begin
        case (paddr[15:8])
          PAGE_PFC: begin
            if (word == WORD_XOFF_LO) begin
              field = FIELD_XOFF_LO;
            end else if (word == WORD_XOFF_HI) begin
              field = FIELD_XOFF_HI;
            end else begin
              case (paddr[7:5])
                BLOCK_LOSSLESS: field = FIELD_LOSSLESS;
                BLOCK_QUANTA:   field = FIELD_QUANTA;
                BLOCK_REFRESH:  field = FIELD_REFRESH;
                default:        field = FIELD_NONE;
              endcase
            end
          end
          PAGE_POOL: begin
            case (word)
              WORD_EGRESS_POOL:  field = FIELD_EGRESS_POOL;
              WORD_INGRESS_POOL: field = FIELD_INGRESS_POOL;
              WORD_EGRESS_USED:  field = FIELD_EGRESS_USED;
              WORD_INGRESS_USED: field = FIELD_INGRESS_USED;
              WORD_MC_ID_POOL:   field = FIELD_MC_ID_POOL;
              WORD_MC_IDS_USED:  field = FIELD_MC_IDS_USED;
              default:           field = FIELD_NONE;
            endcase
          end
          PAGE_Q_MIN: field = FIELD_Q_MIN;
          PAGE_Q_ALPHA: field = FIELD_Q_ALPHA;
          PAGE_G_ALPHA: field = FIELD_G_ALPHA;
          PAGE_G_HEADROOM: field = FIELD_G_HEADROOM;
          PAGE_G_HYST: field = FIELD_G_HYST;
          PAGE_ECN_CTRL: field = FIELD_ECN_CTRL;
          PAGE_G_MC_IDS: field = FIELD_G_MC_IDS;
          default: field = FIELD_NONE;
        endcase
      end
    end
  end

  assign hit = field != FIELD_NONE;

  // Write checks on the setup-phase data
  logic in_cells;
  logic in_alpha;
  logic in_16_bits;
  logic in_refresh;
  logic in_lossless;
  logic in_ids;
  logic in_id_fields;

  assign in_cells = pwdata <= NUM_CELLS;
  assign in_alpha = pwdata <= APB_DATA_W'(ALPHA_MAX) || pwdata == APB_DATA_W'(ALPHA_NONE);
  assign in_16_bits = pwdata[APB_DATA_W-1:PROB_W] == '0;
  assign in_refresh = pwdata[APB_DATA_W-1:REFRESH_W] == '0 && pwdata != '0;
  assign in_lossless = ones(pwdata[NUM_PRIS-1:0]) <= ONES_W'(MAX_LOSSLESS);
  assign in_ids = pwdata <= NUM_REPLICAS;
  assign in_id_fields = pwdata[APB_DATA_W-1:HEADROOM_LSB+ID_FIELD_W] == '0
      && pwdata[HEADROOM_LSB-1:LIMIT_LSB+ID_FIELD_W] == '0
      && pwdata[LIMIT_LSB+:ID_FIELD_W] <= ID_FIELD_W'(NUM_REPLICAS)
      && pwdata[HEADROOM_LSB+:ID_FIELD_W] <= ID_FIELD_W'(NUM_REPLICAS);

  always_comb begin
    case (field)
      FIELD_EGRESS_POOL, FIELD_INGRESS_POOL, FIELD_Q_MIN, FIELD_G_HEADROOM, FIELD_G_HYST,
          FIELD_ECN_KMIN, FIELD_ECN_KMAX:
      write_ok = in_cells;
      FIELD_Q_ALPHA, FIELD_G_ALPHA: write_ok = in_alpha;
      FIELD_ECN_PMAX, FIELD_ECN_SLOPE, FIELD_QUANTA: write_ok = in_16_bits;
      FIELD_REFRESH: write_ok = in_refresh;
      FIELD_LOSSLESS: write_ok = in_lossless;
      FIELD_ECN_CTRL: write_ok = 1'b1;
      FIELD_MC_ID_POOL: write_ok = in_ids;
      FIELD_G_MC_IDS: write_ok = in_id_fields;
      FIELD_NONE, FIELD_EGRESS_USED, FIELD_INGRESS_USED, FIELD_MC_IDS_USED, FIELD_XOFF_LO,
          FIELD_XOFF_HI:
      write_ok = 1'b0;
      default: write_ok = 1'b0;
    endcase
  end

  // Write target, held from setup to the end of the access cycle
  field_e               field_q;
  logic   [QUEUE_W-1:0] index_q;

  always_ff @(posedge clk) begin
    if (setup) begin
      field_q <= field;
      index_q <= is_ecn ? ecn_queue : word;
    end
  end

  function automatic logic writes(input logic valid, input field_e held, input field_e target);
    return valid && held == target;
  endfunction

  // Settings
  occ_t                   egress_pool_read;
  occ_t                   ingress_pool_read;
  occ_t                   q_min_read;
  alpha_t                 q_alpha_read;
  alpha_t                 g_alpha_read;
  occ_t                   g_headroom_read;
  occ_t                   g_hyst_read;
  occ_t                   ecn_kmin_read;
  occ_t                   ecn_kmax_read;
  prob_t                  ecn_pmax_read;
  prob_t                  ecn_slope_read;
  logic   [   CTRL_W-1:0] ecn_ctrl_read;
  logic   [ NUM_PRIS-1:0] lossless_read;
  logic   [ QUANTA_W-1:0] quanta_read;
  logic   [REFRESH_W-1:0] refresh_read;
  ids_t                   mc_id_pool_read;
  ids_t                   id_limit_read;
  ids_t                   id_headroom_read;

  occ_t                   egress_pool_live  [         1];
  occ_t                   ingress_pool_live [         1];
  ids_t                   mc_id_pool_live   [         1];
  logic   [   CTRL_W-1:0] ecn_ctrl_live     [NUM_QUEUES];

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(1),
      .RESET(OCC_W'(NUM_CELLS))
  ) u_egress_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_EGRESS_POOL)),
      .write_index(1'b0),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (egress_pool_read),
      .live       (egress_pool_live)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(1),
      .RESET(OCC_W'(RESET_INGRESS_POOL))
  ) u_ingress_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_INGRESS_POOL)),
      .write_index(1'b0),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (ingress_pool_read),
      .live       (ingress_pool_live)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_q_min (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_Q_MIN)),
      .write_index(index_q),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (q_min_read),
      .live       (thresh.q_min)
  );

  ltm_csr_setting #(
      .WIDTH(ALPHA_W),
      .COUNT(NUM_QUEUES),
      .RESET(ALPHA_NONE)
  ) u_q_alpha (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_Q_ALPHA)),
      .write_index(index_q),
      .write_data (wdata[ALPHA_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (q_alpha_read),
      .live       (thresh.q_alpha)
  );

  ltm_csr_setting #(
      .WIDTH(ALPHA_W),
      .COUNT(NUM_GROUPS),
      .RESET(ALPHA_NONE)
  ) u_g_alpha (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_G_ALPHA)),
      .write_index(index_q),
      .write_data (wdata[ALPHA_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (g_alpha_read),
      .live       (thresh.g_alpha)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(NUM_GROUPS),
      .RESET('0)
  ) u_g_headroom (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_G_HEADROOM)),
      .write_index(index_q),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (g_headroom_read),
      .live       (thresh.g_headroom)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(NUM_GROUPS),
      .RESET('0)
  ) u_g_hyst (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_G_HYST)),
      .write_index(index_q),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (g_hyst_read),
      .live       (thresh.g_hyst)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_ecn_kmin (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_ECN_KMIN)),
      .write_index(index_q),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (ecn_queue),
      .read_data  (ecn_kmin_read),
      .live       (thresh.ecn_kmin)
  );

  ltm_csr_setting #(
      .WIDTH(OCC_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_ecn_kmax (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_ECN_KMAX)),
      .write_index(index_q),
      .write_data (wdata[OCC_W-1:0]),
      .commit     (commit),
      .read_index (ecn_queue),
      .read_data  (ecn_kmax_read),
      .live       (thresh.ecn_kmax)
  );

  ltm_csr_setting #(
      .WIDTH(PROB_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_ecn_pmax (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_ECN_PMAX)),
      .write_index(index_q),
      .write_data (wdata[PROB_W-1:0]),
      .commit     (commit),
      .read_index (ecn_queue),
      .read_data  (ecn_pmax_read),
      .live       (thresh.ecn_pmax)
  );

  ltm_csr_setting #(
      .WIDTH(PROB_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_ecn_slope (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_ECN_SLOPE)),
      .write_index(index_q),
      .write_data (wdata[PROB_W-1:0]),
      .commit     (commit),
      .read_index (ecn_queue),
      .read_data  (ecn_slope_read),
      .live       (thresh.ecn_slope)
  );

  ltm_csr_setting #(
      .WIDTH(CTRL_W),
      .COUNT(NUM_QUEUES),
      .RESET('0)
  ) u_ecn_ctrl (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_ECN_CTRL)),
      .write_index(index_q),
      .write_data (wdata[CTRL_W-1:0]),
      .commit     (commit),
      .read_index (word),
      .read_data  (ecn_ctrl_read),
      .live       (ecn_ctrl_live)
  );

  ltm_csr_setting #(
      .WIDTH(NUM_PRIS),
      .COUNT(NUM_PORTS),
      .RESET('0)
  ) u_lossless (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_LOSSLESS)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[NUM_PRIS-1:0]),
      .commit     (commit),
      .read_index (port),
      .read_data  (lossless_read),
      .live       (thresh.lossless)
  );

  ltm_csr_setting #(
      .WIDTH(QUANTA_W),
      .COUNT(NUM_PORTS),
      .RESET('1)
  ) u_quanta (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_QUANTA)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[QUANTA_W-1:0]),
      .commit     (commit),
      .read_index (port),
      .read_data  (quanta_read),
      .live       (thresh.pfc_quanta)
  );

  ltm_csr_setting #(
      .WIDTH(REFRESH_W),
      .COUNT(NUM_PORTS),
      .RESET(REFRESH_RESET)
  ) u_refresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_REFRESH)),
      .write_index(index_q[PORT_W-1:0]),
      .write_data (wdata[REFRESH_W-1:0]),
      .commit     (commit),
      .read_index (port),
      .read_data  (refresh_read),
      .live       (thresh.pfc_refresh)
  );

  ltm_csr_setting #(
      .WIDTH(IDS_W),
      .COUNT(1),
      .RESET(IDS_W'(NUM_REPLICAS))
  ) u_mc_id_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_MC_ID_POOL)),
      .write_index(1'b0),
      .write_data (wdata[IDS_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (mc_id_pool_read),
      .live       (mc_id_pool_live)
  );

  ltm_csr_setting #(
      .WIDTH(IDS_W),
      .COUNT(NUM_GROUPS),
      .RESET(IDS_W'(NUM_REPLICAS))
  ) u_id_limit (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_G_MC_IDS)),
      .write_index(index_q),
      .write_data (wdata[LIMIT_LSB+:IDS_W]),
      .commit     (commit),
      .read_index (word),
      .read_data  (id_limit_read),
      .live       (thresh.g_mc_id_limit)
  );

  ltm_csr_setting #(
      .WIDTH(IDS_W),
      .COUNT(NUM_GROUPS),
      .RESET('0)
  ) u_id_headroom (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(writes(apply, field_q, FIELD_G_MC_IDS)),
      .write_index(index_q),
      .write_data (wdata[HEADROOM_LSB+:IDS_W]),
      .commit     (commit),
      .read_index (word),
      .read_data  (id_headroom_read),
      .live       (thresh.g_mc_id_headroom)
  );

  // Read word, zero for anything not ours
  logic [APB_DATA_W-1:0] id_fields;

  always_comb begin
    id_fields = '0;
    id_fields[LIMIT_LSB+:IDS_W] = id_limit_read;
    id_fields[HEADROOM_LSB+:IDS_W] = id_headroom_read;
  end

  always_comb begin
    case (field)
      FIELD_EGRESS_POOL: read_data = APB_DATA_W'(egress_pool_read);
      FIELD_INGRESS_POOL: read_data = APB_DATA_W'(ingress_pool_read);
      FIELD_EGRESS_USED: read_data = APB_DATA_W'(thresh.egress_used);
      FIELD_INGRESS_USED: read_data = APB_DATA_W'(thresh.ingress_used);
      FIELD_Q_MIN: read_data = APB_DATA_W'(q_min_read);
      FIELD_Q_ALPHA: read_data = APB_DATA_W'(q_alpha_read);
      FIELD_G_ALPHA: read_data = APB_DATA_W'(g_alpha_read);
      FIELD_G_HEADROOM: read_data = APB_DATA_W'(g_headroom_read);
      FIELD_G_HYST: read_data = APB_DATA_W'(g_hyst_read);
      FIELD_ECN_KMIN: read_data = APB_DATA_W'(ecn_kmin_read);
      FIELD_ECN_KMAX: read_data = APB_DATA_W'(ecn_kmax_read);
      FIELD_ECN_PMAX: read_data = APB_DATA_W'(ecn_pmax_read);
      FIELD_ECN_SLOPE: read_data = APB_DATA_W'(ecn_slope_read);
      FIELD_ECN_CTRL: read_data = APB_DATA_W'(ecn_ctrl_read);
      FIELD_LOSSLESS: read_data = APB_DATA_W'(lossless_read);
      FIELD_QUANTA: read_data = APB_DATA_W'(quanta_read);
      FIELD_REFRESH: read_data = APB_DATA_W'(refresh_read);
      FIELD_XOFF_LO: read_data = pfc_xoff[APB_DATA_W-1:0];
      FIELD_XOFF_HI: read_data = pfc_xoff[NUM_GROUPS-1:APB_DATA_W];
      FIELD_MC_ID_POOL: read_data = APB_DATA_W'(mc_id_pool_read);
      FIELD_MC_IDS_USED: read_data = APB_DATA_W'(thresh.mc_ids_used);
      FIELD_G_MC_IDS: read_data = id_fields;
      FIELD_NONE: read_data = '0;
      default: read_data = '0;
    endcase
  end

  // Live set
  assign thresh.egress_pool  = egress_pool_live[0];
  assign thresh.ingress_pool = ingress_pool_live[0];
  assign thresh.mc_id_pool   = mc_id_pool_live[0];

  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      thresh.ecn_enable[q] = ecn_ctrl_live[q][CTRL_ENABLE];
      thresh.ecn_drop[q]   = ecn_ctrl_live[q][CTRL_DROP];
    end
  end

endmodule
