// Spare pool formats shared by the spare levels and the spare memory

package arl_spare_pkg;

  import arl_pkg::*;

  // Stored word widths
  localparam int unsigned SpareNodeCodeWidth = ecc_code_width(SpareNodeWordWidth);
  localparam int unsigned SpareActionCodeWidth = ecc_code_width(ActionWidth);
  localparam int unsigned SpareOwnerWidth = $bits(spare_owner_t);

  // Addressing inside one page
  localparam int unsigned SpareRowWidth = SpareNodeWidth - SparePageWidth;
  localparam int unsigned SpareActionRowWidth = SpareActionAddrWidth - SparePageWidth;
  localparam int unsigned SparePageActions = SparePageNodes * SpareBlockNodes;
  localparam int unsigned SpareBranchWidth = 3;

  // Node read request, presented in the cycle the slot reaches the level
  typedef struct packed {
    logic valid;
    logic [SpareNodeWidth-1:0] node;
    logic table_write;
    logic [TableWriteSeqWidth-1:0] seq;
    logic write_a;
    logic write_b;
  } spare_node_req_t;

  // Node read response, three cycles after the request
  typedef struct packed {
    spare_node_t data;
    logic owner_ok;
    logic uncorrectable;
  } spare_node_resp_t;

  // Action read request, presented in the cycle the slot leaves the level
  typedef struct packed {
    logic valid;
    logic [SpareActionAddrWidth-1:0] addr;
    logic table_write;
    logic [TableWriteSeqWidth-1:0] seq;
    logic write_a;
    logic write_b;
  } spare_action_req_t;

  // Action read response, in the cycle after the request
  typedef struct packed {
    logic [ActionWidth-1:0] action;
    logic uncorrectable;
  } spare_action_resp_t;

  // Compare outcome of a node read, for the update walk stage
  typedef struct packed {
    logic valid;
    slot_kind_e kind;
    logic [SpareNodeWidth-1:0] node;
    logic [SpareBranchWidth-1:0] branch;
    logic [SpareMaxBounds4-1:0] equal;
  } spare_walk_info_t;

  // Pending writes of the running update token at one spare level: entry A for the low bound's
  // node, entry B for the high bound's node
  typedef struct packed {
    logic node_valid;
    logic [SpareNodeWidth-1:0] node;
    spare_node_t data;
    logic action_valid;
    logic [SpareActionAddrWidth-1:0] action_addr;
    logic [ActionWidth-1:0] action;
  } spare_pending_t;

  // Entry loads from a walk stage to the spare memory. Clear empties both entries unwritten.
  typedef struct packed {
    logic clear;
    logic load_a;
    logic load_b;
    spare_pending_t entry_a;
    spare_pending_t entry_b;
  } spare_pending_load_t;

  // Node and action writes on their way from the write queues to the pages. Each level has three
  // sources: pending entry A, pending entry B and its table-write queue.
  localparam int unsigned SpareWriteSources = 3 * SpareLevels;

  // Node and action writes on their way from the write queues to the pages
  typedef struct packed {
    logic [TableWriteSeqWidth-1:0] seq;
    logic [SpareNodeWidth-1:0] node;
    logic [SpareNodeCodeWidth-1:0] code;
  } spare_node_write_t;

  typedef struct packed {
    logic [TableWriteSeqWidth-1:0]   seq;
    logic [SpareActionAddrWidth-1:0] addr;
    logic [SpareActionCodeWidth-1:0] code;
  } spare_action_write_t;

  // One bound as the node edit sees it
  typedef struct packed {
    logic active;
    logic [KeyWidth-1:0] key;
    logic found;
    logic top;
    logic [SpareMaxBounds4-1:0] equal;
    logic [SpareBranchWidth-1:0] branch;
    logic [LenWidth-1:0] remembered_len;
  } spare_edit_bound_t;

  // Where a bound goes after the node edit
  typedef struct packed {
    logic read;
    logic create;
    logic [SpareBranchWidth-1:0] child;
    logic [LenWidth-1:0] remembered_len;
    logic found;
    logic inserted;
  } spare_edit_result_t;

endpackage
