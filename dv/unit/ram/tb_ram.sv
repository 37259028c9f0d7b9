// RAM wrappers against a plain array, over the shapes the design uses
module tb_ram;
  logic clk = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  ltm_ram_shape_test #(
      .DEPTH(4096),
      .WIDTH(56),
      .TWO_PORT(0)
  ) u_free_full (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(512),
      .WIDTH(44),
      .TWO_PORT(0)
  ) u_free_reduced (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(64),
      .WIDTH(20),
      .TWO_PORT(0)
  ) u_small_1rw (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(16384),
      .WIDTH(14),
      .TWO_PORT(1)
  ) u_cell_link_full (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(2048),
      .WIDTH(11),
      .TWO_PORT(1)
  ) u_cell_link_reduced (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(1024),
      .WIDTH(48),
      .TWO_PORT(1)
  ) u_counts (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(2560),
      .WIDTH(75),
      .TWO_PORT(1)
  ) u_packet_link (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(128),
      .WIDTH(288),
      .TWO_PORT(1)
  ) u_counter_rows (
      .clk(clk),
      .errors()
  );
  ltm_ram_shape_test #(
      .DEPTH(100),
      .WIDTH(3),
      .TWO_PORT(1)
  ) u_small_1r1w (
      .clk(clk),
      .errors()
  );

  initial begin
    repeat (20000) @(posedge clk);
    errors = u_free_full.errors + u_free_reduced.errors + u_small_1rw.errors
           + u_cell_link_full.errors + u_cell_link_reduced.errors + u_counts.errors
           + u_packet_link.errors + u_counter_rows.errors + u_small_1r1w.errors;
    if (errors != 0) begin
      $fatal(1, "tb_ram: %0d mismatches", errors);
    end
    $display("tb_ram: PASS");
    $finish;
  end
endmodule
