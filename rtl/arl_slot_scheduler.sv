// Slot scheduler of the key front end
//
// Every cycle is planned one cycle ahead, so the grants and req_ready come straight from the
// plan register. The plan follows a fixed priority: the second half of a token or write pair, a
// token, a write pair, a table write, a reserved scrub slot, then a lookup. Lookups also need a
// result credit, and nothing is planned until init is done.
module arl_slot_scheduler
  import arl_pkg::*;
#(
    parameter int unsigned Credits = ResultFifoDepth,
    localparam int unsigned CreditWidth = $clog2(Credits + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             init_ok,
    input  logic             req_valid,
    output logic             req_ready,
    input  logic             walker_fe_token_valid,
    output logic             fe_walker_token_grant,
    input  logic             walker_fe_write_valid,
    output logic             fe_walker_write_grant,
    input  logic             cp_fe_tw_valid,
    output logic             fe_cp_tw_grant,
    input  logic       [7:0] regs_fe_scrub_interval,
    input  logic             regs_fe_scrub_idle,
    input  logic             fifo_fe_credit_return,
    output slot_kind_e       scheduler_fe_kind
);

  localparam int unsigned IntervalWidth = 8;

  slot_kind_e                     plan_q;
  slot_kind_e                     plan_next;
  logic                           init_ok_q;
  logic       [  CreditWidth-1:0] credits_q;
  logic       [IntervalWidth-1:0] scrub_count_q;
  logic                           scrub_pending_q;

  logic                           scrub_enabled;
  logic                           scrub_wrap;
  logic                           scrub_due;
  logic                           token_waiting;
  logic                           write_waiting;
  logic                           table_write_waiting;
  logic                           lookup_launch;

  // Grants and ready come from the plan register
  assign req_ready = (plan_q == SlotLookup) && (credits_q != '0);
  assign fe_walker_token_grant = plan_q == SlotTokenLow;
  assign fe_walker_write_grant = plan_q == SlotWriteA;
  assign fe_cp_tw_grant = plan_q == SlotTableWrite;

  assign lookup_launch = req_ready && req_valid;
  // A lookup cycle that no request takes goes to the scrubber when idle scrubbing is on
  assign scheduler_fe_kind = (plan_q != SlotLookup) ? plan_q
      : (lookup_launch ? SlotLookup : (regs_fe_scrub_idle ? SlotScrub : SlotIdle));

  // A request granted in this cycle drops its valid only after this edge
  assign token_waiting = walker_fe_token_valid && !fe_walker_token_grant;
  assign write_waiting = walker_fe_write_valid && !fe_walker_write_grant;
  assign table_write_waiting = cp_fe_tw_valid && !fe_cp_tw_grant;

  // Scrub reservation, one slot in every interval cycles
  assign scrub_enabled = init_ok_q && (regs_fe_scrub_interval != '0);
  assign scrub_wrap = scrub_enabled
      && (scrub_count_q >= regs_fe_scrub_interval - IntervalWidth'(1));
  assign scrub_due = scrub_pending_q || scrub_wrap;

  // Next plan
  always_comb begin
    if (!init_ok_q) begin
      plan_next = SlotIdle;
    end else if (plan_q == SlotTokenLow) begin
      plan_next = SlotTokenHigh;
    end else if (plan_q == SlotWriteA) begin
      plan_next = SlotWriteB;
    end else if (token_waiting) begin
      plan_next = SlotTokenLow;
    end else if (write_waiting) begin
      plan_next = SlotWriteA;
    end else if (table_write_waiting) begin
      plan_next = SlotTableWrite;
    end else if (scrub_due) begin
      plan_next = SlotScrub;
    end else begin
      plan_next = SlotLookup;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q    <= SlotIdle;
      init_ok_q <= 1'b0;
    end else begin
      plan_q    <= plan_next;
      init_ok_q <= init_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_count_q   <= '0;
      scrub_pending_q <= 1'b0;
    end else if (!scrub_enabled) begin
      scrub_count_q   <= '0;
      scrub_pending_q <= 1'b0;
    end else begin
      scrub_count_q   <= scrub_wrap ? '0 : scrub_count_q + IntervalWidth'(1);
      scrub_pending_q <= scrub_due && (plan_next != SlotScrub);
    end
  end

  // Result credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CreditWidth'(Credits);
    end else if (lookup_launch != fifo_fe_credit_return) begin
      credits_q <= lookup_launch ? credits_q - CreditWidth'(1) : credits_q + CreditWidth'(1);
    end
  end

endmodule
