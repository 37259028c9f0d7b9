// Control outputs of the netlist known from the end of reset on, with every flop unknown at start
`timescale 1ns / 1ps

module tb_gls_reset
  import ltm_pkg::*;
;

  localparam realtime HALF_PERIOD = 1.302ns;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned AFTER_INIT = 200;
  localparam int unsigned INIT_LIMIT = 2 * NUM_CELLS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Outputs
  logic [LANES-1:0] alloc_valid;
  cell_t [LANES-1:0] alloc_cell;
  logic [LANES-1:0] enq_ready;
  logic [NUM_PORTS-1:0] egr_valid;
  cell_t [HALVES-1:0] egr_cell;
  logic [HALVES-1:0] egr_sop;
  logic [HALVES-1:0] egr_eop;
  logic [HALVES-1:0][LEN_W-1:0] egr_len;
  logic [HALVES-1:0][CLASS_W-1:0] egr_tc;
  logic [HALVES-1:0] egr_ce;
  logic [HALVES-1:0][TAG_W-1:0] egr_tag;
  logic [NUM_PORTS*NUM_PRIS-1:0] pfc_xoff;
  logic [NUM_PORTS-1:0] pfc_send;
  logic [NUM_PORTS*16-1:0] pfc_quanta;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic init_done;

  always #HALF_PERIOD clk = ~clk;

  // Inputs idle throughout, so the outputs depend on the reset alone
  ltm_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_ready  ('0),
      .alloc_cell   (alloc_cell),
      .enq_valid    ('0),
      .enq_ready    (enq_ready),
      .enq_cell     ('0),
      .enq_sop      ('0),
      .enq_eop      ('0),
      .enq_len      ('0),
      .enq_src_port ('0),
      .enq_pri      ('0),
      .enq_tc       ('0),
      .enq_port_mask('0),
      .enq_ect      ('0),
      .enq_discard  ('0),
      .egr_valid    (egr_valid),
      .egr_cell     (egr_cell),
      .egr_sop      (egr_sop),
      .egr_eop      (egr_eop),
      .egr_len      (egr_len),
      .egr_tc       (egr_tc),
      .egr_ce       (egr_ce),
      .egr_tag      (egr_tag),
      .egr_credit   ('0),
      .rel_valid    ('0),
      .rel_cell     ('0),
      .rel_tag      ('0),
      .pfc_xoff     (pfc_xoff),
      .pfc_send     (pfc_send),
      .pfc_quanta   (pfc_quanta),
      .rx_pause     ('0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        ('0),
      .pwdata       ('0),
      .pstrb        ('0),
      .pprot        ('0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .init_done    (init_done)
  );

  function automatic void check_known(int unsigned cycle);
    if ($isunknown(
            {alloc_valid, enq_ready, egr_valid, egr_sop, egr_eop, pfc_xoff, pfc_send, pfc_quanta,
             pready, pslverr, irq, init_done}
        )) begin
      $error("cycle %0d after reset: alloc_valid %b enq_ready %b egr_valid %b egr_sop %b egr_eop %b pfc_xoff %h pfc_send %b pfc_quanta %h pready %b pslverr %b irq %b init_done %b",
             cycle, alloc_valid, enq_ready, egr_valid, egr_sop, egr_eop, pfc_xoff, pfc_send,
             pfc_quanta, pready, pslverr, irq, init_done);
    end
  endfunction

  initial begin
    int unsigned cycle;
    int unsigned init_cycle;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    check_known(0);

    init_cycle = 0;
    cycle = 0;
    while (init_cycle == 0 || cycle < init_cycle + AFTER_INIT) begin
      @(negedge clk);
      cycle++;
      check_known(cycle);
      if (init_cycle == 0 && init_done === 1'b1) begin
        init_cycle = cycle;
      end
      if (init_cycle == 0 && cycle > INIT_LIMIT) begin
        $fatal(1, "init_done still low %0d cycles after reset", cycle);
      end
    end
    $display("init_done %0d cycles after reset, control outputs known through cycle %0d",
             init_cycle, cycle);
    $finish;
  end

endmodule
