// Request size and space checks on a prefetch queue

/* verilator lint_off UNUSEDSIGNAL */
module arl_cmd_fetch_checker
  import arl_ctrl_pkg::*;
#(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  restart,
    input logic                  request_load,
    input logic [CountWidth-1:0] chunk,
    input logic [CountWidth-1:0] chunk_q,
    input logic [CountWidth-1:0] count_q,
    input logic [CountWidth-1:0] reserved_q
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A request never takes more than the window and the free space allow in its own cycle
  size_not_stale :
  assert property (request_load |-> chunk_q <= chunk);

  no_request_after_restart :
  assert property (restart |=> !request_load);

  space_kept :
  assert property (int'(count_q) + int'(reserved_q) <= Depth);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
