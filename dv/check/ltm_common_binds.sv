// Checkers on the shared building blocks
bind ltm_fifo ltm_fifo_check #(
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);

bind ltm_skid ltm_handshake_check #(
    .WIDTH(WIDTH)
) u_in_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(in_ready),
    .data (in_data)
);

bind ltm_skid ltm_handshake_check #(
    .WIDTH(WIDTH)
) u_out_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .data (out_data)
);
