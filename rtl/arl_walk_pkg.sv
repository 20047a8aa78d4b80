// Update path formats: token broadcast, per-bound walk state, stage status, allocator ports

package arl_walk_pkg;

  import arl_pkg::*;

  // Every unit imports the whole package and no single unit uses every constant
  /* verilator lint_off UNUSEDPARAM */

`ifdef ARL_FORMAL_SIZE
  localparam int unsigned CommandSeqWidth = 4;
`else
  localparam int unsigned CommandSeqWidth = 32;
`endif
  localparam int unsigned SpareLevelWidth = 2;
  localparam int unsigned LeafPointerWidth = 2;
  localparam int unsigned WalkStages = FixedLevels + SpareLevels;

  // Cycles from the token-high slot leaving spare level 3 to the verdict. Every walk stage has
  // settled its pair, its allocator answer and any amendment from the level below by then.
  localparam int unsigned VerdictDelay = 8;

  // Update operations
  typedef enum logic [1:0] {
    WalkAdd = 2'd0,
    WalkReplace = 2'd1,
    WalkDelete = 2'd2
  } walk_op_e;

  // Token of the running update, held stable by the walker head from the token request until
  // the pass ends (verdict handled, or write slot B applied)
  typedef struct packed {
    logic valid;
    walk_op_e op;
    logic [CommandSeqWidth-1:0] seq;
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] low_bound;
    logic [KeyWidth-1:0] high_bound;
    logic high_is_top;
    logic [LenWidth-1:0] length;
    logic [ActionWidth-1:0] action;
    logic replacement_valid;
    logic [LenWidth-1:0] replacement_length;
    logic [ActionWidth-1:0] replacement_action;
  } walk_token_t;

  // How a bound reaches the next level
  typedef enum logic [1:0] {
    PathEnd = 2'd0,
    PathRead = 2'd1,
    PathCreate = 2'd2
  } walk_path_e;

  // State of one bound after a level, handed to the next level's walk stage. It is valid from a
  // few cycles after the pair passed the level until the next walk start.
  typedef struct packed {
    logic present;
    walk_path_e path;
    logic [SpareNodeWidth-1:0] node;
    logic [LenWidth-1:0] remembered_len;
    logic found;
    logic placed;
  } walk_bound_t;

  // Sticky outcome of one walk stage for the running pass
  typedef struct packed {
    logic ecc_abort;
    logic rebuild;
    logic bad;
    logic retry;
    logic no_root;
  } walk_status_t;

  // From a spare stage to the stage above: the node that this bound reached here became empty
  typedef struct packed {
    logic low;
    logic high;
  } walk_amend_t;

  // Control from the walker head to every walk stage
  typedef struct packed {
    logic start;
    logic drop;
  } walk_control_t;

  // Owner tag of a spare block: the pointer that names it and the command that was granted it
  typedef struct packed {
    logic [SpareLevelWidth-1:0] level;
    logic [NodeAddrWidth-1:0] parent;
    logic [LeafPointerWidth-1:0] position;
    logic [CommandSeqWidth-1:0] seq;
  } owner_tag_t;

  // Block request from a walk stage, answered two cycles later
  typedef struct packed {
    logic valid;
    owner_tag_t tag;
  } alloc_request_t;

  typedef enum logic [1:0] {
    AllocGranted = 2'd0,
    AllocEmpty = 2'd1,
    AllocWait = 2'd2,
    AllocStale = 2'd3
  } alloc_answer_e;

  typedef struct packed {
    logic valid;
    alloc_answer_e answer;
    logic [SpareBlockWidth-1:0] block;
  } alloc_response_t;

  // Tentative free from a walk stage: the block's parent mask became zero
  typedef struct packed {
    logic valid;
    logic [SpareBlockWidth-1:0] block;
    owner_tag_t tag;
  } alloc_free_t;

  // Release of a commit's list entry, answered two cycles later
  typedef struct packed {
    logic valid;
    logic [SpareBlockWidth-1:0] block;
    owner_tag_t tag;
  } alloc_release_t;

  typedef struct packed {
    logic valid;
    logic accepted;
  } alloc_release_result_t;

  // Block report for the completion of the running command
  typedef enum logic [1:0] {
    ReportGrant = 2'd1,
    ReportFree = 2'd2,
    ReportRefused = 2'd3
  } report_kind_e;

  typedef struct packed {
    logic valid;
    report_kind_e kind;
    logic [SpareBlockWidth-1:0] block;
    owner_tag_t tag;
  } alloc_report_t;

  // Page owner change, applied by the spare memory in the next cycle
  typedef struct packed {
    logic valid;
    logic [SparePageWidth-1:0] page;
    spare_owner_t owner;
  } owner_write_t;

  // Spare occupancy in blocks, live meaning tentative, owned or in grace
  typedef struct packed {
    logic [SpareLevels-1:0][SpareBlockWidth:0] level_blocks;
    logic [SpareLevels-1:0][SpareBlockWidth:0] level_high_water;
    logic [SpareBlockWidth:0] total_blocks;
    logic [SpareBlockWidth:0] total_high_water;
    logic [SparePageWidth:0] free_pages;
  } alloc_stats_t;

  // Add or delete handed from the command executor to the walker head
  typedef struct packed {
    walk_op_e op;
    logic [CommandSeqWidth-1:0] seq;
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] address;
    logic [LenWidth-1:0] length;
    logic [ActionWidth-1:0] action;
    logic replacement_valid;
    logic [LenWidth-1:0] replacement_length;
    logic [ActionWidth-1:0] replacement_action;
  } walk_command_t;

  /* verilator lint_on UNUSEDPARAM */

  // Pending words of one fixed node, parked by its walk stage until a write slot applies them
  typedef struct packed {
    logic [NodeAddrWidth-1:0] node_addr;
    length_word_t length;
    pointer_word_t pointer;
    logic action_valid;
    logic [ActionAddrWidth-1:0] action_addr;
    logic [ActionWidth-1:0] action;
  } fixed_child_entry_t;

  // Pending leaf word of the last fixed level: node fields as read, spare pointers as updated
  typedef struct packed {
    logic [NodeAddrWidth-1:0] node_addr;
    fixed_node_t node;
    leaf_ext_t ext;
  } fixed_leaf_entry_t;

endpackage
