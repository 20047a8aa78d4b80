// Scrubber checker on every scrub port

bind arl_scrub_port arl_scrubber_checker #(
    .Depth  (Depth),
    .TableId(TableId),
    .Touches(Touches),
    .WaitForWriteBack(WaitForWriteBack)
) u_scrubber_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .access        (access),
    .read_allowed  (read_allowed),
    .write_allowed (write_allowed),
    .touch_valid   (touch_valid),
    .touch_addr    (touch_addr),
    .port_mem_read (port_mem_read),
    .port_mem_write(port_mem_write),
    .port_mem_addr (port_mem_addr),
    .read_done     (read_s0),
    .write_done    (write_s0),
    .held_valid    (held_valid),
    .scrub_event   (scrub_event)
);
