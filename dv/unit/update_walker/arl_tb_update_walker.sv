// Walker head unit test
//
// The testbench plays the command executor, the scheduler, the pipeline after the front end, the
// walk stages and the allocator. It keeps its own model of the head: bounds from the prefix, the
// verdict from the statuses seen up to VerdictDelay cycles after the high slot, and the cycle in
// which every pulse is due. Token slots leave spare level 3 with error flags, on the slot or on
// its action read two cycles later, and an error on either token slot must give ECC abort while
// an error on any other slot must not. After every cancel the allocator holds its ready low for
// a while, and the next pass, a retry or the next command's, must not start before it.
// Testbench code: processes drive at the falling edge with blocking assignments and share counters
// between processes, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
bind arl_update_walker arl_update_walker_checker u_checker (.*);

module arl_tb_update_walker;

  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_ctrl_pkg::*;

  localparam int unsigned PipeDelay = 51;
  localparam int unsigned CommandRate = 133;
  localparam int unsigned Commands = 400;
  // One pass over a recycle FIFO of 8,192 entries, and some margin
  localparam int unsigned LongWait = 8300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Design under test

  logic cp_walker_valid;
  walk_command_t cp_walker_command;
  logic walker_cp_done;
  logic [7:0] walker_cp_status;
  logic walker_fe_token_valid;
  token_request_t walker_fe_token;
  logic fe_walker_token_grant;
  logic walker_fe_write_valid;
  logic fe_walker_write_grant;
  slot_kind_e spare_walker_slot_kind;
  logic spare_walker_slot_error;
  logic spare_walker_action_error;
  walk_status_t [WalkStages:0] stage_walker_status;
  walk_token_t walker_walk_token;
  walk_control_t walker_walk_control;
  walk_bound_t [1:0] walker_walk_bound;
  logic walker_alloc_settle;
  logic walker_alloc_cancel;
  logic walker_alloc_grace_end;
  logic alloc_walker_retry_ready;

  arl_update_walker u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cp_walker_valid         (cp_walker_valid),
      .cp_walker_command       (cp_walker_command),
      .walker_cp_done          (walker_cp_done),
      .walker_cp_status        (walker_cp_status),
      .walker_fe_token_valid   (walker_fe_token_valid),
      .walker_fe_token         (walker_fe_token),
      .fe_walker_token_grant   (fe_walker_token_grant),
      .walker_fe_write_valid   (walker_fe_write_valid),
      .fe_walker_write_grant   (fe_walker_write_grant),
      .spare_walker_slot_kind  (spare_walker_slot_kind),
      .spare_walker_slot_error (spare_walker_slot_error),
      .spare_walker_action_error(spare_walker_action_error),
      .stage_walker_status     (stage_walker_status),
      .walker_walk_token       (walker_walk_token),
      .walker_walk_control     (walker_walk_control),
      .walker_walk_bound       (walker_walk_bound),
      .walker_alloc_settle     (walker_alloc_settle),
      .walker_alloc_cancel     (walker_alloc_cancel),
      .walker_alloc_grace_end  (walker_alloc_grace_end),
      .alloc_walker_retry_ready(alloc_walker_retry_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Reporting

  int unsigned failures = 0;

  task automatic fail(input string why);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 20) $display("error at cycle %0d: %s", cycle, why);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Pulses: each is due in exactly the cycles the model names

  typedef enum int {
    PulseStart,
    PulseDrop,
    PulseSettle,
    PulseCancel,
    PulseGraceEnd,
    PulseDone,
    Pulses
  } pulse_e;

  bit due[Pulses][int unsigned];
  int unsigned pulses_seen[Pulses];

  function automatic void expect_pulse(pulse_e pulse, int unsigned at);
    due[pulse][at] = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      logic [Pulses-1:0] seen;
      seen[PulseStart] = walker_walk_control.start;
      seen[PulseDrop] = walker_walk_control.drop;
      seen[PulseSettle] = walker_alloc_settle;
      seen[PulseCancel] = walker_alloc_cancel;
      seen[PulseGraceEnd] = walker_alloc_grace_end;
      seen[PulseDone] = walker_cp_done;
      for (int pulse = 0; pulse < Pulses; pulse++) begin
        if (seen[pulse] != due[pulse].exists(cycle)) begin
          fail($sformatf("%s %s", pulse_e'(pulse), seen[pulse] ? "pulsed when not due" : "missing"));
        end
        if (seen[pulse]) pulses_seen[pulse]++;
        if (due[pulse].exists(cycle)) due[pulse].delete(cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bounds model: integer arithmetic on the family's width, then placed in key space

  typedef struct {
    logic [KeyWidth-1:0] low;
    logic [KeyWidth-1:0] high;
    logic top;
  } bounds_t;

  function automatic bounds_t model_bounds(logic family, logic [KeyWidth-1:0] address,
                                           int unsigned length);
    bounds_t bounds;
    if (family == FamilyIpv4) begin
      logic [32:0] low;
      logic [32:0] high;
      low = {1'b0, address[127:96]};
      low = (low >> (32 - length)) << (32 - length);
      high = low + (33'd1 << (32 - length));
      bounds.low = {low[31:0], 96'd0};
      bounds.top = high[32];
      bounds.high = high[32] ? {32'hFFFF_FFFF, 96'd0} : {high[31:0], 96'd0};
    end else begin
      logic [128:0] low;
      logic [128:0] high;
      low = {1'b0, address};
      if (length == 0) low = '0;
      else low = (low >> (128 - length)) << (128 - length);
      high = low + (129'd1 << (128 - length));
      bounds.low = low[127:0];
      bounds.top = high[128];
      bounds.high = high[128] ? '1 : high[127:0];
    end
    return bounds;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Environment signals driven by the command thread

  int unsigned token_grant_cycle;
  int unsigned write_grant_cycle;
  int unsigned high_cycle;
  int unsigned longest_pass = 0;
  int unsigned token_grant_delay;
  int unsigned write_grant_delay;
  int unsigned passes_run = 0;
  int unsigned outcomes[5];
  int unsigned token_error_passes[4];

  typedef enum int {
    OutcomeDone,
    OutcomeRebuild,
    OutcomeEcc,
    OutcomeBad,
    OutcomeRetry
  } outcome_e;

  // Slot kinds after spare level 3: traffic, with the token pair where the pipeline puts it.
  // Error flags of the token pair follow the plan of the pass (bit 0 low slot, 1 high slot, 2 low
  // action, 3 high action), and other slots carry random errors.
  int unsigned high_due = 0;
  bit high_pending = 1'b0;
  logic [3:0] token_error_plan = '0;
  slot_kind_e kind_back1 = SlotIdle;
  slot_kind_e kind_back2 = SlotIdle;

  always @(negedge clk) begin
    kind_back2 = kind_back1;
    kind_back1 = spare_walker_slot_kind;
    if (high_pending && cycle == high_due) begin
      spare_walker_slot_kind = SlotTokenHigh;
      high_pending = 1'b0;
    end else if (high_pending && cycle + 1 == high_due) begin
      spare_walker_slot_kind = SlotTokenLow;
    end else begin
      case ($urandom % 4)
        0: spare_walker_slot_kind = SlotIdle;
        1: spare_walker_slot_kind = SlotLookup;
        2: spare_walker_slot_kind = SlotTableWrite;
        default: spare_walker_slot_kind = SlotScrub;
      endcase
    end
    case (spare_walker_slot_kind)
      SlotTokenLow: spare_walker_slot_error = token_error_plan[0];
      SlotTokenHigh: spare_walker_slot_error = token_error_plan[1];
      default: spare_walker_slot_error = ($urandom % 4 == 0);
    endcase
    case (kind_back2)
      SlotTokenLow: spare_walker_action_error = token_error_plan[2];
      SlotTokenHigh: spare_walker_action_error = token_error_plan[3];
      default: spare_walker_action_error = ($urandom % 4 == 0);
    endcase
  end

  // Random status bits on random stages, each set somewhere in the read pass
  function automatic walk_status_t status_of(outcome_e outcome, logic no_root);
    walk_status_t status;
    status = '0;
    case (outcome)
      OutcomeRebuild: begin
        if (no_root) status.no_root = 1'b1;
        else status.rebuild = 1'b1;
      end
      OutcomeEcc: status.ecc_abort = 1'b1;
      OutcomeBad: status.bad = 1'b1;
      OutcomeRetry: status.retry = 1'b1;
      default: ;
    endcase
    return status;
  endfunction

  // The expected verdict of a set of status bits, by priority
  function automatic outcome_e verdict_of(walk_status_t status, int unsigned length);
    if (status.ecc_abort) return OutcomeEcc;
    if (status.bad) return OutcomeBad;
    if (status.retry) return OutcomeRetry;
    if (status.rebuild || (status.no_root && length != 0)) return OutcomeRebuild;
    return OutcomeDone;
  endfunction

  function automatic logic [7:0] code_of(outcome_e outcome);
    case (outcome)
      OutcomeRebuild: return CplRebuildNeeded;
      OutcomeEcc: return CplEccAbort;
      OutcomeBad: return CplBadCommand;
      default: return CplDone;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Allocator ready after a failed pass. The command thread lowers ready after the cancel and
  // names the first cycle with ready high again, which this process then raises.

  logic ready_wait_open = 1'b0;
  int unsigned ready_cycle = 0;
  logic cancel_ready = 1'b0;
  logic force_cancel_ready = 1'b0;
  int unsigned held_commands = 0;
  int unsigned held_cycles = 0;
  int unsigned resets_in_wait = 0;

  // With ready_pulse_only set, ready is high in ready_cycle alone and low again after it
  logic ready_pulse_only = 1'b0;
  int unsigned retry_hold = 0;

  always @(negedge clk) begin
    if (ready_wait_open) begin
      alloc_walker_retry_ready = (cycle >= ready_cycle);
      if (cycle >= ready_cycle) ready_wait_open = 1'b0;
    end else if (ready_pulse_only && cycle == ready_cycle + 1) begin
      alloc_walker_retry_ready = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // One pass, from its start to its verdict. Returns the verdict the model expects.

  task automatic run_pass(input walk_command_t command, input bounds_t bounds,
                          input walk_status_t planned, input walk_status_t late,
                          input logic [3:0] token_errors, output outcome_e verdict);
    /*verilator no_inline_task*/
    int unsigned start_cycle;
    int unsigned grant_delay;
    int unsigned planned_stage[5];
    int unsigned planned_at[5];
    walk_status_t seen;
    logic [4:0] planned_bits;
    logic [4:0] late_bits;

    // Start (expected by the caller), then the token request in the next cycle
    while (!walker_walk_control.start) @(negedge clk);
    start_cycle = cycle;
    stage_walker_status = '0;
    if (walker_fe_token_valid) fail("token requested in the start cycle");
    @(negedge clk);
    if (!walker_fe_token_valid) fail("no token request after start");
    if (walker_fe_token.vrf != command.vrf || walker_fe_token.family != command.family)
      fail("token VRF or family");
    if (walker_fe_token.low_bound != bounds.low)
      fail($sformatf("low bound %h, expected %h", walker_fe_token.low_bound, bounds.low));
    if (walker_fe_token.high_bound != bounds.high || walker_fe_token.high_is_top != bounds.top)
      fail($sformatf("high bound %h top %0d, expected %h top %0d", walker_fe_token.high_bound,
                     walker_fe_token.high_is_top, bounds.high, bounds.top));

    // Broadcast token and level 0's bound view
    if (!walker_walk_token.valid || walker_walk_token.seq != command.seq
        || walker_walk_token.low_bound != bounds.low || walker_walk_token.high_bound != bounds.high
        || walker_walk_token.high_is_top != bounds.top || walker_walk_token.length != command.length
        || walker_walk_token.action != command.action
        || walker_walk_token.replacement_valid != command.replacement_valid
        || walker_walk_token.replacement_length != command.replacement_length
        || walker_walk_token.replacement_action != command.replacement_action
        || walker_walk_token.op != command.op)
      fail("broadcast token differs from the command");
    for (int b = 0; b < 2; b++) begin
      if (walker_walk_bound[b].present || walker_walk_bound[b].path != PathRead
          || walker_walk_bound[b].remembered_len != 0 || walker_walk_bound[b].placed
          || walker_walk_bound[b].node != 0)
        fail($sformatf("level 0 bound %0d fields", b));
    end
    if (walker_walk_bound[0].found != (bounds.low == 0)) fail("low bound found flag");
    if (walker_walk_bound[1].found != bounds.top) fail("high bound found flag");

    // Grant after a random delay, the request held until then
    grant_delay = $urandom % 5;
    token_grant_delay = grant_delay;
    repeat (grant_delay) begin
      @(negedge clk);
      if (!walker_fe_token_valid) fail("token request dropped before its grant");
    end
    fe_walker_token_grant = 1'b1;
    token_grant_cycle = cycle;
    @(negedge clk);
    fe_walker_token_grant = 1'b0;
    if (walker_fe_token_valid) fail("token request held after its grant");

    // The high slot leaves spare level 3 a fixed time after its launch
    high_cycle = token_grant_cycle + 1 + PipeDelay;
    high_due = high_cycle;
    high_pending = 1'b1;
    token_error_plan = token_errors;

    // Each planned bit is raised on a random stage at a random cycle up to the verdict, and each
    // late bit just after it, where the verdict must not see it
    planned_bits = planned;
    late_bits = late;
    for (int bit_index = 0; bit_index < 5; bit_index++) begin
      planned_stage[bit_index] = $urandom % (WalkStages + 1);
      planned_at[bit_index] = token_grant_cycle + 1 + $urandom % (PipeDelay + VerdictDelay);
      if ($urandom % 4 == 0) planned_at[bit_index] = high_cycle + VerdictDelay;
    end
    seen = '0;
    while (cycle <= high_cycle + VerdictDelay + 1) begin
      // The allocator's ready in the cancel cycle must be ignored, so it is random there
      cancel_ready = force_cancel_ready || ($urandom % 2 == 0);
      alloc_walker_retry_ready = (cycle == high_cycle + VerdictDelay + 1) ? cancel_ready : 1'b0;
      for (int bit_index = 0; bit_index < 5; bit_index++) begin
        logic [4:0] one;
        one = 5'b1 << bit_index;
        if (planned_bits[bit_index] && cycle == planned_at[bit_index]) begin
          stage_walker_status[planned_stage[bit_index]] =
              stage_walker_status[planned_stage[bit_index]] | walk_status_t'(one);
        end
        if (late_bits[bit_index] && cycle == high_cycle + VerdictDelay + 1) begin
          stage_walker_status[planned_stage[bit_index]] =
              stage_walker_status[planned_stage[bit_index]] | walk_status_t'(one);
        end
      end
      if (cycle == high_cycle + VerdictDelay) begin
        for (int stage = 0; stage <= WalkStages; stage++) seen = seen | stage_walker_status[stage];
        verdict = verdict_of(seen, command.length);
        if (token_errors != '0) verdict = OutcomeEcc;
        if (verdict == OutcomeDone) begin
          expect_pulse(PulseSettle, cycle + 1);
        end else begin
          expect_pulse(PulseDrop, cycle + 1);
          expect_pulse(PulseCancel, cycle + 1);
          if (verdict != OutcomeRetry) expect_pulse(PulseDone, cycle + 1);
        end
      end
      if (walker_fe_write_valid) fail("write pair requested during the read pass");
      if (cycle > start_cycle + 1 && walker_fe_token_valid) fail("second token request");
      @(negedge clk);
    end
    token_error_plan = '0;
    passes_run++;
    outcomes[verdict]++;
    if (token_errors != '0 && seen == '0) begin
      for (int kind = 0; kind < 4; kind++) if (token_errors[kind]) token_error_passes[kind]++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // One command: random passes ending in a random verdict

  // A command that follows a failed pass may come at once, in the cycle after the completion, and
  // its pass starts only in the cycle after the allocator's ready. A failed final pass leaves ready
  // low for ready_delay cycles after its cancel.
  task automatic run_command(input walk_command_t command, input int unsigned retries,
                             input outcome_e final_outcome, input logic at_once,
                             input int unsigned ready_delay);
    /*verilator no_inline_task*/
    bounds_t bounds;
    outcome_e verdict;
    int unsigned accept_cycle;
    int unsigned start_cycle;
    int unsigned pass_count;
    logic no_root;
    bounds = model_bounds(command.family, command.address, command.length);

    if (!at_once) @(negedge clk);
    cp_walker_valid = 1'b1;
    cp_walker_command = command;
    accept_cycle = cycle;
    start_cycle = accept_cycle + 2;
    if (ready_cycle + 1 > start_cycle) start_cycle = ready_cycle + 1;
    expect_pulse(PulseStart, start_cycle);
    @(negedge clk);
    cp_walker_valid = 1'b0;
    cp_walker_command = '0;

    // Nothing of the pass before the allocator is ready
    if (start_cycle > accept_cycle + 2) begin
      held_commands++;
      held_cycles += start_cycle - accept_cycle - 2;
    end
    while (cycle < start_cycle) begin
      if (walker_walk_control.start || walker_fe_token_valid || walker_fe_write_valid
          || walker_alloc_settle || walker_alloc_cancel) begin
        fail($sformatf("pass activity %0d cycles before the allocator's ready",
                       ready_cycle + 1 - cycle));
      end
      @(negedge clk);
    end

    pass_count = 0;
    forever begin
      walk_status_t planned;
      walk_status_t late;
      logic [3:0] token_errors;
      outcome_e outcome;
      outcome = (pass_count < retries) ? OutcomeRetry : final_outcome;
      no_root = ($urandom % 2 == 0);
      planned = status_of(outcome, no_root);
      // Lower-priority bits on top of the outcome never change it
      if (outcome == OutcomeEcc && $urandom % 2 == 0) planned.bad = 1'b1;
      if (outcome inside {OutcomeEcc, OutcomeBad} && $urandom % 2 == 0) planned.retry = 1'b1;
      if (outcome != OutcomeDone && $urandom % 2 == 0) planned.rebuild = 1'b1;
      // A /0 route ignores no_root, so a done pass of one may carry it
      if (outcome == OutcomeDone && command.length == 0 && $urandom % 2 == 0) planned.no_root = 1;
      late = '0;
      if ($urandom % 3 == 0) late = walk_status_t'(5'b1 << ($urandom % 5));
      // Half the ECC aborts come from the token slots alone, with no stage status at all. The
      // kind with the fewest such aborts so far goes next, so that each gets its share with
      // every seed.
      token_errors = '0;
      if (outcome == OutcomeEcc && $urandom % 2 == 0) begin
        int unsigned fewest = 0;
        foreach (token_error_passes[kind]) begin
          if (token_error_passes[kind] < token_error_passes[fewest]) fewest = kind;
        end
        planned = '0;
        token_errors = 4'b1 << fewest;
        if ($urandom % 4 == 0) token_errors = token_errors | 4'($urandom);
      end
      run_pass(command, bounds, planned, late, token_errors, verdict);
      pass_count++;

      if (verdict == OutcomeRetry) begin
        int unsigned wait_cycles;
        // Allocator not ready for a while, then ready; the rerun starts in the next cycle
        wait_cycles = (retry_hold != 0) ? retry_hold : $urandom % 6;
        alloc_walker_retry_ready = 1'b0;
        while (cycle < high_cycle + VerdictDelay + 2 + wait_cycles) @(negedge clk);
        alloc_walker_retry_ready = 1'b1;
        expect_pulse(PulseStart, cycle + 1);
        @(negedge clk);
        alloc_walker_retry_ready = 1'b0;
        continue;
      end

      if (verdict == OutcomeDone) begin
        int unsigned grant_delay;
        // Settle, then the write request in the next cycle, held until its grant
        while (cycle < high_cycle + VerdictDelay + 2) @(negedge clk);
        if (!walker_fe_write_valid) fail("no write request after settle");
        grant_delay = ($urandom % 3 == 0) ? 0 : $urandom % 6;
        write_grant_delay = grant_delay;
        repeat (grant_delay) begin
          @(negedge clk);
          if (!walker_fe_write_valid) fail("write request dropped before its grant");
        end
        fe_walker_write_grant = 1'b1;
        write_grant_cycle = cycle;
        expect_pulse(PulseGraceEnd, cycle + LookupLatency + 1);
        expect_pulse(PulseDone, cycle + LookupLatency + 1);
        @(negedge clk);
        fe_walker_write_grant = 1'b0;
        if (walker_fe_write_valid) fail("write request held after its grant");
        while (cycle <= write_grant_cycle + LookupLatency + 1) begin
          if (walker_fe_write_valid || walker_fe_token_valid) fail("request after the write pair");
          if (cycle == write_grant_cycle + LookupLatency + 1) begin
            if (walker_cp_status != CplDone) fail("done pass completed with a failure status");
          end
          @(negedge clk);
        end
        // Pass length as the scheduler would grant, one cycle after each request is seen
        if (pass_count == 1 && start_cycle == accept_cycle + 2) begin
          int unsigned pass_length;
          pass_length = write_grant_cycle + LookupLatency + 1 - accept_cycle - token_grant_delay
              - write_grant_delay + 2;
          if (pass_length > longest_pass) longest_pass = pass_length;
        end
      end else begin
        if (walker_cp_status != code_of(verdict)) begin
          fail($sformatf("status %0d, expected %0d", walker_cp_status, code_of(verdict)));
        end
        // Allocator busy after the cancel, whatever its ready said in the cancel cycle
        ready_cycle = cycle + ready_delay;
        alloc_walker_retry_ready = (ready_delay == 0);
        ready_wait_open = (ready_delay != 0);
      end
      break;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset while the walker waits for the allocator

  task automatic expect_no_activity(input int unsigned cycles, input string what);
    /*verilator no_inline_task*/
    repeat (cycles) begin
      if (walker_walk_control.start || walker_fe_token_valid || walker_fe_write_valid
          || walker_alloc_settle || walker_alloc_cancel || walker_cp_done) begin
        fail($sformatf("pass activity %s", what));
      end
      @(negedge clk);
    end
  endtask

  // The allocator shares the walker's reset, so after it no earlier cancel is waited for
  task automatic apply_reset();
    /*verilator no_inline_task*/
    ready_wait_open = 1'b0;
    ready_pulse_only = 1'b0;
    ready_cycle = 0;
    alloc_walker_retry_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (walker_walk_control.start || walker_fe_token_valid || walker_alloc_cancel
        || walker_cp_done || walker_walk_token.valid) begin
      fail("walker outputs active in reset");
    end
    rst_n = 1'b1;
    expect_no_activity(3, "after reset");
  endtask

  // A retried pass whose rerun waits for ready, cut off by a reset
  task automatic reset_in_retry_wait(input int unsigned wait_cycles);
    /*verilator no_inline_task*/
    walk_command_t command;
    bounds_t bounds;
    outcome_e verdict;
    command = random_command(0);
    bounds = model_bounds(command.family, command.address, command.length);
    @(negedge clk);
    cp_walker_valid = 1'b1;
    cp_walker_command = command;
    expect_pulse(PulseStart, cycle + 2);
    @(negedge clk);
    cp_walker_valid = 1'b0;
    cp_walker_command = '0;
    run_pass(command, bounds, status_of(OutcomeRetry, 1'b0), '0, '0, verdict);
    if (verdict != OutcomeRetry) fail("reset case: first pass did not retry");
    alloc_walker_retry_ready = 1'b0;
    expect_no_activity(wait_cycles, "while a retry waits for ready");
    apply_reset();
  endtask

  // Prefix lengths with the family's edge cases drawn often
  function automatic walk_command_t random_command(int unsigned seq);
    walk_command_t command;
    command.op = walk_op_e'($urandom % 3);
    command.seq = seq;
    command.vrf = $urandom;
    command.family = $urandom % 2;
    for (int word = 0; word < 4; word++) command.address[32*word+:32] = $urandom;
    if (command.family == FamilyIpv4) begin
      case ($urandom % 6)
        0: command.length = 0;
        1: command.length = 32;
        2: command.length = 1;
        default: command.length = $urandom % 33;
      endcase
      command.address[95:0] = '0;
    end else begin
      case ($urandom % 6)
        0: command.length = 0;
        1: command.length = 128;
        2: command.length = 64;
        default: command.length = $urandom % 129;
      endcase
    end
    // Prefixes at the top of space, so that hb = 2^W
    if ($urandom % 5 == 0) command.address = '1;
    if (command.family == FamilyIpv4) command.address[95:0] = '0;
    command.action = $urandom;
    command.replacement_valid = $urandom % 2;
    command.replacement_length = $urandom;
    command.replacement_action = $urandom;
    return command;
  endfunction

  // A missing root does not fail a /0 route, so a planned rebuild needs a longer prefix
  function automatic walk_command_t failing_command(int unsigned seq);
    walk_command_t command;
    command = random_command(seq);
    if (command.length == 0) command.length = 1;
    return command;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test sequence

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cp_walker_valid = 1'b0;
    cp_walker_command = '0;
    fe_walker_token_grant = 1'b0;
    fe_walker_write_grant = 1'b0;
    spare_walker_slot_kind = SlotIdle;
    spare_walker_slot_error = 1'b0;
    spare_walker_action_error = 1'b0;
    stage_walker_status = '0;
    alloc_walker_retry_ready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Bound split corners, each passing done
    begin
      walk_command_t command;
      command = random_command(0);
      command.family = FamilyIpv4;
      command.length = 0;
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.length = 32;
      command.address = {32'hFFFF_FFFF, 96'd0};
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.address = {32'h0A01_0203, 96'd0};
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.length = 8;
      command.address = {32'h0AFF_FFFF, 96'd0};
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.family = FamilyIpv6;
      command.length = 0;
      command.address = '1;
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.length = 128;
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.address = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
      run_command(command, 0, OutcomeDone, 1'b0, 0);
      command.length = 1;
      command.address = {1'b1, 127'd5};
      run_command(command, 0, OutcomeDone, 1'b0, 0);
    end

    // Each failed verdict followed at once by the next command, with ready high in the cancel
    // cycle and then low for 40 cycles
    begin
      outcome_e failed[3];
      failed = '{OutcomeRebuild, OutcomeEcc, OutcomeBad};
      force_cancel_ready = 1'b1;
      foreach (failed[index]) begin
        int unsigned held_before;
        run_command(failing_command(0), 0, failed[index], 1'b0, 40);
        held_before = held_cycles;
        run_command(random_command(0), 0, OutcomeDone, 1'b1, 0);
        if (held_cycles - held_before != 39) begin
          fail($sformatf("command after %s held %0d cycles, expected 39", failed[index].name(),
                         held_cycles - held_before));
        end
      end
      force_cancel_ready = 1'b0;
    end

    // Random commands and outcomes, with retries, the next command often at once after the last
    for (int n = 0; n < Commands; n++) begin
      outcome_e final_outcome;
      int unsigned retries;
      int unsigned ready_delay;
      logic at_once;
      final_outcome = outcome_e'($urandom % 4);
      if ($urandom % 2 == 0) final_outcome = OutcomeDone;
      retries = ($urandom % 4 == 0) ? 1 + $urandom % 3 : 0;
      ready_delay = ($urandom % 4 == 0) ? 10 + $urandom % 30 : $urandom % 4;
      at_once = ($urandom % 2 == 0);
      if (!at_once && $urandom % 3 == 0) repeat ($urandom % 5) @(negedge clk);
      run_command(random_command(n + 1), retries, final_outcome, at_once, ready_delay);
    end

    // Ready low for a long time after a cancel, as in a parked-page reclaim or a purge of a full
    // recycle FIFO: a retry, then a stale answer whose rerun fails and a command at once after it
    begin
      int unsigned held_before;
      force_cancel_ready = 1'b1;
      retry_hold = LongWait;
      run_command(random_command(0), 1, OutcomeDone, 1'b0, 0);
      retry_hold = 0;
      run_command(random_command(0), 1, OutcomeEcc, 1'b0, LongWait);
      held_before = held_cycles;
      run_command(random_command(0), 0, OutcomeDone, 1'b1, 0);
      if (held_cycles - held_before != LongWait - 1) begin
        fail($sformatf("command after a long wait held %0d cycles, expected %0d",
                       held_cycles - held_before, LongWait - 1));
      end
      force_cancel_ready = 1'b0;
    end

    // One cycle of ready closes the wait. A command already waiting starts after that cycle, and
    // one that comes later starts at once although ready is low again.
    begin
      int unsigned held_before;
      ready_pulse_only = 1'b1;
      run_command(failing_command(0), 0, OutcomeRebuild, 1'b0, 20);
      held_before = held_cycles;
      run_command(random_command(0), 0, OutcomeDone, 1'b1, 0);
      if (held_cycles - held_before != 19) begin
        fail($sformatf("command waiting for a ready pulse held %0d cycles, expected 19",
                       held_cycles - held_before));
      end
      run_command(random_command(0), 0, OutcomeBad, 1'b0, 20);
      expect_no_activity(30, "between a failed pass and the next command");
      if (alloc_walker_retry_ready) fail("ready not low again after its pulse");
      held_before = held_cycles;
      run_command(random_command(0), 0, OutcomeDone, 1'b0, 0);
      if (held_cycles != held_before) fail("command after the ready pulse was held");
      ready_pulse_only = 1'b0;
    end

    // Reset in the wait after a failed pass and in a retry's wait. After the reset a command
    // starts two cycles after its handover with ready low all the time.
    begin
      int unsigned held_before;
      run_command(failing_command(0), 0, OutcomeRebuild, 1'b0, LongWait);
      expect_no_activity(100, "while the next command waits for ready");
      apply_reset();
      held_before = held_cycles;
      run_command(random_command(0), 0, OutcomeDone, 1'b0, 0);
      reset_in_retry_wait(100);
      run_command(random_command(0), 0, OutcomeDone, 1'b0, 0);
      if (held_cycles != held_before) fail("command after a reset waited for ready");
      resets_in_wait += 2;
      alloc_walker_retry_ready = 1'b1;
    end

    repeat (20) @(negedge clk);
    foreach (due[pulse]) begin
      if (due[pulse].size() != 0) fail($sformatf("%s still due", pulse_e'(pulse)));
    end
    $display("%0d passes: %0d done, %0d rebuild, %0d ECC, %0d bad, %0d retry", passes_run,
             outcomes[OutcomeDone], outcomes[OutcomeRebuild], outcomes[OutcomeEcc],
             outcomes[OutcomeBad], outcomes[OutcomeRetry]);
    $display("longest done pass with no retry: %0d cycles from command to completion",
             longest_pass);
    $display("%0d commands after a failed pass held for the allocator's ready, %0d cycles in all",
             held_commands, held_cycles);
    if (held_commands < 20) fail("too few commands held for the allocator's ready");
    $display("%0d resets while the walker waited for the allocator's ready", resets_in_wait);
    if (longest_pass == 0 || longest_pass >= CommandRate) begin
      fail($sformatf("pass of %0d cycles does not fit the command rate of %0d", longest_pass,
                     CommandRate));
    end
    $display("ECC aborts from token errors alone: low slot %0d, high slot %0d, low action %0d, high action %0d",
             token_error_passes[0], token_error_passes[1], token_error_passes[2],
             token_error_passes[3]);
    foreach (token_error_passes[kind]) begin
      if (token_error_passes[kind] < 5) fail("too few ECC aborts from one kind of token error");
    end
    if (outcomes[OutcomeRetry] < 20 || outcomes[OutcomeEcc] < 20 || outcomes[OutcomeBad] < 20
        || outcomes[OutcomeRebuild] < 20 || outcomes[OutcomeDone] < 100) begin
      fail("too few passes of some verdict");
    end
    if (failures == 0) begin
      $display("TEST PASSED update_walker");
      $finish;
    end else begin
      $display("TEST FAILED update_walker: %0d mismatches", failures);
      $fatal(1);
    end
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED update_walker: watchdog");
    $fatal(1);
  end

endmodule
