// Assertions for arl_sram_1r1w
module arl_sram_1r1w_checker #(
    parameter int unsigned Depth = 64,
    parameter int unsigned RowsPerTile = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_req,
    input logic [AddrWidth-1:0] rd_addr,
    input logic                 wr_req,
    input logic [AddrWidth-1:0] wr_addr,
    input logic                 clear_start,
    input logic                 clear_done,
    input logic                 clear_busy_q
);

  // Requests
  request_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_req, wr_req}));

  read_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req && !clear_busy_q |-> 32'(rd_addr) < Depth)
  else $error("read beyond the array depth");

  write_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req && !clear_busy_q |-> 32'(wr_addr) < Depth)
  else $error("write beyond the array depth");

  // Clear takes exactly one tile depth
  clear_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_start ##1 !clear_start [* RowsPerTile] |=> clear_done);

  clear_not_early_a :
  assert property (@(posedge clk) disable iff (!rst_n) clear_busy_q |-> !clear_done);

endmodule
