// Checker attachment for the spare level testbench

bind arl_spare_level arl_spare_level_checker #(
    .SpareLevel(SpareLevel)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .prev_slot           (prev_slot),
    .next_slot           (next_slot),
    .next_action         (next_action),
    .level_mem_node_req  (level_mem_node_req),
    .level_mem_action_req(level_mem_action_req)
);

bind arl_spare_mem arl_spare_mem_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .level_mem_node_req (level_mem_node_req),
    .mem_level_node_resp(mem_level_node_resp),
    .owner_q            (owner_q),
    .node_write_valid   (node_write_valid),
    .node_write_node    ({node_write[2].node, node_write[1].node, node_write[0].node}),
    .page_node_read     (page_node_read),
    .page_node_write    (page_node_write),
    .page_action_write  (page_action_write),
    .node_source_valid  (node_source_valid),
    .node_source_page   (node_source_page),
    .action_source_valid(action_source_valid),
    .action_source_page (action_source_page)
);

bind arl_spare_write_queue arl_spare_write_queue_checker u_checker (.*);

bind arl_spare_tw_queue arl_spare_tw_queue_checker u_checker (.*);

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

bind arl_spare_walk arl_spare_walk_checker #(
    .SpareLevel(SpareLevel)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .walker_walk_token  (walker_walk_token),
    .walker_walk_control(walker_walk_control),
    .walk_status        (walk_status),
    .walk_alloc_request (walk_alloc_request),
    .alloc_walk_response(alloc_walk_response),
    .walk_alloc_free    (walk_alloc_free),
    .walk_mem_pending   (walk_mem_pending)
);
