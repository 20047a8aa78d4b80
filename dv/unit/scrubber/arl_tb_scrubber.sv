// Scrub sequencer and scrub port unit test, each against its own model

// Testbench code: processes drive at the falling edge with blocking assignments and keep plain
// integer arithmetic, so these style checks do not apply here.
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

bind arl_scrub_port arl_scrubber_checker #(
    .Depth  (Depth),
    .TableId(TableId),
    .Touches(Touches)
) u_scrubber_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .access        (access),
    .read_allowed  (read_allowed),
    .write_allowed (write_allowed),
    .touch_valid   (touch_valid),
    .touch_addr    (touch_addr),
    .port_mem_read (port_mem_read),
    .port_mem_write(port_mem_write),
    .port_mem_addr (port_mem_addr),
    .held_valid    (held_valid),
    .scrub_event   (scrub_event)
);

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

  arl_scrubber u_scrubber (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_scrubber_take         (fe_scrubber_take),
      .regs_scrubber_seek       (regs_scrubber_seek),
      .regs_scrubber_seek_target(regs_scrubber_seek_target),
      .scrubber_fe_target       (scrubber_fe_target),
      .scrubber_regs_status     (scrubber_regs_status)
  );

  // Walk order and depths as the microarchitecture document lists them
  typedef struct {
    logic [7:0]  id;
    int unsigned depth;
  } walk_model_t;

  walk_model_t walk_model[$];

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
    walk_model.push_back('{8'h90, 8192});
    walk_model.push_back('{8'h91, 8192});
    walk_model.push_back('{8'h92, 8192});
    walk_model.push_back('{8'h93, 8192});
    walk_model.push_back('{8'hA0, 4096});
    walk_model.push_back('{8'hA1, 4096});
  endfunction

  int unsigned model_table;
  int unsigned model_addr;
  int unsigned model_passes;
  bit model_gap;
  int unsigned reads_seen;
  int unsigned gaps_seen;
  int unsigned boundaries_seen;

  task automatic check_sequencer_outputs();
    /*verilator no_inline_task*/
    if (model_gap) begin
      if (scrubber_fe_target.table_id !== table_id_t'(ScrubTableNone)) begin
        fail($sformatf("gap slot names table %h", scrubber_fe_target.table_id));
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
  endtask

  // One cycle: drive take and seek, check, advance the model at the edge
  task automatic sequencer_cycle(input bit take, input bit seek, input logic [7:0] seek_id,
                                 input int unsigned seek_addr);
    /*verilator no_inline_task*/
    int unsigned found;
    @(negedge clk);
    fe_scrubber_take = take;
    regs_scrubber_seek = seek;
    regs_scrubber_seek_target = '{table_id: table_id_t'(seek_id), addr: 24'(seek_addr)};
    check_sequencer_outputs();
    @(posedge clk);
    #1;
    if (seek) begin
      found = walk_model.size();
      foreach (walk_model[index]) if (walk_model[index].id == seek_id) found = index;
      if (found < walk_model.size()) begin
        model_table = found;
        model_addr = (seek_addr < walk_model[found].depth) ? seek_addr : 0;
        model_gap = 1'b0;
      end
      return;
    end
    if (!take) return;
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
      if (model_table == walk_model.size()) begin
        model_table = 0;
        model_passes++;
      end
    end
  endtask

  task automatic run_sequencer();
    /*verilator no_inline_task*/
    build_walk_model();
    model_table = 0;
    model_addr = 0;
    model_passes = 0;
    model_gap = 1'b0;

    // Random takes from reset
    repeat (3000) sequencer_cycle(($urandom % 3) != 0, 1'b0, '0, 0);

    // Across every table boundary: seek a few words before the end and walk over it
    foreach (walk_model[index]) begin
      sequencer_cycle(1'b0, 1'b1, walk_model[index].id, walk_model[index].depth - 3);
      repeat (14) sequencer_cycle(($urandom % 4) != 0, 1'b0, '0, 0);
    end

    // Two full wraps of the last table, and a seek to an unknown table and beyond a depth
    repeat (2) begin
      sequencer_cycle(1'b0, 1'b1, 8'hA1, 4090);
      repeat (20) sequencer_cycle(1'b1, 1'b0, '0, 0);
    end
    sequencer_cycle(1'b0, 1'b1, 8'h55, 7);
    repeat (5) sequencer_cycle(1'b1, 1'b0, '0, 0);
    sequencer_cycle(1'b0, 1'b1, 8'h13, 1 << 23);
    repeat (5) sequencer_cycle(1'b1, 1'b0, '0, 0);
    sequencer_cycle(1'b0, 1'b1, 8'h23, 100);
    repeat (5) sequencer_cycle(1'b1, 1'b1, 8'h60, 5);
    repeat (9) sequencer_cycle(1'b1, 1'b0, '0, 0);

    if (boundaries_seen < walk_model.size() || model_passes < 2 || gaps_seen == 0) begin
      fail($sformatf("sequencer walk too short: %0d boundaries, %0d passes", boundaries_seen,
           model_passes));
    end
    $display("sequencer: %0d reads, %0d gaps, %0d table boundaries, %0d passes", reads_seen,
             gaps_seen, boundaries_seen, model_passes);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Scrub port
  // -----------------------------------------------------------------------------------------------

  access_slot_t access;
  logic read_allowed;
  logic write_allowed;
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
      .touch_valid   (touch_valid),
      .touch_addr    (touch_addr),
      .port_mem_read (port_mem_read),
      .port_mem_write(port_mem_write),
      .port_mem_addr (port_mem_addr),
      .port_mem_wdata(port_mem_wdata),
      .mem_port_rdata(mem_port_rdata),
      .held_valid    (held_valid),
      .held_addr     (held_addr),
      .scrub_event   (scrub_event)
  );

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
    bit dirty;
    longint edge_read;
  } read_model_t;

  read_model_t reads[$];
  bit model_held;
  int unsigned model_held_addr;
  logic [PortCode-1:0] model_held_code;
  ecc_event_t expected_event[longint];
  longint edge_now;
  int unsigned port_reads;
  int unsigned corrected_reads;
  int unsigned uncorrectable_reads;
  int unsigned writebacks;
  int unsigned drops_by_touch;
  int unsigned drops_by_busy;

  // Stream mode: every word damaged once, then read slots and empty slots alternate over all words
  bit stream_mode;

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

    for (int unsigned addr = 0; addr < PortDepth; addr++) begin
      new_clean_word(addr);
      memory[addr] = clean[addr];
      damage[addr] = 0;
      if (stream_mode) damage_word(addr, 1);
    end

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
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
      if (!stream_mode && ($urandom % 20) == 0) begin
        int unsigned word = (($urandom % 3) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
        damage_word(word, (($urandom % 3) == 0) ? 2 : 1);
      end

      // Slot at the access point
      kind = stream_mode ? ((cycle % 2 == 0 && cycle / 2 < PortDepth) ? 0 : 4) : ($urandom % 10);
      next_access = '0;
      next_access.target.table_id = table_id_t'(ScrubTableNone);
      if (kind < 4) begin
        next_access.free = 1'b1;
        next_access.target.table_id = table_id_t'(PortTable);
        next_access.target.addr = stream_mode ? (cycle / 2)
            : (($urandom % 2) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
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
      write_allowed = stream_mode || (($urandom % 6) != 0);

      // The owner writes only in a slot that uses the memory, a pending entry can come any time
      owner_write = !stream_mode && !next_access.free && (($urandom % 3) == 0);
      touch_word = (($urandom % 2) == 0) ? ($urandom % 4) : ($urandom % PortDepth);
      pending_touch = !stream_mode && (($urandom % 25) == 0);
      pending_word = $urandom % PortDepth;
      touch_valid = {pending_touch, owner_write};
      touch_addr[0] = touch_word;
      touch_addr[1] = pending_word;
      if (owner_write) new_clean_word(touch_word);

      // Expected port outputs in this cycle
      touched_now.delete();
      if (owner_write) touched_now[touch_word] = 1'b1;
      if (pending_touch) touched_now[pending_word] = 1'b1;
      expect_read = next_access.free && read_allowed
          && next_access.target.table_id == table_id_t'(PortTable);
      expect_write = model_held && next_access.free && !expect_read && write_allowed
          && !touched_now.exists(model_held_addr);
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
      if (port_mem_write && port_mem_wdata !== clean[port_mem_addr]) begin
        fail($sformatf("cycle %0d: write-back puts an old word over word %0d", cycle,
             port_mem_addr));
      end

      @(posedge clk);
      edge_now++;

      // Memory at the edge: read data, then writes
      if (port_mem_read) mem_port_rdata <= memory[port_mem_addr];
      if (expect_read) begin
        int unsigned word = next_access.target.addr;
        ecc_event_t expected = '0;
        reads.push_back('{word, damage[word], 1'b0, edge_now});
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
      if (port_mem_write) begin
        memory[port_mem_addr] = port_mem_wdata;
        damage[port_mem_addr] = 0;
        writebacks++;
      end
      if (owner_write) begin
        memory[touch_word] = clean[touch_word];
        damage[touch_word] = 0;
      end

      // Touches mark every read in flight and drop the held word
      foreach (reads[index]) begin
        if (touched_now.exists(reads[index].addr)) reads[index].dirty = 1'b1;
      end
      if (expect_write) begin
        model_held = 1'b0;
      end else if (model_held && touched_now.exists(model_held_addr)) begin
        model_held = 1'b0;
        drops_by_touch++;
      end

      // A corrected read is held three edges after it, when no word is held or the held one left
      // at this edge
      while (reads.size() != 0 && edge_now - reads[0].edge_read == 3) begin
        read_model_t done = reads.pop_front();
        if (done.damage != 1) continue;
        if (done.dirty) begin
          drops_by_touch++;
        end else if (model_held) begin
          drops_by_busy++;
        end else begin
          model_held = 1'b1;
          model_held_addr = done.addr;
          model_held_code = clean[done.addr];
        end
      end
    end
  endtask

  initial begin
    fe_scrubber_take = 1'b0;
    regs_scrubber_seek = 1'b0;
    regs_scrubber_seek_target = '0;
    access = '0;
    read_allowed = 1'b0;
    write_allowed = 1'b0;
    touch_valid = '0;
    touch_addr = '0;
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

    $display("port: %0d reads, %0d corrected, %0d uncorrectable, %0d write-backs, %0d dropped by a touch, %0d not held",
             port_reads, corrected_reads, uncorrectable_reads, writebacks, drops_by_touch,
             drops_by_busy);
    if (writebacks < 100 || drops_by_touch < 10 || uncorrectable_reads < 100) begin
      fail("port stimulus too weak");
    end
    if (failures == 0) begin
      $display("TEST PASSED scrubber");
    end else begin
      $display("TEST FAILED scrubber: %0d mismatches", failures);
    end
    $finish;
  end

endmodule
