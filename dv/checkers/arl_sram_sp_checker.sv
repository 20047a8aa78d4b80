// Assertions for arl_sram_sp
module arl_sram_sp_checker #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned RowsPerTile = 2048,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req,
    input logic                 write,
    input logic [AddrWidth-1:0] addr,
    input logic                 clear_start,
    input logic                 clear_done,
    input logic                 clear_busy_q
);

  // Requests
  request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req));

  access_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !$isunknown({write, addr}));

  address_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) req && !clear_busy_q |-> 32'(addr) < Depth)
  else $error("access beyond the array depth");

  // Clear takes exactly one tile depth
  clear_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_start ##1 !clear_start [* RowsPerTile] |=> clear_done);

  clear_not_early_a :
  assert property (@(posedge clk) disable iff (!rst_n) clear_busy_q |-> !clear_done);

endmodule
