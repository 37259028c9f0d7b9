// One shadowed register array, with the shadow copy that APB writes and reads and the live
// copy that the units use. A commit copies every entry from shadow to live at once.
module ltm_csr_setting #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned COUNT = 1,
    parameter logic [WIDTH-1:0] RESET = '0,
    localparam int unsigned INDEX_W = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               write_valid,
    input  logic [INDEX_W-1:0] write_index,
    input  logic [  WIDTH-1:0] write_data,
    input  logic               commit,
    input  logic [INDEX_W-1:0] read_index,
    output logic [  WIDTH-1:0] read_data,
    output logic [  WIDTH-1:0] live       [COUNT]
);

  typedef logic [INDEX_W-1:0] index_t;

  logic [WIDTH-1:0] shadow[COUNT];

  for (genvar i = 0; i < COUNT; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow[i] <= RESET;
        live[i]   <= RESET;
      end else begin
        if (write_valid && write_index == index_t'(i)) begin
          shadow[i] <= write_data;
        end
        if (commit) begin
          live[i] <= shadow[i];
        end
      end
    end
  end

  // Shadow read select, an AND-OR over decoded entries so it builds as a balanced tree
  always_comb begin
    read_data = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      read_data = read_data | (shadow[i] & {WIDTH{read_index == index_t'(i)}});
    end
  end

endmodule
