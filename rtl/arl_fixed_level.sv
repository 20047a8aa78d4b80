// One fixed trie level: level memory controller and compare engine
//
// A slot whose next node sits at this level reads the node word in its first cycle and reaches
// the compare engine with the corrected word one cycle later, or two on the deep levels where the
// read data is registered once more. The engine then takes four cycles, so every slot leaves
// exactly Latency cycles after it arrived and a winning slot's action follows two cycles behind.
module arl_fixed_level #(
    parameter int unsigned Level = 0,
    parameter int unsigned NodeDepth = arl_pkg::FixedNodeDepth[Level],
    parameter int unsigned ActionDepth = arl_pkg::FixedActionDepth[Level],
    parameter int unsigned Latency = arl_pkg::FixedLevelLatency,
    localparam int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  arl_pkg::slot_t                                    prev_slot,
    input  arl_pkg::action_result_t                           prev_action,
    output arl_pkg::slot_t                                    next_slot,
    output arl_pkg::action_result_t                           next_action,
    input  arl_pkg::table_write_t                             cp_table_write,
    output logic                                              init_done,
    output arl_pkg::ecc_event_t                               ecc_event,
    output arl_pkg::ecc_event_t                               scrub_event,
    output logic                          [WalkInfoWidth-1:0] pe_walk_info,
    // Update walk
    input  arl_walk_pkg::walk_token_t                         walker_walk_token,
    input  arl_walk_pkg::walk_control_t                       walker_walk_control,
    input  arl_walk_pkg::walk_bound_t     [              1:0] prev_walk_bound,
    output arl_walk_pkg::walk_bound_t     [              1:0] next_walk_bound,
    output arl_walk_pkg::walk_status_t                        walk_status,
    output arl_walk_pkg::alloc_request_t                      walk_alloc_request,
    input  arl_walk_pkg::alloc_response_t                     alloc_walk_response,
    output arl_walk_pkg::alloc_free_t                         walk_alloc_free,
    input  arl_walk_pkg::walk_amend_t                         next_walk_amend,
    output arl_walk_pkg::walk_amend_t                         prev_walk_amend
);

  import arl_pkg::*;

  localparam int unsigned EngineStages = 4;
  localparam int unsigned ReadCycles = Latency - EngineStages;
  localparam bit DeepRead = ReadCycles == 2;

  if (Latency != FixedLevelLatency && Latency != DeepLevelLatency) begin : gen_bad_latency
    $error("arl_fixed_level: Latency must be %0d or %0d", FixedLevelLatency, DeepLevelLatency);
  end

  // ---------------------------------------------------------------------------------------------
  // Node access point
  // ---------------------------------------------------------------------------------------------

  logic read_s0;
  logic table_write_s0;

  assign read_s0 = (prev_slot.kind == SlotLookup || prev_slot.kind == SlotTokenLow
      || prev_slot.kind == SlotTokenHigh) && prev_slot.next_level == LevelIdWidth'(Level);
  assign table_write_s0 = prev_slot.kind == SlotTableWrite;

  // ---------------------------------------------------------------------------------------------
  // Slot and action delay up to the compare engine
  // ---------------------------------------------------------------------------------------------

  slot_t [ReadCycles-1:0] read_slot_q;
  logic  [ReadCycles-1:0] read_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
      read_flag_q <= '0;
    end else begin
      read_slot_q[0] <= prev_slot;
      read_flag_q[0] <= read_s0;
      for (int unsigned stage = 1; stage < ReadCycles; stage++) begin
        read_slot_q[stage] <= read_slot_q[stage-1];
        read_flag_q[stage] <= read_flag_q[stage-1];
      end
    end
  end

  // The action of the level above lands two cycles after its slot, which is engine stage 1 on the
  // normal levels and one cycle early on the deep ones.
  action_result_t engine_action;

  if (DeepRead) begin : gen_action_delay
    action_result_t prev_action_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_action_q <= '0;
      end else begin
        prev_action_q <= prev_action;
      end
    end

    assign engine_action = prev_action_q;
  end else begin : gen_action_direct
    assign engine_action = prev_action;
  end

  // ---------------------------------------------------------------------------------------------
  // Memories and engine
  // ---------------------------------------------------------------------------------------------

  fixed_node_t mem_pe_node;
  leaf_ext_t mem_pe_leaf_ext;
  logic mem_pe_node_error;
  length_word_t mem_pe_length;
  pointer_word_t mem_pe_pointer;
  logic mem_pe_child_error;
  logic pe_mem_action_read;
  logic [ActionAddrWidth-1:0] pe_mem_action_addr;
  logic action_write_slot;
  logic walk_mem_clear;
  logic [1:0] walk_mem_child_park;
  arl_walk_pkg::fixed_child_entry_t [1:0] walk_mem_child_entry;
  logic [1:0] walk_mem_leaf_park;
  arl_walk_pkg::fixed_leaf_entry_t [1:0] walk_mem_leaf_entry;
  logic [1:0] node_pending_slot;
  logic [1:0] action_pending_slot;

  // Write slots A and B pass the node table first and the action table as they leave
  assign node_pending_slot[0]   = prev_slot.kind == SlotWriteA;
  assign node_pending_slot[1]   = prev_slot.kind == SlotWriteB;
  assign action_pending_slot[0] = next_slot.kind == SlotWriteA;
  assign action_pending_slot[1] = next_slot.kind == SlotWriteB;

  arl_level_mem #(
      .Level      (Level),
      .NodeDepth  (NodeDepth),
      .ActionDepth(ActionDepth),
      .DeepRead   (DeepRead)
  ) u_mem (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cp_table_write               (cp_table_write),
      .level_mem_node_read          (read_s0),
      .level_mem_node_addr          (prev_slot.next_addr),
      .level_mem_node_write_slot    (table_write_s0),
      .level_mem_node_write_seq     (prev_slot.seq),
      .level_mem_node_access        (access_slot_of(prev_slot.kind, prev_slot.key[ScrubTargetWidth-1:0])),
      .mem_pe_node                  (mem_pe_node),
      .mem_pe_leaf_ext              (mem_pe_leaf_ext),
      .mem_pe_node_error            (mem_pe_node_error),
      .mem_pe_length                (mem_pe_length),
      .mem_pe_pointer               (mem_pe_pointer),
      .mem_pe_child_error           (mem_pe_child_error),
      .pe_mem_action_read           (pe_mem_action_read),
      .pe_mem_action_addr           (pe_mem_action_addr),
      .level_mem_action_write_slot  (action_write_slot),
      .level_mem_action_write_seq   (next_slot.seq),
      .level_mem_action_access      (access_slot_of(next_slot.kind, next_slot.key[ScrubTargetWidth-1:0])),
      .next_action                  (next_action),
      .ecc_event                    (ecc_event),
      .scrub_event                  (scrub_event),
      .init_done                    (init_done),
      .walk_mem_clear               (walk_mem_clear),
      .walk_mem_child_park          (walk_mem_child_park),
      .walk_mem_child_entry         (walk_mem_child_entry),
      .walk_mem_leaf_park           (walk_mem_leaf_park),
      .walk_mem_leaf_entry          (walk_mem_leaf_entry),
      .level_mem_node_pending_slot  (node_pending_slot),
      .level_mem_action_pending_slot(action_pending_slot)
  );

  // Action table access point is the slot's first cycle on next_slot
  assign action_write_slot = next_slot.kind == SlotTableWrite;

  arl_fixed_pe #(
      .Level(Level)
  ) u_pe (
      .clk               (clk),
      .rst_n             (rst_n),
      .level_pe_slot     (read_slot_q[ReadCycles-1]),
      .level_pe_read     (read_flag_q[ReadCycles-1]),
      .mem_pe_node       (mem_pe_node),
      .mem_pe_leaf_ext   (mem_pe_leaf_ext),
      .mem_pe_node_error (mem_pe_node_error),
      .level_pe_action   (engine_action),
      .mem_pe_length     (mem_pe_length),
      .mem_pe_pointer    (mem_pe_pointer),
      .mem_pe_child_error(mem_pe_child_error),
      .pe_level_slot     (next_slot),
      .pe_mem_action_read(pe_mem_action_read),
      .pe_mem_action_addr(pe_mem_action_addr),
      .pe_walk_info      (pe_walk_info)
  );

  // ---------------------------------------------------------------------------------------------
  // Update walk
  // ---------------------------------------------------------------------------------------------

  logic [1:0] walk_node_read;

  assign walk_node_read[0] = read_flag_q[ReadCycles-1]
      && read_slot_q[ReadCycles-1].kind == SlotTokenLow;
  assign walk_node_read[1] = read_flag_q[ReadCycles-1]
      && read_slot_q[ReadCycles-1].kind == SlotTokenHigh;

  arl_walk_stage #(
      .Level(Level)
  ) u_walk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walker_walk_token   (walker_walk_token),
      .walker_walk_control (walker_walk_control),
      .prev_walk_bound     (prev_walk_bound),
      .next_walk_bound     (next_walk_bound),
      .walk_status         (walk_status),
      .walk_alloc_request  (walk_alloc_request),
      .alloc_walk_response (alloc_walk_response),
      .walk_alloc_free     (walk_alloc_free),
      .next_walk_amend     (next_walk_amend),
      .prev_walk_amend     (prev_walk_amend),
      .level_walk_node_read(walk_node_read),
      .mem_walk_node       (mem_pe_node),
      .mem_walk_leaf_ext   (mem_pe_leaf_ext),
      .mem_walk_length     (mem_pe_length),
      .mem_walk_pointer    (mem_pe_pointer),
      .pe_walk_info        (pe_walk_info),
      .level_walk_slot     (next_slot),
      .walk_mem_clear      (walk_mem_clear),
      .walk_mem_child_park (walk_mem_child_park),
      .walk_mem_child_entry(walk_mem_child_entry),
      .walk_mem_leaf_park  (walk_mem_leaf_park),
      .walk_mem_leaf_entry (walk_mem_leaf_entry)
  );

endmodule
