# m45: the stage 4 finish of arl_spare_walk taken as stage_q[4] || edit_a_valid_e4.
# Lane A's valid pipeline is started by the same strobe as stage_q and has the same reset, so
# edit_a_valid_e4 equals stage_q[4] in every cycle and both forms of finish_e4 agree. Miter of
# the original and the mutant walk stage with shared inputs, for spare levels 1 to 3. Storage
# without reset starts equal in both copies. Every output and every register is compared, those
# of the two node edits included. The node edits index the counter array with a branch of 0
# minus 1, which reads past its end when the walk info is not one the PE can produce. That x is
# tied to zero in both copies alike, so the copies stay comparable.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top arl_miter arl_pkg.sv arl_walk_pkg.sv arl_spare_pkg.sv arl_spare_node_edit.sv arl_spare_walk.sv mutant.sv miter.sv
prep -top arl_miter
techmap -map +/techmap.v t:$shiftx
setundef -zero
opt_clean

[files]
rtl/arl_pkg.sv
rtl/arl_walk_pkg.sv
rtl/arl_spare_pkg.sv
rtl/arl_spare_node_edit.sv
rtl/arl_spare_walk.sv
mutant.sv

[file miter.sv]
`define SAME_REGISTER(path) \
  if (first_q) assume (u_gold.path == u_gate.path); \
  assert (u_gold.path == u_gate.path);

module arl_miter
  import arl_pkg::*;
  import arl_spare_pkg::*;
  import arl_walk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input walk_token_t            walker_walk_token,
    input walk_control_t          walker_walk_control,
    input walk_bound_t      [1:0] prev_walk_bound,
    input alloc_response_t        alloc_walk_response,
    input walk_amend_t            next_walk_amend,
    input slot_kind_e             level_walk_kind_s3,
    input logic                   level_walk_read_s3,
    input spare_node_resp_t       mem_walk_node_s3,
    input spare_walk_info_t       pe_walk_info,
    input slot_t                  level_walk_slot
);

  typedef struct packed {
    walk_bound_t [1:0]   next_walk_bound;
    walk_status_t        walk_status;
    alloc_request_t      walk_alloc_request;
    alloc_free_t         walk_alloc_free;
    walk_amend_t         prev_walk_amend;
    spare_pending_load_t walk_mem_pending;
  } outputs_t;

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  for (genvar level = 1; level <= SpareLevels; level++) begin : gen_level
    outputs_t gold;
    outputs_t gate;

    arl_spare_walk #(
        .SpareLevel(level)
    ) u_gold (
        .clk, .rst_n, .walker_walk_token, .walker_walk_control, .prev_walk_bound,
        .alloc_walk_response, .next_walk_amend, .level_walk_kind_s3, .level_walk_read_s3,
        .mem_walk_node_s3, .pe_walk_info, .level_walk_slot,
        .next_walk_bound   (gold.next_walk_bound),
        .walk_status       (gold.walk_status),
        .walk_alloc_request(gold.walk_alloc_request),
        .walk_alloc_free   (gold.walk_alloc_free),
        .prev_walk_amend   (gold.prev_walk_amend),
        .walk_mem_pending  (gold.walk_mem_pending)
    );

    arl_spare_walk_mutant #(
        .SpareLevel(level)
    ) u_gate (
        .clk, .rst_n, .walker_walk_token, .walker_walk_control, .prev_walk_bound,
        .alloc_walk_response, .next_walk_amend, .level_walk_kind_s3, .level_walk_read_s3,
        .mem_walk_node_s3, .pe_walk_info, .level_walk_slot,
        .next_walk_bound   (gate.next_walk_bound),
        .walk_status       (gate.walk_status),
        .walk_alloc_request(gate.walk_alloc_request),
        .walk_alloc_free   (gate.walk_alloc_free),
        .prev_walk_amend   (gate.prev_walk_amend),
        .walk_mem_pending  (gate.walk_mem_pending)
    );

    // Ports
    always_comb begin
      assert (gold.next_walk_bound == gate.next_walk_bound);
      assert (gold.walk_status == gate.walk_status);
      assert (gold.walk_alloc_request == gate.walk_alloc_request);
      assert (gold.walk_alloc_free == gate.walk_alloc_free);
      assert (gold.prev_walk_amend == gate.prev_walk_amend);
      assert (gold.walk_mem_pending == gate.walk_mem_pending);
    end

    // Every register of both copies, equal at power-up and then in every cycle
    always_comb begin
      `SAME_REGISTER(active_q)
      `SAME_REGISTER(amend_seen_q)
      `SAME_REGISTER(armed_q)
      `SAME_REGISTER(block_a_q)
      `SAME_REGISTER(entry_a_q)
      `SAME_REGISTER(entry_b_q)
      `SAME_REGISTER(free_a_q)
      `SAME_REGISTER(free_b_q)
      `SAME_REGISTER(free_block_a_q)
      `SAME_REGISTER(free_block_b_q)
      `SAME_REGISTER(granted_a_q)
      `SAME_REGISTER(high_info_q)
      `SAME_REGISTER(high_word_q)
      `SAME_REGISTER(judge_j0)
      `SAME_REGISTER(load_a_q)
      `SAME_REGISTER(load_b_q)
      `SAME_REGISTER(low_info_q)
      `SAME_REGISTER(low_word_q)
      `SAME_REGISTER(need_block_b_q)
      `SAME_REGISTER(prev_bound_q)
      `SAME_REGISTER(requested_q)
      `SAME_REGISTER(result_q)
      `SAME_REGISTER(shared_q)
      `SAME_REGISTER(stage_q)
      // Node edit of entry A
      `SAME_REGISTER(u_edit_a.action_slot_e3)
      `SAME_REGISTER(u_edit_a.action_valid_e3)
      `SAME_REGISTER(u_edit_a.bound_e1)
      `SAME_REGISTER(u_edit_a.bound_e2)
      `SAME_REGISTER(u_edit_a.bound_e3)
      `SAME_REGISTER(u_edit_a.counted_e1)
      `SAME_REGISTER(u_edit_a.down_create_e1)
      `SAME_REGISTER(u_edit_a.down_create_e2)
      `SAME_REGISTER(u_edit_a.down_create_e3)
      `SAME_REGISTER(u_edit_a.down_read_e1)
      `SAME_REGISTER(u_edit_a.down_read_e2)
      `SAME_REGISTER(u_edit_a.down_read_e3)
      `SAME_REGISTER(u_edit_a.edit_walk_action_slot_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_action_valid_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_bad_e1)
      `SAME_REGISTER(u_edit_a.edit_walk_changed_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_emptied_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_image_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_need_block_e1)
      `SAME_REGISTER(u_edit_a.edit_walk_rebuild_e1)
      `SAME_REGISTER(u_edit_a.edit_walk_result_e4)
      `SAME_REGISTER(u_edit_a.edit_walk_valid_e4)
      `SAME_REGISTER(u_edit_a.equal_here_e1)
      `SAME_REGISTER(u_edit_a.found_here_e2)
      `SAME_REGISTER(u_edit_a.found_here_e3)
      `SAME_REGISTER(u_edit_a.high_branch_e2)
      `SAME_REGISTER(u_edit_a.high_branch_e3)
      `SAME_REGISTER(u_edit_a.image_e1)
      `SAME_REGISTER(u_edit_a.image_e2)
      `SAME_REGISTER(u_edit_a.image_e3)
      `SAME_REGISTER(u_edit_a.insert_e1)
      `SAME_REGISTER(u_edit_a.insert_e2)
      `SAME_REGISTER(u_edit_a.insert_e3)
      `SAME_REGISTER(u_edit_a.low_branch_e2)
      `SAME_REGISTER(u_edit_a.low_branch_e3)
      `SAME_REGISTER(u_edit_a.original_e2)
      `SAME_REGISTER(u_edit_a.original_e3)
      `SAME_REGISTER(u_edit_a.remembered_e3)
      `SAME_REGISTER(u_edit_a.removal_e1)
      `SAME_REGISTER(u_edit_a.removal_e2)
      `SAME_REGISTER(u_edit_a.removal_e3)
      `SAME_REGISTER(u_edit_a.set_end_e2)
      `SAME_REGISTER(u_edit_a.set_first_e2)
      `SAME_REGISTER(u_edit_a.valid_e1)
      `SAME_REGISTER(u_edit_a.valid_e2)
      `SAME_REGISTER(u_edit_a.valid_e3)
      // Node edit of entry B
      `SAME_REGISTER(u_edit_b.action_slot_e3)
      `SAME_REGISTER(u_edit_b.action_valid_e3)
      `SAME_REGISTER(u_edit_b.bound_e1)
      `SAME_REGISTER(u_edit_b.bound_e2)
      `SAME_REGISTER(u_edit_b.bound_e3)
      `SAME_REGISTER(u_edit_b.counted_e1)
      `SAME_REGISTER(u_edit_b.down_create_e1)
      `SAME_REGISTER(u_edit_b.down_create_e2)
      `SAME_REGISTER(u_edit_b.down_create_e3)
      `SAME_REGISTER(u_edit_b.down_read_e1)
      `SAME_REGISTER(u_edit_b.down_read_e2)
      `SAME_REGISTER(u_edit_b.down_read_e3)
      `SAME_REGISTER(u_edit_b.edit_walk_action_slot_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_action_valid_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_bad_e1)
      `SAME_REGISTER(u_edit_b.edit_walk_changed_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_emptied_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_image_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_need_block_e1)
      `SAME_REGISTER(u_edit_b.edit_walk_rebuild_e1)
      `SAME_REGISTER(u_edit_b.edit_walk_result_e4)
      `SAME_REGISTER(u_edit_b.edit_walk_valid_e4)
      `SAME_REGISTER(u_edit_b.equal_here_e1)
      `SAME_REGISTER(u_edit_b.found_here_e2)
      `SAME_REGISTER(u_edit_b.found_here_e3)
      `SAME_REGISTER(u_edit_b.high_branch_e2)
      `SAME_REGISTER(u_edit_b.high_branch_e3)
      `SAME_REGISTER(u_edit_b.image_e1)
      `SAME_REGISTER(u_edit_b.image_e2)
      `SAME_REGISTER(u_edit_b.image_e3)
      `SAME_REGISTER(u_edit_b.insert_e1)
      `SAME_REGISTER(u_edit_b.insert_e2)
      `SAME_REGISTER(u_edit_b.insert_e3)
      `SAME_REGISTER(u_edit_b.low_branch_e2)
      `SAME_REGISTER(u_edit_b.low_branch_e3)
      `SAME_REGISTER(u_edit_b.original_e2)
      `SAME_REGISTER(u_edit_b.original_e3)
      `SAME_REGISTER(u_edit_b.remembered_e3)
      `SAME_REGISTER(u_edit_b.removal_e1)
      `SAME_REGISTER(u_edit_b.removal_e2)
      `SAME_REGISTER(u_edit_b.removal_e3)
      `SAME_REGISTER(u_edit_b.set_end_e2)
      `SAME_REGISTER(u_edit_b.set_first_e2)
      `SAME_REGISTER(u_edit_b.valid_e1)
      `SAME_REGISTER(u_edit_b.valid_e2)
      `SAME_REGISTER(u_edit_b.valid_e3)
    end

    // The two forms of finish_e4 agree because lane A's valid pipeline runs beside stage_q
    always_comb begin
      assert (u_gold.stage_q == {u_gold.u_edit_a.edit_walk_valid_e4, u_gold.u_edit_a.valid_e3,
                                 u_gold.u_edit_a.valid_e2, u_gold.u_edit_a.valid_e1});
    end
  end

endmodule
