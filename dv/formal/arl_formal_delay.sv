// Delay line of the formal harnesses: out is in from Latency cycles before, and out_valid is low in
// reset and until Latency cycles have passed since
module arl_formal_delay #(
    parameter type         T       = logic,
    parameter int unsigned Latency = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  T     in,
    output logic out_valid,
    output T     out
);

  T [Latency-1:0] data_q;
  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], 1'b1};
    end
    data_q <= {data_q[Latency-2:0], in};
  end

  assign out_valid = rst_n && valid_q[Latency-1];
  assign out = data_q[Latency-1];

endmodule
