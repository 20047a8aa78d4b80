// No spare block is handed out again or given a new page owner while a lookup holds a pointer to it
// A lookup that enters a spare level with a pointer into a block is counted as holding that block
// until it leaves spare level 3, whatever it reads on the way. A grant of the block, or an owner
// write of its page, must come no earlier than the cycle in which the last such lookup has left.
// A lookup that still reaches a spare level with a pointer into a block granted or handed over
// after its launch read that pointer before the grant, which is the same fault seen later.

// The checker looks at the kind and pointer of each slot only
/* verilator lint_off UNUSEDSIGNAL */
module arl_lookup_grace_checker
  import arl_pkg::*;
  import arl_walk_pkg::*;
  import arl_alloc_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input slot_t           [  SpareLevels:0] spare_slot,
    input alloc_response_t [SpareLevels-1:0] alloc_walk_response,
    input owner_write_t                      alloc_mem_owner_write
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Cycles from a lookup's grant at the front end to its first cycle on spare_slot[0]
  localparam int unsigned SpareEntry = FrontEndLatency + 4 * FixedLevelLatency
      + 2 * DeepLevelLatency;

  longint cycle_q;
  longint block_left[SpareBlocks];
  longint page_left[SparePages];
  longint block_granted[SpareBlocks];
  longint page_handed[SparePages];
  logic granted_held;
  logic owner_held;
  logic pointer_stale;

  // Cycle from which the latest lookup holding each block and page has left spare level 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int block = 0; block < SpareBlocks; block++) begin
        block_left[block] <= 0;
        block_granted[block] <= -1;
      end
      for (int page = 0; page < SparePages; page++) begin
        page_left[page]   <= 0;
        page_handed[page] <= -1;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int level = 0; level < SpareLevels; level++) begin
        if (holds(level)) begin
          logic [SpareBlockWidth-1:0] block;
          longint left;
          block = held_block(level);
          left  = cycle_q + longint'((SpareLevels - level) * SpareLevelLatency);
          if (left > block_left[block]) block_left[block] <= left;
          if (left > page_left[block_page(block)]) page_left[block_page(block)] <= left;
        end
      end
      for (int port = 0; port < SpareLevels; port++) begin
        if (alloc_walk_response[port].valid && alloc_walk_response[port].answer == AllocGranted)
        begin
          block_granted[alloc_walk_response[port].block] <= cycle_q;
        end
      end
      if (alloc_mem_owner_write.valid) page_handed[alloc_mem_owner_write.page] <= cycle_q;
    end
  end

  function automatic logic holds(int level);
    return spare_slot[level].kind == SlotLookup
        && spare_slot[level].next_level == LevelIdWidth'(FixedLevels + level);
  endfunction

  function automatic logic [SpareBlockWidth-1:0] held_block(int level);
    return spare_slot[level].next_addr[SpareNodeWidth-1-:SpareBlockWidth];
  endfunction

  always_comb begin
    granted_held = 1'b0;
    for (int port = 0; port < SpareLevels; port++) begin
      if (alloc_walk_response[port].valid && alloc_walk_response[port].answer == AllocGranted
          && block_left[alloc_walk_response[port].block] > cycle_q) begin
        granted_held = 1'b1;
      end
    end
    owner_held = alloc_mem_owner_write.valid && page_left[alloc_mem_owner_write.page] > cycle_q;
    pointer_stale = 1'b0;
    for (int level = 0; level < SpareLevels; level++) begin
      if (holds(level)) begin
        longint launched;
        launched = cycle_q - longint'(SpareEntry + level * SpareLevelLatency);
        if (block_granted[held_block(
                level
            )] >= launched || page_handed[block_page(
                held_block(level)
            )] >= launched) begin
          pointer_stale = 1'b1;
        end
      end
    end
  end

  block_not_granted_while_held :
  assert property (!granted_held);
  page_not_handed_while_held :
  assert property (!owner_held);
  pointer_older_than_grant :
  assert property (!pointer_stale);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
