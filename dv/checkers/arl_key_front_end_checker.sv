// Assertions for arl_key_front_end
module arl_key_front_end_checker
  import arl_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    all_init_done,
    input logic                                    init_done,
    input slot_kind_e                              scheduler_fe_kind,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input logic           [          TagWidth-1:0] req_tag,
    input logic                                    fifo_fe_credit_return,
    input logic                                    fe_walker_token_grant,
    input logic                                    fe_walker_write_grant,
    input logic                                    fe_cp_tw_grant,
    input logic           [TableWriteSeqWidth-1:0] cp_fe_tw_seq,
    input slot_t                                   next_slot,
    input action_result_t                          next_action,
    input ecc_event_t                              ecc_event
);

  // Reset. The first edge of a simulation samples flops that the reset has not reached yet.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen_q <= !rst_n;
  end

  idle_in_reset_a :
  assert property (@(posedge clk) reset_seen_q && !rst_n |-> next_slot.kind == SlotIdle)
  else $error("next_slot not idle during reset");

  // Init gating
  no_launch_before_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(all_init_done && init_done) |-> scheduler_fe_kind == SlotIdle)
  else $error("slot launched before init is done");

  // Every launched kind leaves three edges later
  localparam int unsigned Stages = 4;

  slot_kind_e [Stages-1:0] kind_history_q;
  logic       [Stages-1:0] live_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_history_q <= '0;
      live_history_q <= '0;
    end else begin
      kind_history_q <= {kind_history_q[Stages-2:0], scheduler_fe_kind};
      live_history_q <= {live_history_q[Stages-2:0], 1'b1};
    end
  end

  launch_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_history_q[Stages-1] |-> next_slot.kind == kind_history_q[Stages-1]);

  // Port grants: an accepted lookup, a token, a write pair and a table write each leave
  // FrontEndLatency cycles after the grant
  lookup_launch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_history_q[Stages-1] |-> (next_slot.kind == SlotLookup) == $past(
      req_valid && req_ready, FrontEndLatency
  ) && (next_slot.kind != SlotLookup || next_slot.tag == $past(
      req_tag, FrontEndLatency
  )));

  grant_launch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_history_q[Stages-1] |-> (next_slot.kind == SlotTokenLow) == $past(
      fe_walker_token_grant, FrontEndLatency
  ) && (next_slot.kind == SlotWriteA) == $past(
      fe_walker_write_grant, FrontEndLatency
  ) && (next_slot.kind == SlotTableWrite) == $past(
      fe_cp_tw_grant, FrontEndLatency
  ) && (next_slot.kind != SlotTableWrite || next_slot.seq == $past(
      cp_fe_tw_seq, FrontEndLatency
  )));

  // Result credits: a lookup takes one and a credit return gives it back, the scheduler's count
  // follows, and req_ready is low while every credit is out
  localparam int unsigned CreditWidth = $clog2(ResultFifoDepth + 1);

  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + 32'(req_valid && req_ready) - 32'(fifo_fe_credit_return);
    end
  end

  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding >= 0 && outstanding <= ResultFifoDepth)
  else $error("%0d lookups hold a result credit", outstanding);

  credit_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_scheduler.credits_q == CreditWidth'(ResultFifoDepth - outstanding))
  else $error("scheduler has %0d credits with %0d out", u_scheduler.credits_q, outstanding);

  credits_out_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding == ResultFifoDepth |-> !req_ready)
  else $error("req_ready with every result credit out");

  // IPv4 lookups leave with key[95:0] clear
  ipv4_key_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_slot.kind == SlotLookup && next_slot.family == FamilyIpv4
      |-> next_slot.key[KeyWidth-Ipv4Width-1:0] == '0)
  else $error("IPv4 lookup leaves with key %h", next_slot.key);

  // Outputs known, no action from the front end
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {next_slot.kind, next_slot.next_level, ecc_event, init_done}
  ));

  no_action_a :
  assert property (@(posedge clk) disable iff (!rst_n) !next_action.valid && !next_action.error);

  // Slots that do not read the root table carry no next node
  no_read_no_level_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(next_slot.kind inside {SlotLookup, SlotTokenLow, SlotTokenHigh})
      |-> next_slot.next_level == LevelNone);

endmodule
