// Shadowed pause-storm watchdog settings with their live copies, and the live storm status.
// The page is decoded, and the read word and the write check are given, in the setup phase
// as in the other register groups.
module ltm_csr_wd_set
  import ltm_pkg::*;
#(
    parameter int unsigned WDATA_W = 24
) (
    input logic clk,
    input logic rst_n,

    // Setup phase
    input  logic                            setup,
    input  logic [          APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-WD_TIME_W-1:0] wdata_above,
    output logic                            hit,
    output logic                            write_ok,
    output logic [          APB_DATA_W-1:0] read_data,

    // End of the access cycle
    input logic               apply,
    input logic [WDATA_W-1:0] wdata,
    input logic               commit,

    // Live settings and storm state
    ltm_wd_if.csr wd
);

  // Page, paddr[15:8], and its words, paddr[7:2]
  localparam logic [7:0] PAGE_WD = 8'h18;
  localparam logic [5:0] WORD_TIMEOUT = 6'h00;
  localparam logic [5:0] WORD_STATUS_LO = 6'h01;
  localparam logic [5:0] WORD_STATUS_HI = 6'h02;
  localparam logic [5:0] WORD_RESTORE = 6'h03;

  typedef enum logic [2:0] {
    FIELD_NONE,
    FIELD_TIMEOUT,
    FIELD_STATUS_LO,
    FIELD_STATUS_HI,
    FIELD_RESTORE
  } field_e;

  // Address decode
  field_e field;

  always_comb begin
    field = FIELD_NONE;
    if (paddr[1:0] == 2'b00 && paddr[15:8] == PAGE_WD) begin
      case (paddr[7:2])
        WORD_TIMEOUT:   field = FIELD_TIMEOUT;
        WORD_STATUS_LO: field = FIELD_STATUS_LO;
        WORD_STATUS_HI: field = FIELD_STATUS_HI;
        WORD_RESTORE:   field = FIELD_RESTORE;
        default:        field = FIELD_NONE;
      endcase
    end
  end

  assign hit = field != FIELD_NONE;
  assign write_ok = (field == FIELD_TIMEOUT || field == FIELD_RESTORE) && wdata_above == '0;

  // Write target, held from setup to the end of the access cycle
  field_e field_q;

  always_ff @(posedge clk) begin
    if (setup) begin
      field_q <= field;
    end
  end

  // Settings
  logic [WD_TIME_W-1:0] timeout_read;
  logic [WD_TIME_W-1:0] restore_read;
  logic [WD_TIME_W-1:0] timeout_live [1];
  logic [WD_TIME_W-1:0] restore_live [1];

  ltm_csr_setting #(
      .WIDTH(WD_TIME_W),
      .COUNT(1),
      .RESET('0)
  ) u_timeout (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(apply && field_q == FIELD_TIMEOUT),
      .write_index(1'b0),
      .write_data (wdata[WD_TIME_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (timeout_read),
      .live       (timeout_live)
  );

  ltm_csr_setting #(
      .WIDTH(WD_TIME_W),
      .COUNT(1),
      .RESET('0)
  ) u_restore (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(apply && field_q == FIELD_RESTORE),
      .write_index(1'b0),
      .write_data (wdata[WD_TIME_W-1:0]),
      .commit     (commit),
      .read_index (1'b0),
      .read_data  (restore_read),
      .live       (restore_live)
  );

  // Read word, zero for anything not ours

  always_comb begin
    case (field)
      FIELD_TIMEOUT: read_data = APB_DATA_W'(timeout_read);
      FIELD_STATUS_LO: read_data = wd.storm[APB_DATA_W-1:0];
      FIELD_STATUS_HI: read_data = wd.storm[NUM_QUEUES-1:APB_DATA_W];
      FIELD_RESTORE: read_data = APB_DATA_W'(restore_read);
      FIELD_NONE: read_data = '0;
      default: read_data = '0;
    endcase
  end

  // Live set
  assign wd.timeout = timeout_live[0];
  assign wd.restore = restore_live[0];

endmodule
