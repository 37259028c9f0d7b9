// Egress schedulers of every half, each against its own model
module tb_scheduler;
  import ltm_pkg::*;

  logic [HALVES-1:0] done;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    tb_scheduler_half #(.HALF(h)) u_half (.done(done[h]));
  end

  initial begin
    wait (&done);
    $display("PASS tb_scheduler");
    $finish;
  end

endmodule
