// Scrub sequencer and scrub port unit test, each against its own model

// Testbench code: processes drive at the falling edge with blocking assignments and keep plain
// integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

bind arl_scrub_hold arl_scrub_hold_checker #(.CountWidth(CountWidth)) u_scrub_hold_checker (.*);

module arl_tb_scrubber;
  import arl_pkg::*;

  localparam int unsigned PortWidth = 100;
  localparam int unsigned PortDepth = 48;
  localparam logic [7:0] PortTable = 8'h42;
  localparam int unsigned PortCycles = 60000;
  localparam int unsigned PortCode = ecc_code_width(PortWidth);
  localparam int unsigned PortAddrWidth = $clog2(PortDepth);
  localparam int unsigned Granule = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned failures = 0;

  function automatic void fail(input string why);
    failures++;
    if (failures <= 12) $display("error: %s", why);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Sequencer
  // -----------------------------------------------------------------------------------------------

  logic fe_scrubber_take;
  logic regs_scrubber_seek;
  scrub_target_t regs_scrubber_seek_target;
  scrub_target_t scrubber_fe_target;
  scrub_status_t scrubber_regs_status;
  logic hold_scrubber_taken;
  logic hold_scrubber_pass;

  arl_scrubber u_scrubber (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_scrubber_take         (fe_scrubber_take),
      .hold_scrubber_taken      (hold_scrubber_taken),
      .hold_scrubber_pass       (hold_scrubber_pass),
      .regs_scrubber_seek       (regs_scrubber_seek),
      .regs_scrubber_seek_target(regs_scrubber_seek_target),
      .scrubber_fe_target       (scrubber_fe_target),
      .scrubber_regs_status     (scrubber_regs_status)
  );

  // Hold of the allocator and statistics reads at the end of a modelled slot chain. The chain's
  // length is about the block's, launch to the slot entering the resolver.
  localparam int unsigned ChainLength = 48;
  localparam int unsigned HeldLimit = 32;

  scrub_target_t tap_hold_target;
  logic alloc_hold_taken;
  logic stats_hold_taken;
  access_slot_t hold_unit_access;

  arl_scrub_hold u_hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_hold_target    (tap_hold_target),
      .alloc_hold_taken   (alloc_hold_taken),
      .stats_hold_taken   (stats_hold_taken),
      .hold_unit_access   (hold_unit_access),
      .hold_scrubber_taken(hold_scrubber_taken),
      .hold_scrubber_pass (hold_scrubber_pass)
  );

  // Walk order and depths as the interface document lists them
  typedef struct {
    logic [7:0]  id;
    int unsigned depth;
  } walk_model_t;

  walk_model_t walk_model[$];
  int unsigned held_first;

  function automatic void build_walk_model();
    walk_model.push_back('{8'h00, 8192});
    for (int unsigned level = 0; level < 6; level++) begin
      walk_model.push_back('{8'(16 * (level + 1) + 0), FixedNodeDepth[level]});
      walk_model.push_back('{8'(16 * (level + 1) + 1), FixedNodeDepth[level]});
      walk_model.push_back('{8'(16 * (level + 1) + 2), FixedNodeDepth[level]});
      walk_model.push_back('{8'(16 * (level + 1) + 3), FixedActionDepth[level]});
    end
    walk_model.push_back('{8'h70, 65536});
    walk_model.push_back('{8'h71, 524288});
    walk_model.push_back('{8'h80, 4096});
    walk_model.push_back('{8'h83, 4096});
    walk_model.push_back('{8'h84, 4096});
    walk_model.push_back('{8'h81, 262144});
    walk_model.push_back('{8'h82, 65536});
    held_first = walk_model.size();
    walk_model.push_back('{8'h90, 8192});
    walk_model.push_back('{8'h91, 8192});
    walk_model.push_back('{8'h92, 8192});
    walk_model.push_back('{8'h93, 8192});
    walk_model.push_back('{8'hA0, 4096});
    walk_model.push_back('{8'hA1, 4096});
  endfunction

  // Sequencer model
  int unsigned model_table;
  int unsigned model_addr;
  int unsigned model_passes;
  bit model_gap;
  int unsigned model_outstanding;
  bit model_restart;
  int unsigned reads_seen;
  int unsigned gaps_seen;
  int unsigned blocked_seen;
  int unsigned boundaries_seen;

  // Tap model: the chain, the reads that have reached the hold, and the taken and pass reports
  // due at the next edge
  scrub_target_t chain[ChainLength];
  scrub_target_t waiting[$];
  bit report_taken;
  bit report_pass;
  int unsigned unit_busy_cycles;
  int unsigned unit_ready_percent;
  bit unit_bursts;
  int unsigned held_reads_taken;
  int unsigned most_outstanding;

  // Words of the held tables taken since the last clean start, each at most once
  bit taken_words[int unsigned];
  bit pass_check;
  int unsigned passes_checked;

  function automatic bit model_blocked();
    return !model_gap && model_table >= held_first
        && (model_outstanding == HeldLimit || (model_restart && model_outstanding != 0));
  endfunction

  function automatic scrub_target_t none_target();
    return '{table_id: table_id_t'(ScrubTableNone), addr: '0};
  endfunction

  function automatic int unsigned held_key(input scrub_target_t target);
    return (int'(target.table_id) << 16) | int'(target.addr);
  endfunction

  task automatic check_sequencer_outputs();
    /*verilator no_inline_task*/
    if (model_gap || model_blocked()) begin
      if (scrubber_fe_target.table_id !== table_id_t'(ScrubTableNone)) begin
        fail($sformatf("gap or blocked slot names table %h", scrubber_fe_target.table_id));
      end
    end else if (scrubber_fe_target.table_id !== table_id_t'(walk_model[model_table].id)
        || scrubber_fe_target.addr !== 24'(model_addr)) begin
      fail($sformatf("target %h/%0d, expected %h/%0d", scrubber_fe_target.table_id,
           scrubber_fe_target.addr, walk_model[model_table].id, model_addr));
    end
    if (scrubber_regs_status.position.table_id !== table_id_t'(walk_model[model_table].id)
        || scrubber_regs_status.position.addr !== 24'(model_addr)
        || scrubber_regs_status.passes !== 32'(model_passes)) begin
      fail($sformatf("status %h/%0d pass %0d, expected %h/%0d pass %0d",
           scrubber_regs_status.position.table_id, scrubber_regs_status.position.addr,
           scrubber_regs_status.passes, walk_model[model_table].id, model_addr, model_passes));
    end
    if (hold_scrubber_taken !== report_taken || hold_scrubber_pass !== report_pass) begin
      fail($sformatf("hold reports taken %b pass %b, expected %b %b", hold_scrubber_taken,
           hold_scrubber_pass, report_taken, report_pass));
    end
    if (waiting.size() == 0) begin
      if (hold_unit_access.target.table_id !== table_id_t'(ScrubTableNone)) begin
        fail($sformatf("hold presents %h/%0d with nothing waiting",
             hold_unit_access.target.table_id, hold_unit_access.target.addr));
      end
    end else if (hold_unit_access.target !== waiting[0] || hold_unit_access.free !== 1'b1) begin
      fail($sformatf("hold presents %h/%0d, expected %h/%0d", hold_unit_access.target.table_id,
           hold_unit_access.target.addr, waiting[0].table_id, waiting[0].addr));
    end
  endtask

  // One cycle: drive take, seek and the units, check, advance the models at the edge
  task automatic sequencer_cycle(input bit take, input bit seek, input logic [7:0] seek_id,
                                 input int unsigned seek_addr);
    /*verilator no_inline_task*/
    int unsigned found;
    bit blocked;
    bit unit_take;
    scrub_target_t launched;
    scrub_target_t taken_target;
    int unsigned held_before;
    @(negedge clk);
    fe_scrubber_take = take;
    regs_scrubber_seek = seek;
    regs_scrubber_seek_target = '{table_id: table_id_t'(seek_id), addr: 24'(seek_addr)};
    tap_hold_target = chain[0];

    // The units take the presented read unless they are busy, in bursts and at random
    if (unit_busy_cycles != 0) unit_busy_cycles--;
    else if (unit_bursts && ($urandom % 2000) == 0) unit_busy_cycles = 50 + $urandom % 400;
    unit_take = waiting.size() != 0 && unit_busy_cycles == 0
        && ($urandom % 100) < unit_ready_percent;
    alloc_hold_taken = unit_take && waiting[0].table_id.unit == UnitAlloc;
    stats_hold_taken = unit_take && waiting[0].table_id.unit == UnitStats;
    check_sequencer_outputs();
    launched = scrubber_fe_target;
    blocked = model_blocked();

    @(posedge clk);
    #1;

    // Sequencer model: the reports seen in this cycle act at this edge, and a slot launched in
    // the cycle of a seek still counts
    held_before = model_outstanding;
    if (take && !model_gap && !blocked && model_table >= held_first) model_outstanding++;
    if (report_taken) model_outstanding--;
    if (report_pass) model_passes++;
    if (model_outstanding > most_outstanding) most_outstanding = model_outstanding;

    // Tap side
    report_taken = unit_take;
    report_pass = 1'b0;
    if (unit_take) begin
      taken_target = waiting.pop_front();
      held_reads_taken++;
      report_pass = taken_target.table_id == table_id_t'(8'hA1) && taken_target.addr == 4095;
      if (pass_check) begin
        if (taken_words.exists(held_key(taken_target))) begin
          fail($sformatf("word %h/%0d read twice in a pass", taken_target.table_id,
               taken_target.addr));
        end
        taken_words[held_key(taken_target)] = 1'b1;
        if (report_pass) begin
          if (taken_words.size() != 4 * 8192 + 2 * 4096) begin
            fail($sformatf("pass with %0d held words read", taken_words.size()));
          end
          passes_checked++;
          taken_words.delete();
        end
      end
    end
    if (tap_hold_target.table_id.unit == UnitAlloc || tap_hold_target.table_id.unit == UnitStats)
    begin
      waiting.push_back(tap_hold_target);
    end
    for (int unsigned index = 0; index + 1 < ChainLength; index++) chain[index] = chain[index+1];
    chain[ChainLength-1] = take ? launched : none_target();

    if (seek) begin
      found = walk_model.size();
      foreach (walk_model[index]) if (walk_model[index].id == seek_id) found = index;
      if (found < walk_model.size()) begin
        model_table = found;
        model_addr = (seek_addr < walk_model[found].depth) ? seek_addr : 0;
        model_gap = 1'b0;
        model_restart = 1'b1;
        return;
      end
    end
    if (held_before == 0) model_restart = 1'b0;
    if (!take) return;
    if (blocked) begin
      blocked_seen++;
      return;
    end
    if (model_gap) begin
      gaps_seen++;
      model_gap = 1'b0;
      return;
    end
    reads_seen++;
    model_gap = 1'b1;
    model_addr++;
    if (model_addr == walk_model[model_table].depth) begin
      boundaries_seen++;
      model_addr = 0;
      model_table++;
      if (model_table == walk_model.size()) model_table = 0;
    end
  endtask
  // Held-table stress: one pass over the held tables from their first word, with the units
  // ready for a share of the cycles and busy in bursts
  task automatic held_pass(input int unsigned ready_percent, input int unsigned take_percent,
                           input bit bursts);
    /*verilator no_inline_task*/
    int unsigned start_passes;
    int unsigned cycles;
    unit_ready_percent = ready_percent;
    unit_bursts = bursts;
    sequencer_cycle(1'b0, 1'b1, 8'h90, 0);
    // Reads before the seek drain first, and the pass check starts with an empty hold
    while (model_outstanding != 0) sequencer_cycle(1'b0, 1'b0, '0, 0);
    taken_words.delete();
    pass_check = 1'b1;
    start_passes = model_passes;
    cycles = 0;
    while (model_passes == start_passes && cycles < 2000000) begin
      sequencer_cycle(($urandom % 100) < take_percent, 1'b0, '0, 0);
      cycles++;
    end
    pass_check = 1'b0;
    if (model_passes == start_passes) fail("held pass did not complete");
    $display("held pass: ready %0d%%, slots %0d%%: %0d cycles, %0d blocked slots, %0d outstanding at most",
             ready_percent, take_percent, cycles, blocked_seen, most_outstanding);
  endtask

  task automatic run_sequencer();
    /*verilator no_inline_task*/
    int unsigned blocked_before;
    build_walk_model();
    model_table = 0;
    model_addr = 0;
    model_passes = 0;
    model_gap = 1'b0;
    model_outstanding = 0;
    model_restart = 1'b0;
    report_taken = 1'b0;
    report_pass = 1'b0;
    unit_busy_cycles = 0;
    unit_ready_percent = 70;
    unit_bursts = 1'b1;
    pass_check = 1'b0;
    foreach (chain[index]) chain[index] = none_target();

    // Random takes from reset
    repeat (3000) sequencer_cycle(($urandom % 3) != 0, 1'b0, '0, 0);

    // Across every table boundary: seek a few words before the end and walk over it
    foreach (walk_model[index]) begin
      sequencer_cycle(1'b0, 1'b1, walk_model[index].id, walk_model[index].depth - 3);
      repeat (14) sequencer_cycle(($urandom % 4) != 0, 1'b0, '0, 0);
    end

    // Two full wraps of the last table, and a seek to an unknown table and beyond a depth. The
    // seek waits for the reads still outstanding, which busy units can hold for a long time, so
    // each wrap runs until its pass is counted.
    repeat (2) begin
      int unsigned start_passes = model_passes;
      int unsigned waited = 0;
      sequencer_cycle(1'b0, 1'b1, 8'hA1, 4090);
      while (model_passes == start_passes && waited < 20000) begin
        sequencer_cycle(1'b1, 1'b0, '0, 0);
        waited++;
      end
    end
    sequencer_cycle(1'b0, 1'b1, 8'h55, 7);
    repeat (5) sequencer_cycle(1'b1, 1'b0, '0, 0);
    sequencer_cycle(1'b0, 1'b1, 8'h13, 1 << 23);
    repeat (5) sequencer_cycle(1'b1, 1'b0, '0, 0);
    sequencer_cycle(1'b0, 1'b1, 8'h23, 100);
    repeat (5) sequencer_cycle(1'b1, 1'b1, 8'h60, 5);
    repeat (9) sequencer_cycle(1'b1, 1'b0, '0, 0);

    // Seeks among the held tables while reads are outstanding
    repeat (20) begin
      sequencer_cycle(1'b1, 1'b1, walk_model[held_first + $urandom % 6].id, $urandom % 4096);
      repeat ($urandom % 120) sequencer_cycle(($urandom % 4) != 0, 1'b0, '0, 0);
    end

    // Quiet block, a scrub slot in every cycle: the chain's round trip must not block a slot
    blocked_before = blocked_seen;
    held_pass(100, 100, 1'b0);
    if (blocked_seen != blocked_before) begin
      fail($sformatf("%0d slots blocked with the units always ready", blocked_seen - blocked_before));
    end
    // Busy units: the pass is longer and every word is still read once
    held_pass(30, 100, 1'b1);
    held_pass(5, 60, 1'b1);

    if (boundaries_seen < walk_model.size() || model_passes < 5 || gaps_seen == 0
        || passes_checked != 3 || blocked_seen == 0 || most_outstanding != HeldLimit) begin
      fail($sformatf("sequencer walk too short: %0d boundaries, %0d passes, %0d checked, %0d blocked, %0d outstanding",
           boundaries_seen, model_passes, passes_checked, blocked_seen, most_outstanding));
    end
    // Drain, so every read that the scrubber issued has been taken once
    unit_ready_percent = 100;
    repeat (200) sequencer_cycle(1'b0, 1'b0, '0, 0);
    if (model_outstanding != 0 || waiting.size() != 0) begin
      fail($sformatf("%0d reads outstanding after the drain", model_outstanding));
    end
    $display("sequencer: %0d reads, %0d gaps, %0d blocked, %0d table boundaries, %0d passes, %0d held reads taken",
             reads_seen, gaps_seen, blocked_seen, boundaries_seen, model_passes, held_reads_taken);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Scrub port
  // -----------------------------------------------------------------------------------------------

  access_slot_t access;
  logic read_allowed;
  logic write_allowed;
  logic read_dead;
  logic [1:0] touch_valid;
  logic [1:0][PortAddrWidth-1:0] touch_addr;
  logic port_mem_read;
  logic port_mem_write;
  logic [PortAddrWidth-1:0] port_mem_addr;
  logic [PortCode-1:0] port_mem_wdata;
  logic [PortCode-1:0] mem_port_rdata;
  logic held_valid;
  logic [PortAddrWidth-1:0] held_addr;
  ecc_event_t scrub_event;
  logic early_mem_read;
  logic early_mem_write;
  logic [PortAddrWidth-1:0] early_mem_addr;
  logic [PortCode-1:0] early_mem_wdata;
  logic early_held_valid;
  logic [PortAddrWidth-1:0] early_held_addr;
  ecc_event_t early_scrub_event;

  arl_scrub_port #(
      .Width  (PortWidth),
      .Depth  (PortDepth),
      .TableId(PortTable),
      .Touches(2)
  ) u_port (
      .clk           (clk),
      .rst_n         (rst_n),
      .access        (access),
      .read_allowed  (read_allowed),
      .write_allowed (write_allowed),
      .read_dead     (read_dead),
      .touch_valid   (touch_valid),
      .touch_addr    (touch_addr),
      .port_mem_read (early_mem_read),
      .port_mem_write(early_mem_write),
      .port_mem_addr (early_mem_addr),
      .port_mem_wdata(early_mem_wdata),
      .mem_port_rdata(mem_port_rdata),
      .held_valid    (early_held_valid),
      .held_addr     (early_held_addr),
      .scrub_event   (early_scrub_event)
  );

  // The same port built with LateBlock, as in the spare memory, runs after the first one. A third
  // touch lane carries the writes of another writer, which block the port's accesses to their page
  // of eight words. Pending entries of this run write their word a few cycles later.
  localparam int unsigned PortPageWords = 8;

  logic late_mode = 1'b0;
  logic late_rst_n = 1'b0;
  logic read_blocked;
  logic write_blocked;
  logic [2:0] late_touch_valid;
  logic [2:0][PortAddrWidth-1:0] late_touch_addr;
  logic late_mem_read;
  logic late_mem_write;
  logic [PortAddrWidth-1:0] late_mem_addr;
  logic [PortCode-1:0] late_mem_wdata;
  logic late_held_valid;
  logic [PortAddrWidth-1:0] late_held_addr;
  ecc_event_t late_scrub_event;

  arl_scrub_port #(
      .Width    (PortWidth),
      .Depth    (PortDepth),
      .TableId  (PortTable),
      .Touches  (3),
      .LateBlock(1'b1)
  ) u_late_port (
      .clk           (clk),
      .rst_n         (late_rst_n),
      .access        (access),
      .read_allowed  (read_allowed),
      .write_allowed (write_allowed),
      .read_blocked  (read_blocked),
      .write_blocked (write_blocked),
      .read_dead     (read_dead),
      .touch_valid   (late_touch_valid),
      .touch_addr    (late_touch_addr),
      .port_mem_read (late_mem_read),
      .port_mem_write(late_mem_write),
      .port_mem_addr (late_mem_addr),
      .port_mem_wdata(late_mem_wdata),
      .mem_port_rdata(mem_port_rdata),
      .held_valid    (late_held_valid),
      .held_addr     (late_held_addr),
      .scrub_event   (late_scrub_event)
  );

  assign port_mem_read = late_mode ? late_mem_read : early_mem_read;
  assign port_mem_write = late_mode ? late_mem_write : early_mem_write;
  assign port_mem_addr = late_mode ? late_mem_addr : early_mem_addr;
  assign port_mem_wdata = late_mode ? late_mem_wdata : early_mem_wdata;
  assign held_valid = late_mode ? late_held_valid : early_held_valid;
  assign held_addr = late_mode ? late_held_addr : early_held_addr;
  assign scrub_event = late_mode ? late_scrub_event : early_scrub_event;

  function automatic int unsigned port_page(input int unsigned addr);
    return addr / PortPageWords;
  endfunction

  // Clean words come from the encoder, whose own unit test checks it against the SECDED model
  logic [PortWidth-1:0] encoder_data;
  logic [PortCode-1:0] encoder_code;

  arl_secded_enc #(
      .DataWidth(PortWidth)
  ) u_encoder (
      .data(encoder_data),
      .code(encoder_code)
  );

  // Memory and its damage record: 0 clean, 1 one bit, 2 two bits in one granule
  logic [PortCode-1:0] memory[PortDepth];
  logic [PortCode-1:0] clean[PortDepth];
  int unsigned damage[PortDepth];

  function automatic int unsigned granule_bits(input int unsigned granule);
    int unsigned remaining = PortWidth - granule * Granule;
    return (remaining < Granule) ? remaining : Granule;
  endfunction

  task automatic new_clean_word(input int unsigned addr);
    /*verilator no_inline_task*/
    encoder_data = {$urandom, $urandom, $urandom, $urandom};
    #1;
    clean[addr] = encoder_code;
  endtask

  function automatic void damage_word(input int unsigned addr, input int unsigned bits);
    int unsigned granule = $urandom % 2;
    int unsigned first = granule * Granule + ($urandom % granule_bits(granule));
    int unsigned second;
    memory[addr] = clean[addr];
    memory[addr][first] = ~memory[addr][first];
    if (bits == 2) begin
      // The second bit is a check bit of the same granule
      second = PortWidth + granule * 8 + ($urandom % 8);
      memory[addr][second] = ~memory[addr][second];
    end
    damage[addr] = bits;
  endfunction

  // Port model: reads in flight, the held word and its expected outputs
  typedef struct {
    int unsigned addr;
    int unsigned damage;
    bit dead;
    bit dirty;
    longint edge_read;
  } read_model_t;

  read_model_t reads[$];
  bit model_held;
  int unsigned model_held_addr;
  logic [PortCode-1:0] model_held_code;
  logic [PortCode-1:0] zero_code;
  bit model_held_clear;
  int unsigned dead_clears;
  ecc_event_t expected_event[longint];
  longint edge_now;
  int unsigned port_reads;
  int unsigned corrected_reads;
  int unsigned uncorrectable_reads;
  int unsigned writebacks;
  int unsigned drops_by_touch;
  int unsigned drops_by_busy;
  int unsigned late_read_blocks;
  int unsigned late_write_blocks_kept;
  int unsigned late_write_blocks_dropped;
  int unsigned late_old_word_landed;
  int unsigned late_entry_writes;

  typedef struct {
    int unsigned addr;
    int unsigned due;
  } entry_write_t;

  entry_write_t entry_writes[$];

  // Stream mode: every word damaged once, then read slots and empty slots alternate over all words
  bit stream_mode;

  // A cleared word is held, or an uncorrectable read of a dead word is in flight
  function automatic bit clear_pending(input int unsigned addr);
    if (model_held && model_held_clear && model_held_addr == addr) return 1'b1;
    foreach (reads[index]) begin
      if (reads[index].addr == addr && reads[index].damage == 2 && reads[index].dead) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run_port(input int unsigned cycles);
    /*verilator no_inline_task*/
    access_slot_t next_access;
    int unsigned kind;
    int unsigned touch_word;
    bit owner_write;
    bit pending_touch;
    int unsigned pending_word;
    bit expect_read;
    bit expect_write;
    bit touched_now[int unsigned];
    bit foreign_write;
    int unsigned foreign_word;
    bit expect_read_done;
    bit expect_write_done;

    encoder_data = '0;
    #1;
    zero_code = encoder_code;
    for (int unsigned addr = 0; addr < PortDepth; addr++) begin
      // A word still held from the last run keeps its value, so its write-back stays valid
      if (!(model_held && addr == model_held_addr)) new_clean_word(addr);
      memory[addr] = clean[addr];
      damage[addr] = 0;
      if (stream_mode) damage_word(addr, 1);
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // The run ends with free slots that read nothing, so no read is in flight and no word is
      // held when the next run rewrites the words
      bit drain = !stream_mode && cycle + 8 >= cycles;
      @(negedge clk);

      // Event registered at the last edge
      if (expected_event.exists(edge_now)) begin
        if (scrub_event !== expected_event[edge_now]) begin
          fail($sformatf("edge %0d: scrub event %p, expected %p", edge_now, scrub_event,
               expected_event[edge_now]));
        end
        expected_event.delete(edge_now);
      end else if (scrub_event.corrected || scrub_event.uncorrectable) begin
        fail($sformatf("edge %0d: scrub event %p with no read", edge_now, scrub_event));
      end

      // Damage words now and then, more often on a few hot words
      if (!stream_mode && !drain && ($urandom % 20) == 0) begin
        int unsigned word = (($urandom % 3) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
        damage_word(word, (($urandom % 3) == 0) ? 2 : 1);
      end

      // Slot at the access point
      kind = stream_mode ? ((cycle % 2 == 0 && cycle / 2 < PortDepth) ? 0 : 4) : ($urandom % 10);
      if (drain) kind = 4;
      next_access = '0;
      next_access.target.table_id = table_id_t'(ScrubTableNone);
      if (kind < 4) begin
        next_access.free = 1'b1;
        next_access.target.table_id = table_id_t'(PortTable);
        next_access.target.addr = stream_mode ? (cycle / 2)
            : (($urandom % 2) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
        // Only ports with WaitForWriteBack are given dead words, and they take no read while a
        // cleared word is on its way back, so we do not read such a word again before then
        if (clear_pending(next_access.target.addr)) begin
          next_access.target.table_id = table_id_t'(ScrubTableNone);
        end
      end else if (kind < 6) begin
        next_access.free = 1'b1;
        next_access.target.table_id = table_id_t'((stream_mode || ($urandom % 2) == 0)
            ? ScrubTableNone : 8'h13);
      end else begin
        next_access.free = 1'b0;
        next_access.update = ($urandom % 2) == 0;
      end
      access = next_access;
      read_allowed = stream_mode || (($urandom % 8) != 0);
      read_dead = !stream_mode && !late_mode && (($urandom % 3) == 0);
      write_allowed = stream_mode || drain || (($urandom % 6) != 0);

      // The owner writes only in a slot that uses the memory, a pending entry can come any time
      owner_write = !stream_mode && !next_access.free && (($urandom % 3) == 0);
      touch_word = (($urandom % 2) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
      pending_touch = !stream_mode && !drain && (($urandom % 25) == 0);
      pending_word = $urandom % PortDepth;

      // Late run: an entry aims at the held word half the time and writes it a few cycles later,
      // and another writer writes now and then in a free slot, when no entry write is due
      foreign_write = 1'b0;
      foreign_word = 0;
      if (late_mode) begin
        if (pending_touch && model_held && ($urandom % 2) == 0) pending_word = model_held_addr;
        if (pending_touch) entry_writes.push_back('{pending_word, cycle + 1 + ($urandom % 6)});
        if (entry_writes.size() != 0 && entry_writes[0].due <= cycle) begin
          foreign_write = 1'b1;
          foreign_word = entry_writes.pop_front().addr;
          late_entry_writes++;
        end else if (!drain && next_access.free && ($urandom % 4) == 0) begin
          foreign_write = 1'b1;
          foreign_word = (($urandom % 2) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
          if (model_held && ($urandom % 2) == 0) begin
            foreign_word = model_held_addr - (model_held_addr % PortPageWords) + ($urandom % 2);
          end
        end
      end
      touch_valid = {pending_touch, owner_write};
      touch_addr[0] = touch_word;
      touch_addr[1] = pending_word;
      late_touch_valid = {foreign_write, pending_touch, owner_write};
      late_touch_addr[0] = touch_word;
      late_touch_addr[1] = pending_word;
      late_touch_addr[2] = foreign_word;
      if (owner_write) new_clean_word(touch_word);
      if (foreign_write) new_clean_word(foreign_word);
      read_blocked = foreign_write
          && port_page(foreign_word) == port_page(next_access.target.addr);
      write_blocked = foreign_write && port_page(foreign_word) == port_page(late_held_addr);

      // Expected port outputs in this cycle. The late port issues a write-back that a touch
      // cancels and a read or write-back that a block cancels.
      touched_now.delete();
      if (owner_write) touched_now[touch_word] = 1'b1;
      if (pending_touch) touched_now[pending_word] = 1'b1;
      if (foreign_write) touched_now[foreign_word] = 1'b1;
      expect_read = next_access.free && read_allowed
          && next_access.target.table_id == table_id_t'(PortTable);
      expect_write = model_held && next_access.free && !expect_read && write_allowed
          && (late_mode || !touched_now.exists(model_held_addr));
      expect_read_done = expect_read && !(late_mode && read_blocked);
      expect_write_done = expect_write && !(late_mode && write_blocked)
          && !touched_now.exists(model_held_addr);
      if (late_mode && expect_read && read_blocked) late_read_blocks++;
      if (late_mode && expect_write && write_blocked) begin
        if (touched_now.exists(model_held_addr)) late_write_blocks_dropped++;
        else late_write_blocks_kept++;
      end
      if (late_mode && expect_write && !write_blocked && touched_now.exists(model_held_addr)) begin
        late_old_word_landed++;
      end
      #1;
      if (port_mem_read !== expect_read || port_mem_write !== expect_write) begin
        fail($sformatf("cycle %0d: read %b write %b, expected %b %b", cycle, port_mem_read,
             port_mem_write, expect_read, expect_write));
      end
      if (expect_read && port_mem_addr !== PortAddrWidth'(next_access.target.addr)) begin
        fail($sformatf("cycle %0d: read of %0d, expected %0d", cycle, port_mem_addr,
             next_access.target.addr));
      end
      if (expect_write && (port_mem_addr !== PortAddrWidth'(model_held_addr)
          || port_mem_wdata !== model_held_code)) begin
        fail($sformatf("cycle %0d: write-back of %0d, expected %0d", cycle, port_mem_addr,
             model_held_addr));
      end
      if (port_mem_write && !(late_mode && write_blocked)
          && port_mem_wdata !== clean[port_mem_addr] && !model_held_clear) begin
        fail($sformatf("cycle %0d: write-back puts an old word over word %0d", cycle,
             port_mem_addr));
      end

      @(posedge clk);
      edge_now++;

      // Memory at the edge: read data, then writes
      // A blocked read returns whatever the written page gives, which the port must not use
      if (port_mem_read) begin
        mem_port_rdata <= (late_mode && read_blocked) ? PortCode'({$urandom, $urandom, $urandom,
                                                                   $urandom})
            : memory[port_mem_addr];
      end
      if (expect_read_done) begin
        int unsigned word = next_access.target.addr;
        ecc_event_t expected = '0;
        reads.push_back('{word, damage[word], read_dead, 1'b0, edge_now});
        if (damage[word] != 0) begin
          expected.corrected = damage[word] == 1;
          expected.uncorrectable = damage[word] == 2;
          expected.source = EccSourceScrub;
          expected.table_id = table_id_t'(PortTable);
          expected.addr = 24'(word);
        end
        expected_event[edge_now+2] = expected;
        port_reads++;
        corrected_reads += int'(damage[word] == 1);
        uncorrectable_reads += int'(damage[word] == 2);
      end
      if (port_mem_write && !(late_mode && write_blocked)) begin
        if (model_held_clear) begin
          clean[port_mem_addr] = zero_code;
          dead_clears++;
        end
        memory[port_mem_addr] = port_mem_wdata;
        damage[port_mem_addr] = 0;
        writebacks++;
      end
      if (owner_write) begin
        memory[touch_word] = clean[touch_word];
        damage[touch_word] = 0;
      end
      if (foreign_write) begin
        memory[foreign_word] = clean[foreign_word];
        damage[foreign_word] = 0;
      end

      // Touches mark every read in flight and drop the held word
      foreach (reads[index]) begin
        if (touched_now.exists(reads[index].addr)) reads[index].dirty = 1'b1;
      end
      if (expect_write_done) begin
        model_held = 1'b0;
      end else if (model_held && touched_now.exists(model_held_addr)) begin
        model_held = 1'b0;
        drops_by_touch++;
      end

      // A corrected read is held three edges after it, when no word is held or the held one left
      // at this edge
      while (reads.size() != 0 && edge_now - reads[0].edge_read == 3) begin
        read_model_t done = reads.pop_front();
        // A dead uncorrectable word is held as the cleared word
        if (done.damage == 0 || (done.damage == 2 && !done.dead)) continue;
        if (done.dirty) begin
          drops_by_touch++;
        end else if (model_held) begin
          drops_by_busy++;
        end else begin
          model_held = 1'b1;
          model_held_addr = done.addr;
          model_held_code = (done.damage == 2) ? zero_code : clean[done.addr];
          model_held_clear = done.damage == 2;
        end
      end
    end
  endtask

  initial begin
    fe_scrubber_take = 1'b0;
    alloc_hold_taken = 1'b0;
    stats_hold_taken = 1'b0;
    tap_hold_target = '{table_id: table_id_t'(ScrubTableNone), addr: '0};
    regs_scrubber_seek = 1'b0;
    regs_scrubber_seek_target = '0;
    access = '0;
    read_allowed = 1'b0;
    write_allowed = 1'b0;
    read_dead = 1'b0;
    touch_valid = '0;
    touch_addr = '0;
    late_touch_valid = '0;
    late_touch_addr = '0;
    read_blocked = 1'b0;
    write_blocked = 1'b0;
    encoder_data = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    run_sequencer();
    model_held = 1'b0;
    edge_now = 0;
    stream_mode = 1'b0;
    run_port(PortCycles);
    stream_mode = 1'b1;
    run_port(2 * PortDepth + 20);
    for (int unsigned addr = 0; addr < PortDepth; addr++) begin
      if (memory[addr] !== clean[addr]) fail($sformatf("stream: word %0d not written back", addr));
    end


    $display("port: %0d reads, %0d corrected, %0d uncorrectable, %0d write-backs, %0d dead words cleared, %0d dropped by a touch, %0d not held",
             port_reads, corrected_reads, uncorrectable_reads, writebacks, dead_clears,
             drops_by_touch, drops_by_busy);
    if (writebacks < 100 || drops_by_touch < 10 || uncorrectable_reads < 100 || dead_clears < 50)
    begin
      fail("port stimulus too weak");
    end

    // Late-blocked port, from its own reset
    reads.delete();
    expected_event.delete();
    late_mode = 1'b1;
    stream_mode = 1'b0;
    model_held = 1'b0;
    late_read_blocks = 0;
    late_write_blocks_kept = 0;
    late_write_blocks_dropped = 0;
    late_old_word_landed = 0;
    late_entry_writes = 0;
    @(negedge clk);
    late_rst_n = 1'b1;
    run_port(PortCycles);
    $display("late port: %0d blocked reads, %0d blocked write-backs kept and %0d dropped",
             late_read_blocks, late_write_blocks_kept, late_write_blocks_dropped);
    $display("late port: %0d old words written with an entry on them, %0d entry writes",
             late_old_word_landed, late_entry_writes);
    if (late_read_blocks < 100 || late_write_blocks_kept < 20 || late_write_blocks_dropped < 5
        || late_old_word_landed < 5) begin
      fail("late port stimulus too weak");
    end
    if (failures == 0) begin
      $display("TEST PASSED scrubber");
    end else begin
      $display("TEST FAILED scrubber: %0d mismatches", failures);
    end
    $finish;
  end

endmodule
