// Reset synchronizer: asynchronous assert, synchronous deassert
module arl_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  // The last stage drives asynchronous resets downstream, which is the point of this module
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[Stages-1];

endmodule
