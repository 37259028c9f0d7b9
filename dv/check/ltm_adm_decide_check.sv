// Admission decision stage: every charged packet is appended or reversed exactly once
module ltm_adm_decide_check
  import ltm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   commit,
    input logic                   beat_sop,
    input logic                   open,
    input logic                   admitted,
    input logic                   charge_valid,
    input logic                   reverse_valid,
    input logic [    CLASS_W-1:0] reverse_class,
    input logic [NUM_CLASSES-1:0] reverse_class_sel,
    input logic                   append,
    input logic                   link_write,
    input logic [PKT_CELLS_W-1:0] beats_next,
    input logic [PKT_CELLS_W-1:0] rec_cells,
    input logic [PKT_CELLS_W-1:0] charge_over,
    input logic [PKT_CELLS_W-1:0] charge_resv,
    input logic [PKT_CELLS_W-1:0] beat_cells,
    input logic                   fail_waiting,
    input logic                   open_fail,
    input logic                   beat_valid,
    input logic                   beat_mcast,
    input logic                   beat_lossless,
    input logic [  NUM_PORTS-1:0] mc_drawn,
    input logic [  NUM_PORTS-1:0] mc_kept,
    input logic [            3:0] mc_count,
    input logic [  NUM_PORTS-1:0] beat_replica_fits
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Charged packets not yet appended or reversed
  logic [1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (commit) begin
      outstanding <= outstanding + 2'(charge_valid) - 2'(append) - 2'(reverse_valid);
    end
  end

  a_outstanding_is_open :
  assert property (outstanding == 2'(open && admitted));

  a_append_charged :
  assert property (commit && append |-> charge_valid || (open && admitted && !beat_sop));

  a_reverse_open :
  assert property (commit && reverse_valid |-> open && admitted);

  // A packet that completes is never the one reversed
  a_complete_not_reversed :
  assert property (commit && append && !beat_sop |-> !reverse_valid);

  a_append_count :
  assert property (commit && append && !beat_sop |-> beats_next == rec_cells);

  a_link_admitted :
  assert property (commit && link_write |-> open && admitted && !beat_sop);

  a_charge_whole :
  assert property (commit && charge_valid |-> charge_resv + charge_over == beat_cells);

  a_reverse_class_sel :
  assert property (reverse_valid |-> reverse_class_sel == NUM_CLASSES'(1'b1) << reverse_class);

  // Replicas: the kept count formed beside the mask matches it, a lossy packet with a drawn
  // replica always fits one, and the fitting replicas are a prefix
  a_kept_count :
  assert property (beat_valid && beat_sop && beat_mcast |-> $countones(mc_kept) == int'(mc_count));

  a_drawn_fits_one :
  assert property (beat_valid && beat_sop && beat_mcast && !beat_lossless && mc_drawn != '0 |->
                   beat_replica_fits[0]);

  a_fits_prefix :
  assert property (beat_valid && beat_sop |-> (beat_replica_fits & (beat_replica_fits + 1'b1)) == '0);

  // A failure report that waits never meets the failure of an open packet
  a_fail_wait_alone :
  assert property (fail_waiting |-> !open_fail);

endmodule
