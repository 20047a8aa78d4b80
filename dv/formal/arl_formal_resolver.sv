// Result order and latency of the next-hop resolver. Every lookup slot gives one result and every
// table-write slot one done, FinalActionLatency + ResolverLatency cycles after the slot entered.
module arl_formal_resolver
  import arl_pkg::*;
(
    input logic           clk,
    input slot_t          prev_slot,
    input action_result_t prev_action,
    input table_write_t   cp_table_write
);

  localparam int unsigned Latency = FinalActionLatency + ResolverLatency;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic resolver_fifo_valid;
  result_t resolver_fifo_result;
  logic resolver_cp_tw_done_valid;
  logic [TableWriteSeqWidth-1:0] resolver_cp_tw_done_seq;

  /* verilator lint_off PINCONNECTEMPTY */
  arl_nh_resolver u_resolver (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .prev_slot                (prev_slot),
      .prev_action              (prev_action),
      .resolver_fifo_valid      (resolver_fifo_valid),
      .resolver_fifo_result     (resolver_fifo_result),
      .resolver_cp_tw_done_valid(resolver_cp_tw_done_valid),
      .resolver_cp_tw_done_seq  (resolver_cp_tw_done_seq),
      .cp_table_write           (cp_table_write),
      .init_done                (),
      .ecc_event                (),
      .scrub_event              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic  left_valid;
  slot_t left;

  arl_formal_slot_history #(.Latency(Latency)) u_history (.*);

  // A result for exactly the lookups, in slot order, and a done for exactly the table writes
  always_comb begin
    result_latency_a :
    assert (!left_valid
        || (resolver_fifo_valid == (left.kind == SlotLookup)
        && (!resolver_fifo_valid || resolver_fifo_result.tag == left.tag)));
  end

  always_comb begin
    tw_done_latency_a :
    assert (!left_valid
        || (resolver_cp_tw_done_valid == (left.kind == SlotTableWrite)
        && (!resolver_cp_tw_done_valid || resolver_cp_tw_done_seq == left.seq)));
  end

endmodule
