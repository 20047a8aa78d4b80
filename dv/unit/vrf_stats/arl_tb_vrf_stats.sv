// Per-VRF counters against a model of the counting and snapshot rules
module arl_tb_vrf_stats;

  // The model keeps plain integer counters and the reset also clears testbench state
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off SYNCASYNCNET */

  import arl_pkg::*;
  import arl_stats_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Vrfs = 4096;
  localparam int unsigned SnapshotLatency = 4;
  localparam int unsigned FreeSlotGap = 48;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Design
  slot_t tap_slot;
  stats_request_t regs_stats_request;
  stats_snapshot_t stats_regs_snapshot;
  logic init_done;
  ecc_event_t ecc_event;

  arl_vrf_stats u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_slot           (tap_slot),
      .regs_stats_request (regs_stats_request),
      .stats_regs_snapshot(stats_regs_snapshot),
      .init_done          (init_done),
      .ecc_event          (ecc_event)
  );

  // Failure reporting
  int unsigned errors;
  string first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    if (errors < 10) $display("error: %s", why);
    errors++;
  endfunction

  // Model: counts since the last clear, the coalescing buffer and the pending request
  longint unsigned model_lookups[Vrfs];
  longint unsigned model_defaults[Vrfs];
  logic park_valid;
  int unsigned park_vrf;
  logic pending;
  int unsigned pending_vrf;
  logic pending_clear;
  int unsigned pending_wait;

  typedef struct {
    longint unsigned lookups;
    longint unsigned defaults;
    logic check_counts;
    logic uncorrectable;
    int unsigned vrf;
  } expected_t;

  expected_t expected[int unsigned];
  logic expect_uncorrectable[int unsigned];
  logic counts_spoiled[int unsigned];

  // Coverage
  int unsigned cycle;
  int unsigned snapshots_checked;
  int unsigned clears;
  int unsigned takes_waited;
  int unsigned max_wait;
  int unsigned takes_absorbing;
  int unsigned merges;
  int unsigned forwards;
  int unsigned lookups_driven;
  int unsigned expected_corrected;
  int unsigned seen_corrected;
  int unsigned expected_uncorrectable;
  int unsigned seen_uncorrectable;
  int unsigned errored_forwards;

  always @(posedge clk) begin
    if (rst_n && ecc_event.corrected) seen_corrected <= seen_corrected + 1;
    if (rst_n && ecc_event.uncorrectable) seen_uncorrectable <= seen_uncorrectable + 1;
    if (rst_n && u_dut.op_a.valid && (|u_dut.forward_a)) forwards <= forwards + 1;
    if (rst_n && u_dut.op_a.valid && (|u_dut.forward_a)
        && (u_dut.ram_corrected_a || u_dut.ram_uncorrectable_a)) begin
      errored_forwards <= errored_forwards + 1;
    end
  end

  function automatic void model_reset();
    foreach (model_lookups[vrf]) begin
      model_lookups[vrf]  = 0;
      model_defaults[vrf] = 0;
    end
    park_valid = 1'b0;
    pending = 1'b0;
    pending_wait = 0;
    expected.delete();
    expect_uncorrectable.delete();
    counts_spoiled.delete();
  endfunction

  // A read-modify-write that reads the RAM word of the VRF uses up an injected error. Later
  // operations in flight take the forwarded word, and the write-back carries fresh check bits.
  function automatic logic read_word(input int unsigned vrf);
    if (!expect_uncorrectable.exists(vrf)) return 1'b0;
    expect_uncorrectable.delete(vrf);
    return 1'b1;
  endfunction

  // An uncorrectable word is written back as decoded, so the counts stay wrong until a clear
  function automatic void count_word(input int unsigned vrf);
    if (read_word(vrf)) counts_spoiled[vrf] = 1'b1;
  endfunction

  // One cycle: check the snapshot port, drive the tap and a request, and advance the model
  task automatic step(input slot_t slot, input logic request, input int unsigned request_vrf,
                      input logic request_clear);
    logic lookup;
    logic default_hit;
    logic take;
    @(negedge clk);
    cycle++;

    if (stats_regs_snapshot.valid) begin
      if (!expected.exists(cycle)) begin
        fail($sformatf("cycle %0d: snapshot not expected", cycle));
      end else if (expected[cycle].uncorrectable) begin
        if (!stats_regs_snapshot.uncorrectable) begin
          fail($sformatf("cycle %0d: uncorrectable word not flagged", cycle));
        end
      end else begin
        if (stats_regs_snapshot.uncorrectable) begin
          fail($sformatf("cycle %0d: snapshot flagged uncorrectable", cycle));
        end
        if (expected[cycle].check_counts
            && (stats_regs_snapshot.counters.lookups !== expected[cycle].lookups
            || stats_regs_snapshot.counters.default_hits !== expected[cycle].defaults)) begin
          fail($sformatf(
               "cycle %0d: VRF %0d snapshot %0d/%0d, expected %0d/%0d",
               cycle,
               expected[cycle].vrf,
               stats_regs_snapshot.counters.lookups,
               stats_regs_snapshot.counters.default_hits,
               expected[cycle].lookups,
               expected[cycle].defaults
               ));
        end
      end
      snapshots_checked++;
    end else if (expected.exists(cycle)) begin
      fail($sformatf("cycle %0d: snapshot of VRF %0d missing", cycle, expected[cycle].vrf));
    end
    expected.delete(cycle);

    tap_slot = slot;
    regs_stats_request = '0;
    if (request) begin
      if (pending) fail("testbench requested while a request is pending");
      regs_stats_request.valid = 1'b1;
      regs_stats_request.vrf   = VrfWidth'(request_vrf);
      regs_stats_request.clear = request_clear;
    end

    lookup = slot.kind == SlotLookup;
    default_hit = slot.default_hit && !slot.error;
    if (lookup) lookups_driven++;

    // A request is taken when the buffer is empty, the slot is not a lookup, or the parked
    // increment is of the requested VRF. The lookup of that cycle is counted after the snapshot.
    take = pending && (!lookup || !park_valid || park_vrf == pending_vrf);
    if (take) begin
      expected_t entry;
      entry.vrf = pending_vrf;
      entry.lookups = model_lookups[pending_vrf];
      entry.defaults = model_defaults[pending_vrf];
      entry.uncorrectable = read_word(pending_vrf);
      entry.check_counts = !counts_spoiled.exists(pending_vrf);
      expected[cycle+SnapshotLatency] = entry;
      if (entry.uncorrectable) counts_spoiled[pending_vrf] = 1'b1;
      if (pending_clear) begin
        model_lookups[pending_vrf]  = 0;
        model_defaults[pending_vrf] = 0;
        counts_spoiled.delete(pending_vrf);
        clears++;
      end
      if (park_valid && park_vrf == pending_vrf) begin
        park_valid = 1'b0;
        takes_absorbing++;
      end
      if (lookup) begin
        park_valid = 1'b1;
        park_vrf   = slot.vrf;
      end
      if (pending_wait != 0) takes_waited++;
      if (pending_wait > max_wait) max_wait = pending_wait;
      pending = 1'b0;
    end else begin
      if (pending) pending_wait++;
      if (lookup && park_valid && park_vrf == slot.vrf) begin
        park_valid = 1'b0;
        merges++;
      end else if (!lookup) begin
        if (park_valid) count_word(park_vrf);
        park_valid = 1'b0;
      end
      if (lookup) count_word(slot.vrf);
    end
    if (lookup) begin
      model_lookups[slot.vrf]++;
      if (default_hit) model_defaults[slot.vrf]++;
    end
    if (request) begin
      pending = 1'b1;
      pending_vrf = request_vrf;
      pending_clear = request_clear;
      pending_wait = 0;
    end
  endtask

  // Slots at the tap
  function automatic slot_t lookup_slot(input int unsigned vrf);
    slot_t slot;
    slot = '0;
    slot.kind = SlotLookup;
    slot.vrf = VrfWidth'(vrf);
    slot.family = 1'($urandom());
    slot.key = {$urandom(), $urandom(), $urandom(), $urandom()};
    slot.hash = 16'($urandom());
    slot.tag = 16'($urandom());
    slot.next_level = LevelNone;
    slot.match_len = 8'($urandom());
    slot.matched = 1'($urandom());
    slot.default_hit = ($urandom_range(0, 2) == 0);
    slot.error = ($urandom_range(0, 9) == 0);
    return slot;
  endfunction

  function automatic slot_t other_slot();
    slot_t slot;
    slot = lookup_slot($urandom_range(0, Vrfs - 1));
    slot.kind = slot_kind_e'($urandom_range(0, 7));
    if (slot.kind == SlotLookup) slot.kind = SlotIdle;
    return slot;
  endfunction

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step('0, 1'b0, 0, 1'b0);
  endtask

  // Traffic with a request now and then; every FreeSlotGap slots at least one is not a lookup
  int unsigned since_free;

  task automatic traffic(input int unsigned cycles, input int unsigned vrf_low,
                         input int unsigned vrf_high, input int unsigned lookup_percent,
                         input int unsigned request_percent, input int unsigned clear_percent);
    for (int unsigned index = 0; index < cycles; index++) begin
      slot_t slot;
      logic request;
      int unsigned request_vrf;
      if (since_free + 1 >= FreeSlotGap || $urandom_range(1, 100) > lookup_percent) begin
        slot = other_slot();
        since_free = 0;
      end else begin
        slot = lookup_slot($urandom_range(vrf_low, vrf_high));
        since_free++;
      end
      request = !pending && ($urandom_range(1, 100) <= request_percent);
      request_vrf = $urandom_range(vrf_low, vrf_high);
      step(slot, request, request_vrf, $urandom_range(1, 100) <= clear_percent);
    end
  endtask

  task automatic drain();
    while (pending) idle(1);
    idle(SnapshotLatency + 2);
  endtask

  // Snapshot of one VRF with no traffic
  task automatic snapshot(input int unsigned vrf, input logic clear);
    drain();
    step('0, 1'b1, vrf, clear);
    drain();
  endtask

  // Backdoor flip of one or two bits of the VRF's current word
  task automatic inject(input int unsigned vrf, input logic twice);
    int unsigned first;
    first = $urandom_range(0, 62);
    if (u_dut.copy_current_q[vrf]) begin
      u_dut.g_copy[1].u_counter_ram.gen_behavioral.mem[vrf][first] ^= 1'b1;
      if (twice) u_dut.g_copy[1].u_counter_ram.gen_behavioral.mem[vrf][first+1] ^= 1'b1;
    end else begin
      u_dut.g_copy[0].u_counter_ram.gen_behavioral.mem[vrf][first] ^= 1'b1;
      if (twice) u_dut.g_copy[0].u_counter_ram.gen_behavioral.mem[vrf][first+1] ^= 1'b1;
    end
  endtask

  task automatic wait_init();
    while (!init_done) begin
      @(negedge clk);
      cycle++;
      tap_slot = '0;
      regs_stats_request = '0;
    end
  endtask

  // Test sequence
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    snapshots_checked = 0;
    clears = 0;
    takes_waited = 0;
    max_wait = 0;
    takes_absorbing = 0;
    merges = 0;
    forwards = 0;
    lookups_driven = 0;
    expected_corrected = 0;
    seen_corrected = 0;
    expected_uncorrectable = 0;
    seen_uncorrectable = 0;
    errored_forwards = 0;
    since_free = 0;
    model_reset();
    tap_slot = '0;
    regs_stats_request = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait_init();
    idle(2);

    // Counters start at zero after init
    for (int unsigned index = 0; index < 16; index++) snapshot($urandom_range(0, Vrfs - 1), 1'b0);
    snapshot(0, 1'b0);
    snapshot(Vrfs - 1, 1'b0);

    // Full rate on one VRF, with snapshots and clears while it counts
    traffic(3000, 7, 7, 100, 20, 30);
    drain();
    snapshot(7, 1'b0);

    // Full rate over a few VRFs, so neighbours in the pipeline share a VRF
    traffic(4000, 100, 103, 100, 25, 20);
    drain();

    // Full rate over every VRF, and mixed slot kinds
    traffic(6000, 0, Vrfs - 1, 100, 10, 10);
    traffic(4000, 0, Vrfs - 1, 70, 10, 10);
    traffic(3000, 2000, 2015, 90, 30, 30);
    drain();

    // Snapshot cycles with nothing parked, then one waiting behind a parked increment
    for (int unsigned round = 0; round < 50; round++) begin
      int unsigned first_vrf;
      int unsigned second_vrf;
      first_vrf  = $urandom_range(0, Vrfs - 1);
      second_vrf = $urandom_range(0, Vrfs - 1);
      step(lookup_slot($urandom_range(0, Vrfs - 1)), 1'b1, first_vrf, 1'b0);
      step(lookup_slot($urandom_range(0, Vrfs - 1)), 1'b0, 0, 1'b0);
      step(lookup_slot($urandom_range(0, Vrfs - 1)), 1'b1, second_vrf, 1'b0);
      for (int unsigned index = 0; index < 20; index++) begin
        step(lookup_slot($urandom_range(0, Vrfs - 1)), 1'b0, 0, 1'b0);
      end
      step(other_slot(), 1'b0, 0, 1'b0);
      drain();
    end

    // Corrected and uncorrectable words
    for (int unsigned index = 0; index < 20; index++) begin
      int unsigned vrf;
      vrf = $urandom_range(0, Vrfs - 1);
      drain();
      inject(vrf, index % 2 == 1);
      if (index % 2 == 1) begin
        expect_uncorrectable[vrf] = 1'b1;
        expected_uncorrectable++;
        snapshot(vrf, 1'b1);
      end else begin
        expected_corrected++;
        snapshot(vrf, 1'b0);
      end
      snapshot(vrf, 1'b0);
    end

    // Errored words read again by forwarded operations of the same VRF
    for (int unsigned round = 0; round < 32; round++) begin
      int unsigned vrf;
      int unsigned burst;
      logic twice;
      logic snapshot_behind;
      int unsigned corrected_before;
      int unsigned uncorrectable_before;
      vrf = $urandom_range(0, Vrfs - 1);
      twice = round[0];
      burst = 1 + round[2:1];
      snapshot_behind = round[3];
      drain();
      corrected_before = seen_corrected;
      uncorrectable_before = seen_uncorrectable;
      inject(vrf, twice);
      if (twice) begin
        expect_uncorrectable[vrf] = 1'b1;
        expected_uncorrectable++;
      end else begin
        expected_corrected++;
      end

      // Back-to-back lookups, and the snapshot in the cycle after the last one
      for (int unsigned index = 0; index < burst; index++) begin
        step(lookup_slot(vrf), snapshot_behind && index == burst - 1, vrf, twice);
      end
      step(other_slot(), 1'b0, 0, 1'b0);
      drain();
      if (twice && !snapshot_behind) snapshot(vrf, 1'b1);
      snapshot(vrf, 1'b0);

      if (seen_corrected - corrected_before != (twice ? 0 : 1)
          || seen_uncorrectable - uncorrectable_before != (twice ? 1 : 0)) begin
        fail($sformatf(
             "VRF %0d, burst of %0d: %0d corrected, %0d uncorrectable events, expected %0d, %0d",
             vrf,
             burst,
             seen_corrected - corrected_before,
             seen_uncorrectable - uncorrectable_before,
             twice ? 0 : 1,
             twice ? 1 : 0
             ));
      end
    end

    // Reset in mid-traffic clears every counter
    traffic(500, 0, 63, 100, 10, 0);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init();
    idle(2);
    for (int unsigned vrf = 0; vrf < 64; vrf++) snapshot(vrf, 1'b0);
    traffic(2000, 0, 63, 100, 10, 10);
    drain();

    // Every VRF against the model
    for (int unsigned vrf = 0; vrf < Vrfs; vrf++) begin
      step('0, 1'b1, vrf, 1'b0);
      step('0, 1'b0, 0, 1'b0);
    end
    drain();

    // Results
    if (snapshots_checked < 5000) fail($sformatf("only %0d snapshots checked", snapshots_checked));
    if (clears < 200) fail($sformatf("only %0d clears", clears));
    if (takes_waited < 50) fail($sformatf("only %0d requests waited", takes_waited));
    if (takes_absorbing < 10)
      fail($sformatf("only %0d snapshots took a parked increment", takes_absorbing));
    if (merges < 100) fail($sformatf("only %0d parked increments merged", merges));
    if (forwards < 1000) fail($sformatf("only %0d forwarded words", forwards));
    if (errored_forwards < 24) begin
      fail($sformatf("only %0d forwarded words over an errored RAM word", errored_forwards));
    end
    if (max_wait >= FreeSlotGap) fail($sformatf("a request waited %0d cycles", max_wait));
    if (seen_corrected != expected_corrected) begin
      fail($sformatf("corrected events %0d, expected %0d", seen_corrected, expected_corrected));
    end
    if (seen_uncorrectable != expected_uncorrectable) begin
      fail($sformatf(
           "uncorrectable events %0d, expected %0d", seen_uncorrectable, expected_uncorrectable));
    end
    $display("vrf_stats: %0d lookups, %0d snapshots, %0d clears, %0d forwarded, %0d merged",
             lookups_driven, snapshots_checked, clears, forwards, merges);
    $display("vrf_stats: %0d requests waited (longest %0d cycles), %0d took a parked increment",
             takes_waited, max_wait, takes_absorbing);
    if (errors == 0) begin
      $display("TEST PASSED vrf_stats");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED vrf_stats: %s", first_error);
    end
  end

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "TEST FAILED vrf_stats: watchdog expired");
  end

endmodule
