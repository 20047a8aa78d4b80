// Walker head of the update path.
// We take one add or delete at a time from the command executor, turn the prefix into its low and
// high bound, and run one read pass of the token pair through the pipeline. The walk stages judge
// the pair as it passes, and VerdictDelay cycles after the high bound has left spare level 3 their
// sticky statuses give the verdict. A done pass is settled with the allocator and written by one
// write pair, any other verdict drops the pass and cancels it, and a retry runs it again. After
// any cancel the next pass, a retry or the next command's, starts only once the allocator is
// ready again.

module arl_update_walker
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command executor
    input  logic                cp_walker_valid,
    input  walk_command_t       cp_walker_command,
    output logic                walker_cp_done,
    output logic          [7:0] walker_cp_status,

    // Front end
    output logic           walker_fe_token_valid,
    output token_request_t walker_fe_token,
    input  logic           fe_walker_token_grant,
    output logic           walker_fe_write_valid,
    input  logic           fe_walker_write_grant,

    // Walk stages
    input  slot_kind_e                   spare_walker_slot_kind,
    input  logic                         spare_walker_slot_error,
    input  logic                         spare_walker_action_error,
    input  walk_status_t  [WalkStages:0] stage_walker_status,
    output walk_token_t                  walker_walk_token,
    output walk_control_t                walker_walk_control,
    output walk_bound_t   [         1:0] walker_walk_bound,

    // Allocator
    output logic walker_alloc_settle,
    output logic walker_alloc_cancel,
    output logic walker_alloc_grace_end,
    input  logic alloc_walker_retry_ready
);

  localparam int unsigned DelayWidth = $clog2(LookupLatency + 1);
  localparam logic [KeyWidth-1:0] TopKeyIpv6 = '1;
  localparam logic [KeyWidth-1:0] TopKeyIpv4 = {{Ipv4Width{1'b1}}, {(KeyWidth - Ipv4Width) {1'b0}}};

  typedef enum logic [3:0] {
    WalkerIdle,
    WalkerBounds,
    WalkerStart,
    WalkerToken,
    WalkerRead,
    WalkerJudge,
    WalkerSettle,
    WalkerWrite,
    WalkerGrace,
    WalkerWait
  } walker_e;

  walker_e                        state_q;
  walk_command_t                  command_q;
  walk_token_t                    token_q;
  logic                           low_zero_q;
  logic          [DelayWidth-1:0] delay_q;
  logic                           start_q;
  logic                           drop_q;
  logic                           settle_q;
  logic                           cancel_q;
  logic                           cancel_wait_q;
  logic                           grace_end_q;
  logic                           done_q;
  logic          [           7:0] status_q;

  // Bounds in key space, where an IPv4 prefix sits in key[127:96]. We add the prefix's size as
  // (lb | host bits) + 1, and a carry out of the key means hb = 2^W.
  logic          [  KeyWidth-1:0] host_mask;
  logic          [  KeyWidth-1:0] low_bound;
  logic          [    KeyWidth:0] high_sum;
  logic                           high_is_top;
  logic          [  KeyWidth-1:0] high_bound;

  assign host_mask = {KeyWidth{1'b1}} >> command_q.length;
  assign low_bound = command_q.address & ~host_mask & (command_q.family ? TopKeyIpv6 : TopKeyIpv4);
  assign high_sum = {1'b0, low_bound | host_mask} + (KeyWidth + 1)'(1);
  assign high_is_top = high_sum[KeyWidth];
  assign high_bound = high_is_top ? (command_q.family ? TopKeyIpv6 : TopKeyIpv4)
      : high_sum[KeyWidth-1:0];

  // Verdict over the front end and every walk stage
  walk_status_t status_any;
  logic         root_missing;

  always_comb begin
    status_any = '0;
    for (int stage = 0; stage <= WalkStages; stage++) begin
      status_any = status_any | stage_walker_status[stage];
    end
  end

  // A /0 route lives in the root entry, so a missing trie does not matter to it
  assign root_missing = status_any.no_root && (token_q.length != '0);

  // Token slots after the resolver's merge. The last spare level's action read reaches the
  // resolver ActionLag cycles behind its slot and no walk stage sees it, so we repeat the merge
  // here for the two token slots.
  logic                 token_out;
  logic [ActionLag-1:0] token_out_q;
  logic [ActionLag-1:0] token_error_q;
  logic                 token_abort_q;

  assign token_out = (spare_walker_slot_kind == SlotTokenLow)
      || (spare_walker_slot_kind == SlotTokenHigh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_out_q   <= '0;
      token_error_q <= '0;
      token_abort_q <= 1'b0;
    end else begin
      token_out_q   <= {token_out_q[ActionLag-2:0], token_out};
      token_error_q <= {token_error_q[ActionLag-2:0], spare_walker_slot_error};
      if (start_q) begin
        token_abort_q <= 1'b0;
      end else if (token_out_q[ActionLag-1]
                   && (token_error_q[ActionLag-1] || spare_walker_action_error)) begin
        token_abort_q <= 1'b1;
      end
    end
  end

  logic high_passed;
  logic pass_done;
  logic pass_retry;
  logic [7:0] fail_status;

  assign high_passed = (state_q == WalkerRead) && (spare_walker_slot_kind == SlotTokenHigh);

  always_comb begin
    pass_done   = 1'b0;
    pass_retry  = 1'b0;
    fail_status = CplDone;
    if (status_any.ecc_abort || token_abort_q) begin
      fail_status = CplEccAbort;
    end else if (status_any.bad) begin
      fail_status = CplBadCommand;
    end else if (status_any.retry) begin
      pass_retry = 1'b1;
    end else if (status_any.rebuild || root_missing) begin
      fail_status = CplRebuildNeeded;
    end else begin
      pass_done = 1'b1;
    end
  end

  // The allocator sees a cancel one cycle late, so its ready is ignored in the cancel cycle
  logic start_allowed;

  assign start_allowed = !cancel_wait_q || (alloc_walker_retry_ready && !cancel_q);

  // Pass sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WalkerIdle;
      delay_q       <= '0;
      start_q       <= 1'b0;
      drop_q        <= 1'b0;
      settle_q      <= 1'b0;
      cancel_q      <= 1'b0;
      cancel_wait_q <= 1'b0;
      grace_end_q   <= 1'b0;
      done_q        <= 1'b0;
      status_q      <= CplDone;
      token_q       <= '0;
      low_zero_q    <= 1'b0;
    end else begin
      start_q     <= 1'b0;
      drop_q      <= 1'b0;
      settle_q    <= 1'b0;
      cancel_q    <= 1'b0;
      grace_end_q <= 1'b0;
      done_q      <= 1'b0;
      if (start_allowed) cancel_wait_q <= 1'b0;

      unique case (state_q)
        WalkerIdle: begin
          token_q.valid <= 1'b0;
          if (cp_walker_valid) state_q <= WalkerBounds;
        end

        // Token for the whole pass, retries included
        WalkerBounds: begin
          token_q.valid              <= 1'b1;
          token_q.op                 <= command_q.op;
          token_q.seq                <= command_q.seq;
          token_q.vrf                <= command_q.vrf;
          token_q.family             <= command_q.family;
          token_q.low_bound          <= low_bound;
          token_q.high_bound         <= high_bound;
          token_q.high_is_top        <= high_is_top;
          token_q.length             <= command_q.length;
          token_q.action             <= command_q.action;
          token_q.replacement_valid  <= command_q.replacement_valid;
          token_q.replacement_length <= command_q.replacement_length;
          token_q.replacement_action <= command_q.replacement_action;
          low_zero_q                 <= low_bound == '0;
          if (start_allowed) begin
            start_q <= 1'b1;
            state_q <= WalkerStart;
          end else begin
            state_q <= WalkerWait;
          end
        end

        WalkerStart: begin
          state_q <= WalkerToken;
        end

        WalkerToken: begin
          if (fe_walker_token_grant) state_q <= WalkerRead;
        end

        WalkerRead: begin
          if (high_passed) begin
            delay_q <= DelayWidth'(VerdictDelay - 1);
            state_q <= WalkerJudge;
          end
        end

        WalkerJudge: begin
          if (delay_q != '0) begin
            delay_q <= delay_q - 1'b1;
          end else if (pass_done) begin
            settle_q <= 1'b1;
            state_q  <= WalkerSettle;
          end else if (pass_retry) begin
            drop_q        <= 1'b1;
            cancel_q      <= 1'b1;
            cancel_wait_q <= 1'b1;
            state_q       <= WalkerWait;
          end else begin
            drop_q        <= 1'b1;
            cancel_q      <= 1'b1;
            cancel_wait_q <= 1'b1;
            done_q        <= 1'b1;
            status_q      <= fail_status;
            state_q       <= WalkerIdle;
          end
        end

        WalkerSettle: begin
          state_q <= WalkerWrite;
        end

        // Write B leaves the resolver LookupLatency cycles after write A's grant, plus one
        WalkerWrite: begin
          if (fe_walker_write_grant) begin
            delay_q <= DelayWidth'(LookupLatency - 1);
            state_q <= WalkerGrace;
          end
        end

        WalkerGrace: begin
          if (delay_q != '0) begin
            delay_q <= delay_q - 1'b1;
          end else begin
            grace_end_q <= 1'b1;
            done_q      <= 1'b1;
            status_q    <= CplDone;
            state_q     <= WalkerIdle;
          end
        end

        // Retry, or a new command after a failed pass, until the allocator is ready
        WalkerWait: begin
          if (start_allowed) begin
            start_q <= 1'b1;
            state_q <= WalkerStart;
          end
        end

        default: state_q <= WalkerIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == WalkerIdle) && cp_walker_valid) begin
      command_q <= cp_walker_command;
    end
  end

  // Outputs
  assign walker_cp_done = done_q;
  assign walker_cp_status = status_q;

  assign walker_fe_token_valid = (state_q == WalkerToken);
  assign walker_fe_token.vrf = token_q.vrf;
  assign walker_fe_token.family = token_q.family;
  assign walker_fe_token.low_bound = token_q.low_bound;
  assign walker_fe_token.high_bound = token_q.high_bound;
  assign walker_fe_token.high_is_top = token_q.high_is_top;
  assign walker_fe_write_valid = (state_q == WalkerWrite);

  assign walker_walk_token = token_q;
  assign walker_walk_control.start = start_q;
  assign walker_walk_control.drop = drop_q;

  // Level 0's view of the bounds from above the trie
  always_comb begin
    walker_walk_bound = '0;
    walker_walk_bound[0].path = PathRead;
    walker_walk_bound[0].found = low_zero_q;
    walker_walk_bound[1].path = PathRead;
    walker_walk_bound[1].found = token_q.high_is_top;
  end

  assign walker_alloc_settle = settle_q;
  assign walker_alloc_cancel = cancel_q;
  assign walker_alloc_grace_end = grace_end_q;

endmodule
