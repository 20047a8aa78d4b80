// Assertions of one fixed trie level, bound to every arl_fixed_level instance
// The checker looks at a few fields of each slot
/* verilator lint_off UNUSEDSIGNAL */
module arl_fixed_level_checker #(
    parameter  int unsigned Level         = 0,
    parameter  int unsigned Latency       = arl_pkg::FixedLevelLatency,
    parameter  int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth,
    localparam int unsigned MemTables     = 4
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input arl_pkg::slot_t                              prev_slot,
    input arl_pkg::action_result_t                     prev_action,
    input arl_pkg::slot_t                              next_slot,
    input arl_pkg::action_result_t                     next_action,
    input logic                                        init_done,
    input arl_pkg::ecc_event_t                         ecc_event,
    input logic                    [WalkInfoWidth-1:0] pe_walk_info,
    // RAM write enables and their three writers, indexed by memory id
    input logic                    [    MemTables-1:0] ram_write,
    input logic                    [    MemTables-1:0] table_write,
    input logic                    [    MemTables-1:0] pending_write,
    input logic                    [    MemTables-1:0] write_back
);

  import arl_pkg::*;

  localparam int unsigned WarmCycles = Latency + ActionLag + 1;

  // Cycles since reset, saturating, so that $past never looks into reset
  logic [7:0] warm_count_q;
  logic warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_count_q <= '0;
    end else if (!warm) begin
      warm_count_q <= warm_count_q + 8'd1;
    end
  end

  assign warm = warm_count_q >= 8'(WarmCycles);

  logic reads;
  logic token_reads;

  assign reads = (prev_slot.kind == SlotLookup || prev_slot.kind == SlotTokenLow
      || prev_slot.kind == SlotTokenHigh) && prev_slot.next_level == LevelIdWidth'(Level);
  assign token_reads = reads && prev_slot.kind != SlotLookup;

  // Every slot leaves exactly Latency cycles after it arrived, with its kind and identity
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_slot.kind == $past(
      prev_slot.kind, Latency
  ) && next_slot.tag == $past(
      prev_slot.tag, Latency
  ) && next_slot.seq == $past(
      prev_slot.seq, Latency
  ) && next_slot.vrf == $past(
      prev_slot.vrf, Latency
  ) && next_slot.family == $past(
      prev_slot.family, Latency
  ) && next_slot.key == $past(
      prev_slot.key, Latency
  ) && next_slot.hash == $past(
      prev_slot.hash, Latency
  ));

  a_slot_arrives :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_slot.kind != SlotIdle |-> ##Latency next_slot.kind == $past(
      prev_slot.kind, Latency
  ));

  // A slot that does not read here keeps its path and remembered match
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) warm && !$past(
      reads, Latency
  ) |-> next_slot.next_level == $past(
      prev_slot.next_level, Latency
  ) && next_slot.next_addr == $past(
      prev_slot.next_addr, Latency
  ) && next_slot.match_len == $past(
      prev_slot.match_len, Latency
  ) && next_slot.matched == $past(
      prev_slot.matched, Latency
  ) && next_slot.default_hit == $past(
      prev_slot.default_hit, Latency
  ));

  // The remembered length never shrinks
  a_match_len_grows :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_slot.match_len >= $past(
      prev_slot.match_len, Latency
  ));

  // An action follows exactly the slots that won here, two cycles behind them
  a_action_for_winners :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> next_action.valid == ($past(
      reads, Latency + ActionLag
  ) && $past(
      next_slot.match_len, ActionLag
  ) > $past(
      prev_slot.match_len, Latency + ActionLag
  )));

  a_action_error_valid :
  assert property (@(posedge clk) disable iff (!rst_n) next_action.error |-> next_action.valid);

  // A reading slot leaves toward the next level, a spare root or nowhere
  a_next_level :
  assert property (@(posedge clk) disable iff (!rst_n) warm && $past(
      reads, Latency
  ) |-> next_slot.next_level == LevelNone ||
      (Level < FixedLevels - 1 && next_slot.next_level == LevelIdWidth'(Level + 1)) ||
      (Level == FixedLevels - 1 && next_slot.next_level == LevelSpareFirst));

  a_walk_info_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      pe_walk_info[WalkInfoWidth-1] == $past(
      token_reads, Latency
  ));

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      next_slot.kind
  ) && !$isunknown(
      next_action.valid
  ) && !$isunknown(
      ecc_event
  ));

  a_prev_action_error_valid :
  assert property (@(posedge clk) disable iff (!rst_n) prev_action.error |-> prev_action.valid);

  // Write slots of the level's RAMs
  //
  // Each RAM is written only at its access point and only by the writer that the slot there
  // allows: the buffered table write in a table-write slot, a pending entry in write slot A or B,
  // and the scrub write-back in an idle slot or a scrub slot that names another memory. Lookups
  // and token slots read, and a scrub slot that names the memory reads it.
  localparam int unsigned ChildAccessDelay = 2;
  localparam int unsigned NodeTable = 32'(MemNode);
  localparam int unsigned ActionTable = 32'(MemAction);

  slot_kind_e [ChildAccessDelay-1:0] child_kind_q;
  table_id_t [ChildAccessDelay-1:0] child_target_q;
  slot_kind_e [MemTables-1:0] access_kind;
  table_id_t [MemTables-1:0] access_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      child_kind_q   <= {ChildAccessDelay{SlotIdle}};
      child_target_q <= '0;
    end else begin
      child_kind_q   <= {child_kind_q[ChildAccessDelay-2:0], prev_slot.kind};
      child_target_q <= {child_target_q[ChildAccessDelay-2:0], scrub_table_of(prev_slot)};
    end
  end

  function automatic table_id_t scrub_table_of(slot_t slot);
    scrub_target_t target;
    target = scrub_target_t'(slot.key[ScrubTargetWidth-1:0]);
    return target.table_id;
  endfunction

  always_comb begin
    for (int unsigned index = 0; index < MemTables; index++) begin
      access_kind[index]   = child_kind_q[ChildAccessDelay-1];
      access_target[index] = child_target_q[ChildAccessDelay-1];
    end
    access_kind[NodeTable]     = prev_slot.kind;
    access_target[NodeTable]   = scrub_table_of(prev_slot);
    access_kind[ActionTable]   = next_slot.kind;
    access_target[ActionTable] = scrub_table_of(next_slot);
  end

  for (genvar index = 0; index < MemTables; index++) begin : gen_table
    localparam table_id_t OwnTable = table_id_t'({4'(UnitFixedFirst + Level), 4'(index)});

    logic update_slot;
    logic free_slot;
    logic [2:0] writers;

    assign update_slot = access_kind[index] == SlotTableWrite
        || access_kind[index] == SlotWriteA || access_kind[index] == SlotWriteB;
    assign free_slot = access_kind[index] == SlotIdle
        || (access_kind[index] == SlotScrub && access_target[index] != OwnTable);
    assign writers = {table_write[index], pending_write[index], write_back[index]};

    ram_write_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_write[index] |-> update_slot || free_slot)
    else $error("memory %0d written in a slot of kind %0d", index, access_kind[index]);

    table_write_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        table_write[index] |-> access_kind[index] == SlotTableWrite)
    else $error("memory %0d: table write in a slot of kind %0d", index, access_kind[index]);

    pending_write_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending_write[index] |-> access_kind[index] == SlotWriteA
        || access_kind[index] == SlotWriteB)
    else $error("memory %0d: pending write in a slot of kind %0d", index, access_kind[index]);

    write_back_slot_a :
    assert property (@(posedge clk) disable iff (!rst_n) write_back[index] |-> free_slot)
    else $error("memory %0d: write-back in a slot of kind %0d", index, access_kind[index]);

    one_writer_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        writers
    ) && ram_write[index] == (|writers))
    else $error("memory %0d: writers %b meet at the RAM", index, writers);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind arl_fixed_level arl_fixed_level_checker #(
    .Level  (Level),
    .Latency(Latency)
) u_fixed_level_checker (
    .clk(clk),
    .rst_n(rst_n),
    .prev_slot(prev_slot),
    .prev_action(prev_action),
    .next_slot(next_slot),
    .next_action(next_action),
    .init_done(init_done),
    .ecc_event(ecc_event),
    .pe_walk_info(pe_walk_info),
    .ram_write({
      u_mem.u_action_ram.req && u_mem.u_action_ram.write,
      u_mem.u_pointer_ram.req && u_mem.u_pointer_ram.write,
      u_mem.u_length_ram.req && u_mem.u_length_ram.write,
      u_mem.u_node_ram.req && u_mem.u_node_ram.write
    }),
    .table_write({
      u_mem.u_write.action_write,
      u_mem.u_write.pointer_write,
      u_mem.u_write.length_write,
      u_mem.u_write.node_write
    }),
    .pending_write({
      u_mem.u_write.action_pending_write,
      u_mem.u_write.child_pending_write,
      u_mem.u_write.child_pending_write,
      u_mem.u_write.node_pending_write
    }),
    .write_back(u_mem.scrub_write)
);
