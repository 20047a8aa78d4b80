// Result FIFO between the resolver and the result port
//
// The result port is driven by an output register backed by a FIFO, so together they hold a full
// credit's worth of results. A result that finds both empty goes straight to the output register
// and is offered one edge after the resolver output. Every transfer on the result port returns one
// credit to the front end a cycle later.
module arl_result_fifo
  import arl_pkg::*;
#(
    parameter int unsigned Depth = ResultFifoDepth
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    resolver_fifo_valid,
    input  result_t resolver_fifo_result,
    output logic    res_valid,
    input  logic    res_ready,
    output result_t res_result,
    output logic    fifo_fe_credit_return
);

  localparam int unsigned BufferDepth = Depth - 1;
  localparam int unsigned ResultWidth = $bits(result_t);
  localparam int unsigned CountWidth = $clog2(BufferDepth + 1);

  logic                     res_valid_q;
  result_t                  res_result_q;
  logic                     credit_return_q;
  logic                     output_free;
  logic                     buffer_push;
  logic                     buffer_pop;
  logic                     buffer_empty;
  result_t                  buffer_head;

  // Full and count are read by the checker only, as credits bound the occupancy
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     buffer_full;
  logic    [CountWidth-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The output register takes the oldest result: the buffer head, else the incoming one
  assign output_free = !res_valid_q || res_ready;
  assign buffer_pop  = output_free && !buffer_empty;
  assign buffer_push = resolver_fifo_valid && !(output_free && buffer_empty);

  arl_fifo #(
      .Width(ResultWidth),
      .Depth(BufferDepth)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (buffer_push),
      .push_data(resolver_fifo_result),
      .full     (buffer_full),
      .pop      (buffer_pop),
      .pop_data (buffer_head),
      .empty    (buffer_empty),
      .count    (buffer_count)
  );

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else if (output_free) begin
      res_valid_q <= !buffer_empty || resolver_fifo_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (output_free && (!buffer_empty || resolver_fifo_valid)) begin
      res_result_q <= buffer_empty ? resolver_fifo_result : buffer_head;
    end
  end

  // Credit return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_return_q <= 1'b0;
    end else begin
      credit_return_q <= res_valid_q && res_ready;
    end
  end

  assign res_valid = res_valid_q;
  assign res_result = res_result_q;
  assign fifo_fe_credit_return = credit_return_q;

endmodule
