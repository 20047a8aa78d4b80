// Block state and the pass lists of the spare allocator.
// Every block has a state word in RAM (owned flag and owner tag). Grants and frees of the running
// pass wait in small flop lists until the walker settles or cancels the pass, and settled frees
// wait in one of two grace banks until their grace end. One list operation runs per cycle: a
// settle writes the state words and sends the block reports, a cancel or a grace end sends blocks
// back to their recycle FIFOs. A release reads its state word, checks it in the next cycle, writes
// it in the cycle after and answers in that cycle too. The scrubber reads and writes back state
// words on the RAM ports in cycles that the owner leaves free.
module arl_spare_alloc_blocks
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        grant_valid,
    input  logic                  [SpareBlockWidth-1:0] grant_block,
    input  logic                  [SpareLevelWidth-1:0] grant_level,
    input  owner_tag_t                                  grant_tag,
    input  alloc_free_t           [    SpareLevels-1:0] walk_alloc_free,
    input  logic                                        walker_alloc_settle,
    input  logic                                        walker_alloc_cancel,
    input  logic                                        walker_alloc_grace_end,
    input  alloc_release_t                              cp_alloc_release,
    output alloc_release_result_t                       alloc_cp_release_result,
    output alloc_report_t                               alloc_cp_report,
    output block_push_t                                 blocks_fifo_push,
    output logic                                        blocks_waiting,
    input  access_slot_t                                scrub_access,
    input  logic                                        scrub_dead,
    output logic                                        init_done,
    output ecc_event_t                                  ecc_event,
    output ecc_event_t                                  scrub_event,
    output logic                                        scrub_taken
);

  localparam int unsigned WordWidth = $bits(block_word_t);
  localparam int unsigned CodeWidth = ecc_code_width(WordWidth);
  localparam int unsigned GraceEntries = GraceBanks * ListEntries;
  localparam int unsigned GraceIndexWidth = $clog2(GraceEntries);
  localparam logic [7:0] TableId = {UnitAlloc, MemAllocState};

  // State RAM clear after reset
  logic clear_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_started_q <= 1'b0;
    end else begin
      clear_started_q <= 1'b1;
    end
  end

  // Grant list
  logic [ListEntries-1:0] grant_valid_q;
  logic [ListEntries-1:0] grant_settle_q;
  logic [ListEntries-1:0] grant_return_q;
  logic [ListEntries-1:0][SpareBlockWidth-1:0] grant_block_q;
  logic [ListEntries-1:0][SpareLevelWidth-1:0] grant_level_q;
  owner_tag_t [ListEntries-1:0] grant_tag_q;

  // Free list
  logic [ListEntries-1:0] free_valid_q;
  logic [ListEntries-1:0] free_issued_q;
  logic [ListEntries-1:0] free_done_q;
  logic [ListEntries-1:0] free_ok_q;
  logic [ListEntries-1:0][SpareBlockWidth-1:0] free_block_q;
  owner_tag_t [ListEntries-1:0] free_tag_q;

  // Grace banks, flattened as bank * ListEntries + entry
  logic [GraceEntries-1:0] grace_valid_q;
  logic [GraceEntries-1:0] grace_unsettled_q;
  logic [GraceEntries-1:0][SpareBlockWidth-1:0] grace_block_q;
  owner_tag_t [GraceEntries-1:0] grace_tag_q;
  logic [GraceBanks-1:0] grace_ended_q;
  logic settle_bank_q;
  logic end_bank_q;
  logic [1:0] grace_groups_q;

  // State RAM ports
  logic ram_read;
  logic [SpareBlockWidth-1:0] ram_read_block;
  logic ram_write;
  logic [SpareBlockWidth-1:0] ram_write_block;
  block_word_t ram_write_word;
  logic [CodeWidth-1:0] ram_wdata;
  logic [CodeWidth-1:0] ram_rdata;
  block_word_t ram_read_word;
  logic ram_read_corrected;
  logic ram_read_uncorrectable;
  logic forward_valid_q;
  block_word_t forward_word_q;
  block_word_t read_word;
  logic read_uncorrectable;

  // Read issue
  logic release_read;
  logic lookup_read;
  logic [ListIndexWidth-1:0] lookup_index;
  logic lookup_found;
  logic lookup_pending_q;
  logic [ListIndexWidth-1:0] lookup_index_q;

  // Release pipeline
  alloc_release_t release_q;
  logic release_accept;
  alloc_release_result_t release_result_q;
  alloc_release_t release_write_q;
  logic write_read_hit;
  logic release_read_hit;

  // List engine
  logic engine_stall;
  logic settle_found;
  logic [ListIndexWidth-1:0] settle_index;
  logic grace_settle_found;
  logic [GraceIndexWidth-1:0] grace_settle_index;
  logic grace_drain_found;
  logic [GraceIndexWidth-1:0] grace_drain_index;
  logic return_found;
  logic [ListIndexWidth-1:0] return_index;
  logic [GraceEntries-1:0] grace_drainable;

  logic op_settle_grant;
  logic op_settle_free;
  logic op_drain_grace;
  logic op_return_grant;

  alloc_report_t report_d;
  alloc_report_t report_q;
  block_push_t push_d;
  block_push_t push_q;

  // Entry picks
  always_comb begin
    lookup_found = 1'b0;
    lookup_index = '0;
    settle_found = 1'b0;
    settle_index = '0;
    return_found = 1'b0;
    return_index = '0;
    for (int entry = ListEntries - 1; entry >= 0; entry--) begin
      if (free_valid_q[entry] && !free_issued_q[entry]) begin
        lookup_found = 1'b1;
        lookup_index = ListIndexWidth'(entry);
      end
      if (grant_settle_q[entry]) begin
        settle_found = 1'b1;
        settle_index = ListIndexWidth'(entry);
      end
      if (grant_return_q[entry]) begin
        return_found = 1'b1;
        return_index = ListIndexWidth'(entry);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < GraceEntries; entry++) begin
      grace_drainable[entry] = grace_valid_q[entry] && !grace_unsettled_q[entry]
          && grace_ended_q[entry/ListEntries];
    end
    grace_settle_found = 1'b0;
    grace_settle_index = '0;
    grace_drain_found  = 1'b0;
    grace_drain_index  = '0;
    for (int entry = GraceEntries - 1; entry >= 0; entry--) begin
      if (grace_unsettled_q[entry]) begin
        grace_settle_found = 1'b1;
        grace_settle_index = GraceIndexWidth'(entry);
      end
      if (grace_drainable[entry]) begin
        grace_drain_found = 1'b1;
        grace_drain_index = GraceIndexWidth'(entry);
      end
    end
  end

  // Release reads win the read port, and lookups of walker frees fill the gaps
  assign release_read = cp_alloc_release.valid;
  assign lookup_read = !release_read && lookup_found && !walker_alloc_cancel;
  assign ram_read = release_read || lookup_read;
  assign ram_read_block = release_read ? cp_alloc_release.block : free_block_q[lookup_index];

  assign read_word = forward_valid_q ? forward_word_q : ram_read_word;
  assign read_uncorrectable = !forward_valid_q && ram_read_uncorrectable;

  // Release check, one cycle after the read
  assign release_accept = release_q.valid && !read_uncorrectable && read_word.owned
      && (read_word.tag == release_q.tag);

  // A read in the cycle of a release check returns the word from before that release's write,
  // which only lands in the next cycle. An accepted check forwards the released word instead.
  assign release_read_hit = ram_read && release_q.valid && (ram_read_block == release_q.block);

  // One list operation per cycle, except while a release holds the FIFO push and the report
  // (check cycle) or the write port (write cycle)
  assign engine_stall = release_q.valid || release_write_q.valid;
  assign op_settle_grant = !engine_stall && settle_found;
  assign op_settle_free = !engine_stall && !settle_found && grace_settle_found;
  assign op_drain_grace = !engine_stall && !settle_found && !grace_settle_found
      && grace_drain_found;
  assign op_return_grant = !engine_stall && !settle_found && !grace_settle_found
      && !grace_drain_found && return_found;

  always_comb begin
    ram_write = 1'b0;
    ram_write_block = '0;
    ram_write_word = '0;
    report_d = '0;
    push_d = '0;
    if (release_write_q.valid) begin
      ram_write = 1'b1;
      ram_write_block = release_write_q.block;
      ram_write_word = '{owned: 1'b0, tag: release_write_q.tag};
    end
    if (release_q.valid) begin
      if (release_accept) begin
        push_d = '{valid: 1'b1, block: release_q.block, level: release_q.tag.level};
      end else begin
        report_d = '{
            valid: 1'b1,
            kind: ReportRefused,
            block: release_q.block,
            tag: release_q.tag
        };
      end
    end else if (op_settle_grant) begin
      ram_write = 1'b1;
      ram_write_block = grant_block_q[settle_index];
      ram_write_word = '{owned: 1'b1, tag: grant_tag_q[settle_index]};
      report_d = '{
          valid: 1'b1,
          kind: ReportGrant,
          block: grant_block_q[settle_index],
          tag: grant_tag_q[settle_index]
      };
    end else if (op_settle_free) begin
      ram_write = 1'b1;
      ram_write_block = grace_block_q[grace_settle_index];
      ram_write_word = '{owned: 1'b0, tag: grace_tag_q[grace_settle_index]};
      report_d = '{
          valid: 1'b1,
          kind: ReportFree,
          block: grace_block_q[grace_settle_index],
          tag: grace_tag_q[grace_settle_index]
      };
    end else if (op_drain_grace) begin
      push_d = '{
          valid: 1'b1,
          block: grace_block_q[grace_drain_index],
          level: grace_tag_q[grace_drain_index].level
      };
    end else if (op_return_grant) begin
      push_d = '{
          valid: 1'b1,
          block: grant_block_q[return_index],
          level: grant_level_q[return_index]
      };
    end
  end

  // Read pipeline state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
      release_result_q <= '0;
      release_write_q <= '0;
      lookup_pending_q <= 1'b0;
      lookup_index_q <= '0;
      forward_valid_q <= 1'b0;
      report_q <= '0;
    end else begin
      release_q <= cp_alloc_release;
      release_result_q <= '{valid: release_q.valid, accepted: release_accept};
      release_write_q.valid <= release_accept;
      if (release_q.valid) begin
        release_write_q.block <= release_q.block;
        release_write_q.tag   <= release_q.tag;
      end
      lookup_pending_q <= lookup_read;
      lookup_index_q <= lookup_index;
      forward_valid_q <= write_read_hit || (release_read_hit && release_accept);
      report_q <= report_d;
    end
  end

  // A check that meets a write of its own block has read the released word already and is
  // refused, so the two forwards never both apply
  assign write_read_hit = ram_read && ram_write && (ram_read_block == ram_write_block);

  always_ff @(posedge clk) begin
    if (write_read_hit) begin
      forward_word_q <= ram_write_word;
    end else if (release_read_hit) begin
      forward_word_q <= '{owned: 1'b0, tag: release_q.tag};
    end
  end

  // The FIFO push leaves from a register, so the page counts see it one cycle after the list
  // entry left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= '0;
    end else begin
      push_q <= push_d;
    end
  end

  assign blocks_fifo_push = push_q;
  assign alloc_cp_report = report_q;
  assign alloc_cp_release_result = release_result_q;

  // Grant list update
  logic [ListEntries-1:0] grant_valid_d;
  logic [ListEntries-1:0] grant_insert;

  always_comb begin
    grant_valid_d = grant_valid_q;
    if (op_settle_grant) begin
      grant_valid_d[settle_index] = 1'b0;
    end
    if (op_return_grant) begin
      grant_valid_d[return_index] = 1'b0;
    end
    grant_insert = '0;
    for (int entry = ListEntries - 1; entry >= 0; entry--) begin
      if (!grant_valid_d[entry]) begin
        grant_insert = '0;
        grant_insert[entry] = grant_valid;
      end
    end
    grant_valid_d = grant_valid_d | grant_insert;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q  <= '0;
      grant_settle_q <= '0;
      grant_return_q <= '0;
    end else begin
      grant_valid_q <= grant_valid_d;
      if (walker_alloc_settle) begin
        grant_settle_q <= grant_valid_d;
      end else if (op_settle_grant) begin
        grant_settle_q[settle_index] <= 1'b0;
      end
      if (walker_alloc_cancel) begin
        grant_return_q <= grant_valid_d;
      end else if (op_return_grant) begin
        grant_return_q[return_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      if (grant_insert[entry]) begin
        grant_block_q[entry] <= grant_block;
        grant_level_q[entry] <= grant_level;
        grant_tag_q[entry]   <= grant_tag;
      end
    end
  end

  // Free list update. Up to one free per walk stage arrives in a cycle.
  logic [ListEntries-1:0] free_valid_d;
  logic [ListEntries-1:0] free_taken;
  logic [SpareLevels-1:0][ListEntries-1:0] free_insert;
  logic [ListEntries-1:0] free_clear;
  logic free_settle_q;
  logic free_settle_bank_q;
  logic free_copy;
  logic [ListEntries-1:0] free_new;
  logic [ListEntries-1:0] free_looked_up;

  // A settle may come while the state reads of the last frees are still out, so the accepted
  // frees move into their grace bank once every read has returned
  assign free_copy  = free_settle_q && !(|(free_valid_q & ~free_done_q));
  assign free_clear = (free_copy || walker_alloc_cancel) ? free_valid_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_settle_q <= 1'b0;
      free_settle_bank_q <= 1'b0;
    end else if (walker_alloc_settle) begin
      free_settle_q <= 1'b1;
      free_settle_bank_q <= settle_bank_q;
    end else if (free_copy || walker_alloc_cancel) begin
      free_settle_q <= 1'b0;
    end
  end

  always_comb begin
    free_taken  = free_valid_q & ~free_clear;
    free_insert = '0;
    for (int port = 0; port < SpareLevels; port++) begin
      for (int entry = ListEntries - 1; entry >= 0; entry--) begin
        if (!free_taken[entry]) begin
          free_insert[port] = '0;
          free_insert[port][entry] = walk_alloc_free[port].valid;
        end
      end
      free_taken = free_taken | free_insert[port];
    end
    free_valid_d = free_taken;
    free_new = free_insert[0];
    for (int port = 1; port < SpareLevels; port++) begin
      free_new = free_new | free_insert[port];
    end
  end

  // A lookup answer is dropped when its entry was cleared or reused in the meantime
  always_comb begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      free_looked_up[entry] = lookup_pending_q && (lookup_index_q == ListIndexWidth'(entry))
          && !free_clear[entry] && !free_new[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= '0;
      free_issued_q <= '0;
      free_done_q   <= '0;
    end else begin
      free_valid_q <= free_valid_d;
      for (int entry = 0; entry < ListEntries; entry++) begin
        if (free_clear[entry] || free_new[entry]) begin
          free_issued_q[entry] <= 1'b0;
          free_done_q[entry]   <= 1'b0;
        end else begin
          if (lookup_read && lookup_index == ListIndexWidth'(entry)) begin
            free_issued_q[entry] <= 1'b1;
          end
          if (free_looked_up[entry]) begin
            free_done_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // A free counts only for an owned block whose pointer (level, parent, position) matches
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ListEntries; entry++) begin
      for (int port = 0; port < SpareLevels; port++) begin
        if (free_insert[port][entry]) begin
          free_block_q[entry] <= walk_alloc_free[port].block;
          free_tag_q[entry]   <= walk_alloc_free[port].tag;
        end
      end
      if (free_looked_up[entry]) begin
        free_ok_q[entry] <= !read_uncorrectable && read_word.owned
            && read_word.tag.level == free_tag_q[entry].level
            && read_word.tag.parent == free_tag_q[entry].parent
            && read_word.tag.position == free_tag_q[entry].position;
        free_tag_q[entry] <= read_word.tag;
      end
    end
  end

  // Grace banks
  logic [GraceEntries-1:0] grace_fill;

  always_comb begin
    grace_fill = '0;
    if (free_copy) begin
      for (int entry = 0; entry < ListEntries; entry++) begin
        grace_fill[int'(free_settle_bank_q)*ListEntries+entry] = free_valid_q[entry]
            && free_ok_q[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_valid_q <= '0;
      grace_unsettled_q <= '0;
      grace_ended_q <= '0;
      settle_bank_q <= 1'b0;
      end_bank_q <= 1'b0;
      grace_groups_q <= '0;
    end else begin
      if (op_settle_free) begin
        grace_unsettled_q[grace_settle_index] <= 1'b0;
      end
      if (op_drain_grace) begin
        grace_valid_q[grace_drain_index] <= 1'b0;
      end
      for (int entry = 0; entry < GraceEntries; entry++) begin
        if (grace_fill[entry]) begin
          grace_valid_q[entry] <= 1'b1;
          grace_unsettled_q[entry] <= 1'b1;
        end
      end
      if (walker_alloc_settle) begin
        grace_ended_q[settle_bank_q] <= 1'b0;
        settle_bank_q <= !settle_bank_q;
      end
      if (walker_alloc_grace_end && grace_groups_q != '0) begin
        grace_ended_q[end_bank_q] <= 1'b1;
        end_bank_q <= !end_bank_q;
      end
      grace_groups_q <= grace_groups_q + 2'(walker_alloc_settle)
          - 2'(walker_alloc_grace_end && grace_groups_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < GraceEntries; entry++) begin
      if (grace_fill[entry]) begin
        grace_block_q[entry] <= free_block_q[entry%ListEntries];
        grace_tag_q[entry]   <= free_tag_q[entry%ListEntries];
      end
    end
  end

  // Blocks that are still live although no owner holds them
  assign blocks_waiting = free_settle_q || (|grace_valid_q) || (|grant_return_q) || push_q.valid;

  // State RAM
  arl_secded_enc #(
      .DataWidth(WordWidth)
  ) u_encoder (
      .data(ram_write_word),
      .code(ram_wdata)
  );

  arl_scrubbed_1r1w #(
      .Width    (WordWidth),
      .Depth    (SpareBlocks),
      .TileDepth(AllocTileDepth),
      .TableId  (TableId)
  ) u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req      (ram_read),
      .rd_addr     (ram_read_block),
      .rdata       (ram_rdata),
      .wr_req      (ram_write),
      .wr_addr     (ram_write_block),
      .wdata       (ram_wdata),
      .clear_start (!clear_started_q),
      .clear_done  (init_done),
      .scrub_access(scrub_access),
      .scrub_dead  (scrub_dead),
      .scrub_taken (scrub_taken),
      .scrub_event (scrub_event)
  );

  arl_secded_dec #(
      .DataWidth(WordWidth)
  ) u_decoder (
      .code         (ram_rdata),
      .data         (ram_read_word),
      .corrected    (ram_read_corrected),
      .uncorrectable(ram_read_uncorrectable)
  );

  // Address of the owner's last read, for the event
  logic [SpareBlockWidth-1:0] read_block_q;

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_block_q <= ram_read_block;
    end
  end

  assign ecc_event = ecc_event_of(
      (release_q.valid || lookup_pending_q) && !forward_valid_q && ram_read_corrected,
      (release_q.valid || lookup_pending_q) && read_uncorrectable,
      EccSourceUpdate,
      TableId,
      TableWriteAddrWidth'(read_block_q)
  );

endmodule
