// Leaf part of the fixed walk stage: spare paths, block requests and amendments
//
// When a bound's walk info arrives we decide at once how it enters spare level 1, so that a block
// request goes out in the next cycle and its answer is back well before spare level 1 judges. The
// leaf word's tentative spare pointers and occupancy are kept per pending entry. They collect the
// bits of new spare nodes at the judge, the granted blocks, and the bits that spare level 1 clears
// when a node there becomes empty, and every change parks the whole leaf word again.
module arl_walk_stage_leaf #(
    parameter int unsigned WalkInfoWidth = 2 + 1 + 5 + arl_pkg::MaxBounds + arl_pkg::NodeAddrWidth
) (
    input logic clk,
    input logic rst_n,
    // Only the operation, length and sequence number are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input arl_walk_pkg::walk_token_t walker_walk_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pass_start,
    input logic dropped,
    input logic [1:0] level_walk_node_read,
    input arl_pkg::fixed_node_t mem_walk_node,
    input arl_pkg::leaf_ext_t mem_walk_leaf_ext,
    input logic [WalkInfoWidth-1:0] pe_walk_info,
    input logic found_take,
    input logic [1:0] present,
    input logic [1:0] entry_of_bound,
    input logic [1:0][4:0] branch,
    input logic [1:0][arl_pkg::NodeAddrWidth-1:0] node_addr,
    input logic judge,
    // Only kind and error of the leaving slot matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input arl_pkg::slot_t level_walk_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output arl_walk_pkg::alloc_request_t walk_alloc_request,
    input arl_walk_pkg::alloc_response_t alloc_walk_response,
    output arl_walk_pkg::alloc_free_t walk_alloc_free,
    input arl_walk_pkg::walk_amend_t next_walk_amend,
    output logic [1:0][1:0] leaf_path,
    output logic [1:0][arl_pkg::SpareNodeWidth-1:0] leaf_spare_node,
    output logic bad_event,
    output logic no_root_event,
    output logic rebuild_event,
    output logic retry_event,
    output logic [1:0] walk_mem_leaf_park,
    output arl_walk_pkg::fixed_leaf_entry_t [1:0] walk_mem_leaf_entry
);

  import arl_pkg::*;
  import arl_walk_pkg::*;

  localparam int unsigned BranchWidth = 5;
  localparam int unsigned ResponseDelay = 2;
  localparam int unsigned Low = 0;
  localparam int unsigned High = 1;
  localparam logic [SpareLevelWidth-1:0] FirstSpareLevel = SpareLevelWidth'(1);

  typedef struct packed {
    logic valid;
    logic high;
    logic error;
    logic [BranchWidth-1:0] branch;
    logic [MaxBounds-1:0] eq;
    logic [NodeAddrWidth-1:0] node_addr;
  } walk_info_t;

  // ---------------------------------------------------------------------------------------------
  // Leaf words as read
  // ---------------------------------------------------------------------------------------------

  fixed_node_t [1:0] leaf_node_q;
  leaf_ext_t   [1:0] leaf_ext_q;

  always_ff @(posedge clk) begin
    for (int unsigned bound = 0; bound < 2; bound++) begin
      if (level_walk_node_read[bound]) begin
        leaf_node_q[bound] <= mem_walk_node;
        leaf_ext_q[bound]  <= mem_walk_leaf_ext;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Spare path of each bound
  // ---------------------------------------------------------------------------------------------

  // The equality flags are folded into found_take by the stage
  /* verilator lint_off UNUSEDSIGNAL */
  walk_info_t walk_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic take;
  logic take_bound;
  logic [LeafPointerWidth-1:0] take_position;
  logic [2:0] take_offset;
  leaf_ext_t take_ext;
  logic take_occupied;
  logic take_mask_empty;
  logic take_change;
  logic take_shares;
  walk_path_e take_path;
  logic take_create;
  logic take_request;
  logic take_bad;

  assign walk_info = walk_info_t'(pe_walk_info);
  assign take = walk_info.valid;
  assign take_bound = walk_info.high;
  assign take_position = walk_info.branch[BranchWidth-1:3];
  assign take_offset = walk_info.branch[2:0];
  assign take_ext = leaf_ext_q[take_bound];
  assign take_occupied = take_ext.spare_occupancy[take_position][take_offset];
  assign take_mask_empty = take_ext.spare_occupancy[take_position] == '0;
  assign take_change = walker_walk_token.valid && walker_walk_token.length != '0
      && !walk_info.error && !dropped;

  logic [1:0] requested_q;
  logic [1:0] create_q;
  logic shares_q;

  // A high bound under the same leaf pointer as a low bound that asked for a block uses its grant
  assign take_shares = take_bound && present[Low] && requested_q[Low]
      && node_addr[Low] == walk_info.node_addr && branch[Low][BranchWidth-1:3] == take_position;

  always_comb begin
    take_path = PathEnd;
    take_create = 1'b0;
    take_request = 1'b0;
    take_bad = 1'b0;
    if (walk_info.error) begin
      take_path = PathEnd;
    end else if (take_occupied) begin
      take_path = PathRead;
    end else if (found_take || !take_change) begin
      take_path = PathEnd;
    end else if (walker_walk_token.op != WalkAdd) begin
      take_bad = 1'b1;
    end else begin
      take_path = PathCreate;
      take_create = 1'b1;
      take_request = take_mask_empty && !take_shares;
    end
  end

  assign bad_event = take && take_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_path <= '0;
      requested_q <= '0;
      create_q <= '0;
      shares_q <= 1'b0;
    end else if (pass_start) begin
      leaf_path <= '0;
      requested_q <= '0;
      create_q <= '0;
      shares_q <= 1'b0;
    end else if (take) begin
      leaf_path[take_bound] <= take_path;
      requested_q[take_bound] <= take_request;
      create_q[take_bound] <= take_create;
      if (take_bound) begin
        shares_q <= take_shares && take_create;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Block requests and answers
  // ---------------------------------------------------------------------------------------------

  logic request_bound_q;
  logic [ResponseDelay-1:0] due_q;
  logic [ResponseDelay-1:0] due_bound_q;
  logic due;
  logic due_bound;
  logic granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_alloc_request <= '0;
      request_bound_q <= 1'b0;
      due_q <= '0;
      due_bound_q <= '0;
    end else begin
      walk_alloc_request.valid <= take && take_request;
      walk_alloc_request.tag.level <= FirstSpareLevel;
      walk_alloc_request.tag.parent <= walk_info.node_addr;
      walk_alloc_request.tag.position <= take_position;
      walk_alloc_request.tag.seq <= walker_walk_token.seq;
      if (take && take_request) begin
        request_bound_q <= take_bound;
      end
      due_q[0] <= walk_alloc_request.valid;
      due_bound_q[0] <= request_bound_q;
      for (int unsigned stage = 1; stage < ResponseDelay; stage++) begin
        due_q[stage] <= due_q[stage-1];
        due_bound_q[stage] <= due_bound_q[stage-1];
      end
    end
  end

  assign due = due_q[ResponseDelay-1] && alloc_walk_response.valid && !dropped;
  assign due_bound = due_bound_q[ResponseDelay-1];
  assign granted = due && alloc_walk_response.answer == AllocGranted;
  assign rebuild_event = due && alloc_walk_response.answer == AllocEmpty;
  assign retry_event = due && (alloc_walk_response.answer == AllocWait
      || alloc_walk_response.answer == AllocStale);

  // Spare node numbers: known at once under an existing pointer, from the grant otherwise
  always_ff @(posedge clk) begin
    if (take) begin
      leaf_spare_node[take_bound] <= {
        take_ext.spare_block[take_position][SpareBlockWidth-1:0], take_offset
      };
    end
    if (granted) begin
      leaf_spare_node[due_bound] <= {alloc_walk_response.block, branch[due_bound][2:0]};
      if (due_bound == 1'(Low) && shares_q) begin
        leaf_spare_node[High] <= {alloc_walk_response.block, branch[High][2:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tentative leaf pointers per entry
  // ---------------------------------------------------------------------------------------------

  leaf_ext_t [1:0] ext_q;
  leaf_ext_t [1:0] ext_next;
  logic [1:0] ext_update;
  logic [1:0] amend_pending_q;
  logic [1:0] amended_q;
  logic amend_go;
  logic amend_bound;
  logic amend_entry;
  logic [LeafPointerWidth-1:0] amend_position;
  logic [2:0] amend_offset;
  logic amend_clears;
  logic amend_frees;
  logic [SpareBlockNodes-1:0] amend_mask;

  assign amend_go = |amend_pending_q;
  assign amend_bound = !amend_pending_q[Low];
  assign amend_entry = entry_of_bound[amend_bound];
  assign amend_position = branch[amend_bound][BranchWidth-1:3];
  assign amend_offset = branch[amend_bound][2:0];
  assign amend_clears = amend_go && ext_q[amend_entry].spare_occupancy[amend_position][amend_offset];

  always_comb begin
    amend_mask = ext_q[amend_entry].spare_occupancy[amend_position];
    amend_mask[amend_offset] = 1'b0;
  end

  assign amend_frees = amend_clears && amend_mask == '0;

  always_comb begin
    ext_next   = ext_q;
    ext_update = '0;

    // New spare nodes, both bounds in entry A when they share the leaf
    if (judge) begin
      ext_next[0] = leaf_ext_q[Low];
      ext_next[1] = leaf_ext_q[High];
      for (int unsigned bound = 0; bound < 2; bound++) begin
        if (create_q[bound] && present[bound]) begin
          ext_next[entry_of_bound[bound]].spare_occupancy[branch[bound][4:3]][branch[bound][2:0]]
              = 1'b1;
          ext_update[entry_of_bound[bound]] = 1'b1;
        end
      end
    end

    if (granted) begin
      ext_next[entry_of_bound[due_bound]].spare_block[branch[due_bound][4:3]]
          = SpareBlockFieldWidth'(alloc_walk_response.block);
      ext_update[entry_of_bound[due_bound]] = 1'b1;
    end

    if (amend_clears) begin
      ext_next[amend_entry].spare_occupancy[amend_position][amend_offset] = 1'b0;
      if (amend_frees) begin
        ext_next[amend_entry].spare_block[amend_position] = '0;
      end
      ext_update[amend_entry] = 1'b1;
    end
  end

  logic [1:0] park_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= '0;
    end else begin
      park_q <= ext_update;
    end
  end

  // Every judge loads the entries, so an amendment never works on a word of an earlier pass
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      if (judge || ext_update[entry]) begin
        ext_q[entry] <= ext_next[entry];
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < 2; entry++) begin
      walk_mem_leaf_park[entry] = park_q[entry] && !dropped && !pass_start;
      walk_mem_leaf_entry[entry].node_addr = node_addr[entry];
      walk_mem_leaf_entry[entry].node = leaf_node_q[entry];
      walk_mem_leaf_entry[entry].ext = ext_q[entry];
    end
  end

  // Amendments from spare level 1, one bound per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amend_pending_q <= '0;
      amended_q <= '0;
    end else if (pass_start) begin
      amend_pending_q <= '0;
      amended_q <= '0;
    end else begin
      for (int unsigned bound = 0; bound < 2; bound++) begin
        if (amend_go && amend_bound == 1'(bound)) begin
          amend_pending_q[bound] <= 1'b0;
        end
      end
      if (next_walk_amend.low && present[Low] && !amended_q[Low]) begin
        amend_pending_q[Low] <= 1'b1;
        amended_q[Low] <= 1'b1;
      end
      if (next_walk_amend.high && present[High] && !amended_q[High]) begin
        amend_pending_q[High] <= 1'b1;
        amended_q[High] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_alloc_free <= '0;
    end else begin
      walk_alloc_free.valid <= amend_frees && !dropped;
      walk_alloc_free.block <= ext_q[amend_entry].spare_block[amend_position][SpareBlockWidth-1:0];
      walk_alloc_free.tag.level <= FirstSpareLevel;
      walk_alloc_free.tag.parent <= node_addr[amend_entry];
      walk_alloc_free.tag.position <= amend_position;
      walk_alloc_free.tag.seq <= walker_walk_token.seq;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // No root: the token low slot passed the leaf level without reading it
  // ---------------------------------------------------------------------------------------------

  assign no_root_event = walker_walk_token.valid && level_walk_slot.kind == SlotTokenLow
      && !walk_info.valid && !level_walk_slot.error;

endmodule
