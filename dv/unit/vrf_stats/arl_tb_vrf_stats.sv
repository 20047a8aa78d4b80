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
  localparam int unsigned Copies = 2;
  localparam int unsigned CodeWidth = ecc_code_width($bits(vrf_counters_t));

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
  ecc_event_t scrub_event;
  access_slot_t hold_stats_access;
  logic stats_hold_taken;

  arl_vrf_stats u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_slot           (tap_slot),
      .hold_stats_access  (hold_stats_access),
      .stats_hold_taken   (stats_hold_taken),
      .regs_stats_request (regs_stats_request),
      .stats_regs_snapshot(stats_regs_snapshot),
      .init_done          (init_done),
      .ecc_event          (ecc_event),
      .scrub_event        (scrub_event)
  );

  // Scrub hold between the tap and the statistics, as in the block. Nothing else takes a read,
  // and the scrubber's reports are not used.
  access_slot_t tap_access;
  logic hold_scrubber_taken;
  logic hold_scrubber_pass;

  assign tap_access = access_slot_of(tap_slot.kind, tap_slot.key[ScrubTargetWidth-1:0]);

  arl_scrub_hold u_hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_hold_target    (tap_access.target),
      .alloc_hold_taken   (1'b0),
      .stats_hold_taken   (stats_hold_taken),
      .hold_unit_access   (hold_stats_access),
      .hold_scrubber_taken(hold_scrubber_taken),
      .hold_scrubber_pass (hold_scrubber_pass)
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
  int unsigned last_take_wait;
  int unsigned last_take_cycle;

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
    /*verilator no_inline_task*/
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
      last_take_wait = pending_wait;
      last_take_cycle = cycle;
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
    // Scrub targets in the statistics tables come only from the scrub cases below, and the
    // allocator tables, whose reads nothing here takes, are never named
    if (slot.key[31:28] == UnitStats || slot.key[31:28] == UnitAlloc) begin
      slot.key[31:24] = ScrubTableNone;
    end
    return slot;
  endfunction

  function automatic slot_t scrub_slot(input logic [7:0] table_id, input int unsigned addr);
    slot_t slot;
    slot = '0;
    slot.kind = SlotScrub;
    slot.key[ScrubTargetWidth-1:0] = {table_id, TableWriteAddrWidth'(addr)};
    return slot;
  endfunction

  function automatic logic [7:0] copy_table(input int unsigned copy);
    return {UnitStats, 4'(MemStatsCopyFirst + 4'(copy))};
  endfunction

  task automatic idle(input int unsigned cycles);
    /*verilator no_inline_task*/
    repeat (cycles) step('0, 1'b0, 0, 1'b0);
  endtask

  // Traffic with a request now and then; every FreeSlotGap slots at least one is not a lookup
  int unsigned since_free;

  task automatic traffic(input int unsigned cycles, input int unsigned vrf_low,
                         input int unsigned vrf_high, input int unsigned lookup_percent,
                         input int unsigned request_percent, input int unsigned clear_percent);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    while (pending) idle(1);
    idle(SnapshotLatency + 2);
  endtask

  // Snapshot of one VRF with no traffic
  task automatic snapshot(input int unsigned vrf, input logic clear);
    /*verilator no_inline_task*/
    drain();
    step('0, 1'b1, vrf, clear);
    drain();
  endtask

  // Backdoor flip of one or two bits of the VRF's current word
  task automatic inject(input int unsigned vrf, input logic twice);
    /*verilator no_inline_task*/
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

  // Backdoor access to one word of one copy
  function automatic logic [CodeWidth-1:0] copy_word(input int unsigned copy,
                                                     input int unsigned vrf);
    if (copy == 0) return u_dut.g_copy[0].u_counter_ram.gen_behavioral.mem[vrf];
    return u_dut.g_copy[1].u_counter_ram.gen_behavioral.mem[vrf];
  endfunction

  task automatic set_copy_word(input int unsigned copy, input int unsigned vrf,
                               input logic [CodeWidth-1:0] word);
    /*verilator no_inline_task*/
    if (copy == 0) u_dut.g_copy[0].u_counter_ram.gen_behavioral.mem[vrf] = word;
    else u_dut.g_copy[1].u_counter_ram.gen_behavioral.mem[vrf] = word;
  endtask

  // Scrub events and scrub accesses seen at the ports
  ecc_event_t scrub_events[$];
  bit scrub_word_read[Copies][Vrfs];
  int unsigned scrub_reads;
  int unsigned scrub_writes;
  bit scrub_write_seen[Copies][Vrfs];

  always @(posedge clk) begin
    if (rst_n && (scrub_event.corrected || scrub_event.uncorrectable)) begin
      scrub_events.push_back(scrub_event);
    end
    if (rst_n && u_dut.g_copy[0].u_scrub_port.port_mem_read) begin
      scrub_word_read[0][u_dut.g_copy[0].u_scrub_port.port_mem_addr] = 1'b1;
      scrub_reads++;
    end
    if (rst_n && u_dut.g_copy[1].u_scrub_port.port_mem_read) begin
      scrub_word_read[1][u_dut.g_copy[1].u_scrub_port.port_mem_addr] = 1'b1;
      scrub_reads++;
    end
    if (rst_n && u_dut.g_copy[0].u_scrub_port.port_mem_write) begin
      scrub_write_seen[0][u_dut.g_copy[0].u_scrub_port.port_mem_addr] = 1'b1;
      scrub_writes++;
    end
    if (rst_n && u_dut.g_copy[1].u_scrub_port.port_mem_write) begin
      scrub_write_seen[1][u_dut.g_copy[1].u_scrub_port.port_mem_addr] = 1'b1;
      scrub_writes++;
    end
  end

  // Planted errors: copy, VRF, the clean and the planted word
  typedef struct {
    int unsigned copy;
    int unsigned vrf;
    logic twice;
    logic live;
    logic [CodeWidth-1:0] clean;
    logic [CodeWidth-1:0] planted;
  } plant_t;

  plant_t plants[$];

  task automatic plant(input int unsigned copy, input int unsigned vrf, input logic twice);
    /*verilator no_inline_task*/
    plant_t item;
    int unsigned first;
    first = $urandom_range(0, 62);
    item.copy = copy;
    item.vrf = vrf;
    item.twice = twice;
    item.live = u_dut.copy_current_q[vrf] == 1'(copy);
    item.clean = copy_word(copy, vrf);
    item.planted = item.clean;
    item.planted[first] ^= 1'b1;
    if (twice) item.planted[first+1] ^= 1'b1;
    set_copy_word(copy, vrf, item.planted);
    plants.push_back(item);
  endtask

  function automatic bit scrub_event_of(input ecc_event_t item, input int unsigned copy,
                                        input int unsigned vrf, input logic twice);
    return item.source == EccSourceScrub && item.table_id == table_id_t'(copy_table(copy))
        && item.addr == TableWriteAddrWidth'(vrf) && item.corrected == !twice
        && item.uncorrectable == twice;
  endfunction

  // Full lookup rate on traffic VRFs, with a scrub slot in every interval slots. Scrub slots
  // alternate between a read of the next word of the walk and an empty one, as the scrubber
  // sends them. Returns once the walk has named every word of both copies.
  task automatic scrub_walk(input int unsigned interval, input int unsigned vrf_low,
                            input int unsigned vrf_high, input int unsigned request_percent);
    /*verilator no_inline_task*/
    int unsigned position;
    bit gap;
    int unsigned slot_index;
    position = 0;
    gap = 1'b0;
    slot_index = 0;
    while (position < Copies * Vrfs || gap) begin
      slot_t slot;
      logic request;
      int unsigned request_vrf;
      if (slot_index % interval == interval - 1) begin
        if (gap) begin
          slot = scrub_slot(ScrubTableNone, 0);
        end else begin
          slot = scrub_slot(copy_table(position / Vrfs), position % Vrfs);
          position++;
        end
        gap = !gap;
      end else begin
        slot = lookup_slot($urandom_range(vrf_low, vrf_high));
      end
      request = !pending && ($urandom_range(1, 100) <= request_percent);
      request_vrf = $urandom_range(vrf_low, vrf_high);
      step(slot, request, request_vrf, $urandom_range(0, 3) == 0);
      slot_index++;
    end
  endtask

  // Planted errors in VRFs outside the traffic, a full walk at full lookup rate, then every
  // traffic VRF against the model
  task automatic scrub_case_walk();
    /*verilator no_inline_task*/
    int unsigned interval;
    int unsigned lookups_before;
    ecc_event_t residual[$];
    int unsigned residual_left;
    interval = 4;

    // The cases above leave errored words in copies that no longer hold their VRF's count. A
    // first walk writes the correctable ones back and finds the uncorrectable ones, which stay.
    drain();
    scrub_events.delete();
    scrub_walk(interval, 0, 1023, 0);
    drain();
    idle(8);
    residual = scrub_events;
    residual_left = 0;
    foreach (residual[index]) residual_left += int'(residual[index].uncorrectable);
    $display("scrub walk: %0d errored words left by earlier cases, %0d uncorrectable",
             residual.size(), residual_left);

    plants.delete();
    scrub_events.delete();
    foreach (scrub_word_read[copy, vrf]) scrub_word_read[copy][vrf] = 1'b0;
    scrub_reads = 0;
    for (int unsigned index = 0; index < 24; index++) begin
      int unsigned vrf;
      int unsigned copy;
      bit taken;
      do begin
        taken = 1'b0;
        vrf = $urandom_range(2048, Vrfs - 1);
        copy = $urandom_range(0, 1);
        foreach (plants[other]) if (plants[other].vrf == vrf) taken = 1'b1;
        foreach (residual[other]) if (int'(residual[other].addr) == vrf) taken = 1'b1;
      end while (taken);
      plant(copy, vrf, index % 4 == 3);
    end
    lookups_before = lookups_driven;
    scrub_walk(interval, 0, 1023, 0);
    drain();
    idle(8);

    // Every word was read in a slot left free by counting
    begin
      int unsigned missed = 0;
      foreach (scrub_word_read[copy, vrf]) if (!scrub_word_read[copy][vrf]) missed++;
      if (missed != 0) fail($sformatf("scrub walk at full rate left %0d words unread", missed));
    end
    if (lookups_driven - lookups_before < (interval - 1) * Copies * Vrfs * 2) begin
      fail("scrub walk ran below full lookup rate");
    end

    // One event per planted word, corrected words written back, uncorrectable ones left
    foreach (plants[index]) begin
      int unsigned found = 0;
      logic [CodeWidth-1:0] now;
      foreach (scrub_events[event_index]) begin
        if (scrub_event_of(scrub_events[event_index], plants[index].copy, plants[index].vrf,
                           plants[index].twice)) begin
          found++;
        end
      end
      if (found != 1) begin
        fail($sformatf("copy %0d VRF %0d: %0d scrub events for the planted word",
                       plants[index].copy, plants[index].vrf, found));
      end
      now = copy_word(plants[index].copy, plants[index].vrf);
      if (!plants[index].twice && now !== plants[index].clean) begin
        fail($sformatf("copy %0d VRF %0d: corrected word not written back",
                       plants[index].copy, plants[index].vrf));
      end
      // The copy that does not hold the VRF's counts is cleared, the other one is left
      if (plants[index].twice && plants[index].live && now !== plants[index].planted) begin
        fail($sformatf("copy %0d VRF %0d: uncorrectable live word was rewritten",
                       plants[index].copy, plants[index].vrf));
      end
      if (plants[index].twice && !plants[index].live && now !== zero_code) begin
        fail($sformatf("copy %0d VRF %0d: uncorrectable dead word was not cleared",
                       plants[index].copy, plants[index].vrf));
      end
      if (plants[index].twice) set_copy_word(plants[index].copy, plants[index].vrf,
                                             plants[index].clean);
    end
    residual_left = 0;
    foreach (residual[index]) begin
      int unsigned found = 0;
      int unsigned left;
      // The first walk cleared every uncorrectable word in a copy without its VRF's counts
      left = int'(residual[index].uncorrectable && u_dut.copy_current_q[residual[index].addr]
          == 1'(residual[index].table_id.mem - MemStatsCopyFirst));
      residual_left += left;
      foreach (scrub_events[event_index]) begin
        if (scrub_events[event_index].table_id == residual[index].table_id
            && scrub_events[event_index].addr == residual[index].addr) begin
          found++;
        end
      end
      if (found != left) begin
        fail($sformatf("table %h word %0d: %0d events on the second walk", residual[index].table_id,
                       residual[index].addr, found));
      end
    end
    if (scrub_events.size() != plants.size() + residual_left) begin
      fail($sformatf("%0d scrub events for %0d planted and %0d left words", scrub_events.size(),
                     plants.size(), residual_left));
    end
    $display("scrub walk: %0d reads at one scrub slot in %0d, %0d events, %0d write-backs",
             scrub_reads, interval, scrub_events.size(), scrub_writes);

    // No count lost or late: every traffic VRF against the model
    for (int unsigned vrf = 0; vrf < 1024; vrf++) begin
      step('0, 1'b1, vrf, 1'b0);
      step('0, 1'b0, 0, 1'b0);
    end
    drain();
  endtask

  // Cleared word of zero counts, as the scrub port writes back a dead uncorrectable word
  logic [CodeWidth-1:0] zero_code;
  vrf_counters_t zero_counters;

  arl_secded_enc #(
      .DataWidth($bits(vrf_counters_t))
  ) u_zero_enc (
      .data(zero_counters),
      .code(zero_code)
  );

  assign zero_counters = '0;

  // One scrub pass over a few words: each named once, at full lookup rate on other VRFs. The
  // hold expects walk order, so each word goes alone once the hold is empty.
  task automatic scrub_words(input int unsigned copies[$], input int unsigned vrfs[$]);
    /*verilator no_inline_task*/
    foreach (vrfs[index]) begin
      while (u_hold.count_q != 0) step(lookup_slot($urandom_range(0, 1023)), 1'b0, 0, 1'b0);
      step(scrub_slot(copy_table(copies[index]), vrfs[index]), 1'b0, 0, 1'b0);
      repeat (3) step(lookup_slot($urandom_range(0, 1023)), 1'b0, 0, 1'b0);
      step(scrub_slot(ScrubTableNone, 0), 1'b0, 0, 1'b0);
    end
    while (u_hold.count_q != 0) step(lookup_slot($urandom_range(0, 1023)), 1'b0, 0, 1'b0);
    drain();
    idle(8);
  endtask

  // An uncorrectable word in the copy that an idle VRF no longer counts in gives one event and
  // is cleared. The same word in the copy that holds the counts is live and gives an event on
  // every pass.
  task automatic scrub_case_dead();
    /*verilator no_inline_task*/
    int unsigned copies[$];
    int unsigned vrfs[$];
    int unsigned events[$];
    drain();
    plants.delete();
    for (int unsigned index = 0; index < 6; index++) begin
      int unsigned vrf;
      vrf = 3000 + 17 * index;
      // Two counts, so the old copy holds an earlier word of the VRF
      snapshot(vrf, 1'b0);
      snapshot(vrf, 1'b0);
      copies.push_back(index < 4 ? !u_dut.copy_current_q[vrf] : u_dut.copy_current_q[vrf]);
      vrfs.push_back(vrf);
      plant(copies[index], vrf, 1'b1);
      events.push_back(0);
    end
    scrub_events.delete();
    for (int unsigned pass_index = 0; pass_index < 3; pass_index++) begin
      scrub_words(copies, vrfs);
      foreach (scrub_events[event_index]) begin
        foreach (plants[index]) begin
          if (scrub_event_of(scrub_events[event_index], copies[index], vrfs[index], 1'b1)) begin
            events[index]++;
          end
        end
      end
      if (scrub_events.size() != ((pass_index == 0) ? 6 : 2)) begin
        fail($sformatf("dead words, pass %0d: %0d scrub events", pass_index + 1,
                       scrub_events.size()));
      end
      scrub_events.delete();
    end
    foreach (plants[index]) begin
      logic [CodeWidth-1:0] now;
      now = copy_word(copies[index], vrfs[index]);
      if (plants[index].live != (index >= 4)) fail("dead words: planted in the wrong copy");
      if (!plants[index].live && (events[index] != 1 || now !== zero_code)) begin
        fail($sformatf("dead copy %0d of VRF %0d: %0d events in three passes, cleared %b",
                       copies[index], vrfs[index], events[index], now === zero_code));
      end
      if (plants[index].live && (events[index] != 3 || now !== plants[index].planted)) begin
        fail($sformatf("live copy %0d of VRF %0d: %0d events in three passes, kept %b",
                       copies[index], vrfs[index], events[index], now === plants[index].planted));
      end
      set_copy_word(copies[index], vrfs[index], plants[index].clean);
    end
    // The cleared words count from zero once their copy holds the VRF again
    foreach (vrfs[index]) snapshot(vrfs[index], 1'b1);
    plants.delete();
    $display("scrub dead words: 4 old copies cleared after one event each, 2 live words kept");
  endtask

  // A write of the word after the scrub read drops the write-back. The stale copy of a VRF is
  // read, and the first lookup of the VRF behind it writes that copy before the corrected word
  // could go back.
  task automatic scrub_case_touch();
    /*verilator no_inline_task*/
    int unsigned dropped;
    dropped = 0;
    for (int unsigned round = 0; round < 16; round++) begin
      int unsigned vrf;
      int unsigned copy;
      int unsigned events_before;
      vrf = $urandom_range(0, 1023);
      drain();
      copy = !u_dut.copy_current_q[vrf];
      plant(copy, vrf, 1'b0);
      scrub_write_seen[copy][vrf] = 1'b0;
      events_before = scrub_events.size();
      step(scrub_slot(copy_table(copy), vrf), 1'b0, 0, 1'b0);
      repeat (6) step(lookup_slot(vrf), 1'b0, 0, 1'b0);
      step(scrub_slot(ScrubTableNone, 0), 1'b0, 0, 1'b0);
      drain();
      idle(8);
      if (scrub_events.size() != events_before + 1
          || !scrub_event_of(scrub_events[events_before], copy, vrf, 1'b0)) begin
        fail($sformatf("touch round %0d: the scrub read of copy %0d VRF %0d was not reported",
                       round, copy, vrf));
      end
      if (scrub_write_seen[copy][vrf]) begin
        fail($sformatf("touch round %0d: write-back after a lookup wrote copy %0d VRF %0d",
                       round, copy, vrf));
      end else begin
        dropped++;
      end
      snapshot(vrf, 1'b0);
    end
    plants.delete();
    $display("scrub touch: %0d write-backs dropped after a lookup wrote the word", dropped);
  endtask

  // Three snapshots at full rate with one slot in every interval that is not a lookup. The
  // first parks a lookup, the second takes the next free slot and keeps the parked count, and
  // the third waits for the free slot after. Each wait stays within the interval, and a fourth
  // snapshot after a free slot that no snapshot took is served at once. Even rounds start right
  // after a free slot, so the second request always comes before the next one.
  task automatic snapshot_case_three();
    /*verilator no_inline_task*/
    int unsigned interval;
    int unsigned third_waited;
    interval = 16;
    third_waited = 0;
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned slot_index;
      int unsigned snapshot_vrf[4];
      int unsigned waits[4];
      int unsigned issued;
      int unsigned taken;
      int unsigned next_request;
      bit fourth_ready;
      drain();
      snapshot_vrf = '{5, 7, 11, 13};
      slot_index = (round % 2 == 0) ? 0 : $urandom_range(0, interval - 1);
      issued = 0;
      taken = 0;
      next_request = 0;
      fourth_ready = 1'b0;
      while (taken < 4) begin
        slot_t slot;
        logic request;
        bit free_slot;
        free_slot = slot_index % interval == interval - 1;
        // Even rounds never repeat a lookup VRF, so no lookup empties the buffer by a merge
        if (free_slot) slot = scrub_slot(ScrubTableNone, 0);
        else if (round % 2 == 0) slot = lookup_slot(100 + slot_index % 100);
        else slot = lookup_slot($urandom_range(100, 199));

        // Software writes the next request once busy reads clear. The fourth waits until a free
        // slot has passed with no snapshot pending.
        request = !pending && issued == taken && issued < 4 && cycle >= next_request
            && (issued < 3 || fourth_ready);
        if (taken == 3 && !pending && free_slot) fourth_ready = 1'b1;
        step(slot, request, request ? snapshot_vrf[issued] : 0, 1'b0);
        if (request) issued++;
        if (last_take_cycle == cycle && issued > taken) begin
          waits[taken] = last_take_wait;
          taken++;
          next_request = cycle + SnapshotLatency + 1;
        end
        slot_index++;
      end
      for (int unsigned index = 0; index < 4; index++) begin
        if (waits[index] > interval - 1) begin
          fail($sformatf("snapshot %0d of round %0d waited %0d cycles, bound %0d", index + 1,
                         round, waits[index], interval - 1));
        end
      end
      if (waits[0] != 0) fail($sformatf("round %0d: first snapshot waited", round));
      if (waits[3] != 0) begin
        fail($sformatf("round %0d: snapshot after the buffer emptied waited %0d cycles", round,
                       waits[3]));
      end
      if (waits[2] != 0) third_waited++;
      if (round % 2 == 0 && (waits[1] == 0 || waits[2] == 0)) begin
        fail($sformatf("round %0d: snapshots 2 and 3 waited %0d and %0d cycles, expected both",
                       round, waits[1], waits[2]));
      end
    end
    if (third_waited == 0) fail("the third snapshot never waited behind the second");
    $display("three snapshots: the third waited in %0d of 24 rounds", third_waited);
  endtask

  task automatic wait_init();
    /*verilator no_inline_task*/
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

    // Scrub reads and write-backs in the cycles that counting leaves free
    scrub_case_walk();
    scrub_case_touch();
    scrub_case_dead();

    // Snapshots back to back at full rate
    snapshot_case_three();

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
