// Checker attachment for the resolver testbench

bind arl_nh_resolver arl_nh_resolver_checker u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .prev_slot                (prev_slot),
    .resolver_fifo_valid      (resolver_fifo_valid),
    .resolver_fifo_result     (resolver_fifo_result),
    .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
    .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq)
);

bind arl_fifo arl_fifo_checker #(
    .Depth(Depth)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

bind arl_tw_buffer arl_tw_buffer_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .capture    (capture),
    .buffer_full(buffer_full),
    .head_valid (head_valid),
    .pop        (pop)
);
