// Annecy-LPM shared parameters, table formats and slot formats

package arl_pkg;

  // Every unit imports the whole package and no single unit uses every constant
  /* verilator lint_off UNUSEDPARAM */

  // Lookup request fields
  localparam int unsigned KeyWidth = 128;
  localparam int unsigned Ipv4Width = 32;
  localparam int unsigned VrfWidth = 12;
  localparam int unsigned HashWidth = 16;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned LenWidth = 8;
  localparam int unsigned ActionWidth = 20;
  localparam int unsigned NextHopWidth = 32;

  localparam logic FamilyIpv4 = 1'b0;
  localparam logic FamilyIpv6 = 1'b1;

  // Pipeline shape
  localparam int unsigned FixedLevels = 6;
  localparam int unsigned SpareLevels = 3;
  localparam int unsigned LevelIdWidth = 4;

  // Level ids carried in a slot: fixed levels 0..5, spare levels 1..3 as 6..8
  localparam logic [LevelIdWidth-1:0] LevelSpareFirst = 4'd6;
  localparam logic [LevelIdWidth-1:0] LevelNone = 4'd15;

  // Latency budget in cycles (acceptance edge to first cycle of res_valid)
  localparam int unsigned FrontEndLatency = 4;
  localparam int unsigned FixedLevelLatency = 5;
  localparam int unsigned DeepLevelLatency = 6;
  localparam int unsigned SpareLevelLatency = 5;
  localparam int unsigned ActionLag = 2;
  localparam int unsigned FinalActionLatency = 2;
  localparam int unsigned ResolverLatency = 7;
  localparam int unsigned ResultFifoLatency = 1;
  localparam int unsigned LookupLatency = FrontEndLatency + 4 * FixedLevelLatency
      + 2 * DeepLevelLatency + SpareLevels * SpareLevelLatency + FinalActionLatency
      + ResolverLatency + ResultFifoLatency;

  // Result FIFO covers the pipeline plus the credit return path
  localparam int unsigned ResultFifoDepth = 80;

  // Fixed node compare block
  localparam int unsigned Lanes = 28;
  localparam int unsigned LaneWidth = 8;
  localparam int unsigned MaxBounds = 28;
  localparam int unsigned MaxChildren = MaxBounds + 1;
  localparam int unsigned SharedWidth = 32;
  localparam int unsigned AlignWidth = 32;
  localparam int unsigned SlotIndexWidth = 5;

  // Table address widths
  localparam int unsigned NodeAddrWidth = 20;
  localparam int unsigned ActionAddrWidth = 23;
`ifdef ARL_FORMAL_SIZE
  // Proof size: four pages of two blocks
  localparam int unsigned SpareNodes = 64;
  localparam int unsigned SpareNodeWidth = 6;
  localparam int unsigned SparePages = 4;
  localparam int unsigned SparePageWidth = 2;
  localparam int unsigned SparePageNodes = 16;
  localparam int unsigned SpareBlockWidth = 3;
`elsif ARL_LAYOUT_SIZE
  // Layout size: four pages of the shipped size, which keeps the allocator's RAMs in macros
  localparam int unsigned SpareNodes = 4096;
  localparam int unsigned SpareNodeWidth = 12;
  localparam int unsigned SparePages = 4;
  localparam int unsigned SparePageWidth = 2;
  localparam int unsigned SparePageNodes = 1024;
  localparam int unsigned SpareBlockWidth = 9;
`else
  localparam int unsigned SpareNodes = 65536;
  localparam int unsigned SpareNodeWidth = 16;
  localparam int unsigned SparePages = 64;
  localparam int unsigned SparePageWidth = 6;
  localparam int unsigned SparePageNodes = 1024;
  localparam int unsigned SpareBlockWidth = 13;
`endif
  localparam int unsigned SpareBlockNodes = 8;
  localparam int unsigned SpareActionAddrWidth = SpareNodeWidth + 3;
  localparam int unsigned LeafSparePointers = 4;
  localparam int unsigned SpareMaxBounds4 = 7;
  localparam int unsigned SpareMaxBounds6 = 2;
  localparam int unsigned SpareChildren = 8;
  localparam int unsigned SpareCounterWidth = 10;
  localparam int unsigned SpareSlotWidth = 3;

  // Block number field of table words, list entries and reports, the same at every size
  localparam int unsigned SpareBlockFieldWidth = 13;

  // Resolver tables
`ifdef ARL_LAYOUT_SIZE
  localparam int unsigned EcmpGroups = 16;
  localparam int unsigned EcmpGroupWidth = 4;
`else
  localparam int unsigned EcmpGroups = 4096;
  localparam int unsigned EcmpGroupWidth = 12;
`endif
  localparam int unsigned EcmpMaxMembers = 64;
  localparam int unsigned EcmpMemberWidth = 6;
`ifdef ARL_LAYOUT_SIZE
  localparam int unsigned NextHops = 256;
  localparam int unsigned NextHopIndexWidth = 8;
`else
  localparam int unsigned NextHops = 65536;
  localparam int unsigned NextHopIndexWidth = 16;
`endif

  // Root and default table, one entry per VRF and family
  localparam int unsigned RootEntries = 8192;
  localparam int unsigned RootAddrWidth = 13;

`ifdef ARL_LAYOUT_SIZE
  // Layout size, small enough for each unit to go through place and route on its own
  localparam int unsigned FixedNodeDepth[FixedLevels] = '{256, 256, 256, 512, 1024, 2048};
  localparam int unsigned FixedActionDepth[FixedLevels] = '{256, 256, 256, 1024, 2048, 4096};
`else
  // Per-level depths of the shipped build, from the builder's sizing run (make sizing)
  localparam int unsigned FixedNodeDepth[FixedLevels] = '{
      2048, 2048, 2048, 10240, 38912, 571392
  };
  localparam int unsigned FixedActionDepth[FixedLevels] = '{
      2048, 2048, 2048, 38912, 571392, 3796992
  };
`endif

  // SECDED granule: every stored word is split into granules of at most 64 data bits
  localparam int unsigned EccGranuleWidth = 64;
  localparam int unsigned EccCheckWidth = 8;

  function automatic int unsigned ecc_code_width(int unsigned data_width);
    return data_width + EccCheckWidth * ((data_width + EccGranuleWidth - 1) / EccGranuleWidth);
  endfunction

  // Table-write path
  localparam int unsigned TableWriteDataWidth = 512;
  localparam int unsigned TableWriteAddrWidth = 24;
  localparam int unsigned TableWriteSeqWidth = 4;
  localparam int unsigned TableWriteBufferDepth = 4;

  // Table ids: unit in the high nibble, memory in the low nibble
  localparam logic [3:0] UnitFrontEnd = 4'h0;
  localparam logic [3:0] UnitFixedFirst = 4'h1;
  localparam logic [3:0] UnitSpare = 4'h7;
  localparam logic [3:0] UnitResolver = 4'h8;

  localparam logic [3:0] MemRoot = 4'h0;
  localparam logic [3:0] MemNode = 4'h0;
  localparam logic [3:0] MemLength = 4'h1;
  localparam logic [3:0] MemPointer = 4'h2;
  localparam logic [3:0] MemAction = 4'h3;
  localparam logic [3:0] MemSpareNode = 4'h0;
  localparam logic [3:0] MemSpareAction = 4'h1;
  localparam logic [3:0] MemSpareOwner = 4'h2;
  localparam logic [3:0] MemEcmpGroup = 4'h0;
  localparam logic [3:0] MemEcmpMember = 4'h1;
  localparam logic [3:0] MemNextHop = 4'h2;
  localparam logic [3:0] MemEcmpThresholdLow = 4'h3;
  localparam logic [3:0] MemEcmpThresholdHigh = 4'h4;

  typedef struct packed {
    logic [3:0] unit;
    logic [3:0] mem;
  } table_id_t;

  // Action word
  typedef enum logic [1:0] {
    ActNextHop = 2'd0,
    ActEcmp = 2'd1,
    ActDrop = 2'd2,
    ActTrap = 2'd3
  } action_kind_e;

  typedef struct packed {
    action_kind_e kind;
    logic [1:0]   reserved;
    logic [15:0]  value;
  } action_t;

  // Result status
  typedef enum logic [2:0] {
    ResForward = 3'd0,
    ResMiss = 3'd1,
    ResDrop = 3'd2,
    ResTrap = 3'd3,
    ResError = 3'd4
  } result_status_e;

  // Root and default entry
  typedef struct packed {
    logic root_valid;
    logic [LevelIdWidth-1:0] root_level;
    logic [NodeAddrWidth-1:0] root_addr;
    logic default_valid;
    logic [ActionWidth-1:0] default_action;
  } root_entry_t;

  // Fixed node: compare block followed by control fields
  typedef struct packed {
    logic [Lanes-1:0][LaneWidth-1:0] lane;
    logic [SharedWidth-1:0] shared;
    logic [4:0] count;
    logic [3:0] part_bytes_m1;
    logic [7:0] window_top;
    logic [AlignWidth-1:0] align;
    logic [5:0] prefix_len;
    logic [5:0] suffix_len;
    logic [MaxBounds-1:0] suffix_shared;
    logic [NodeAddrWidth-1:0] child_base;
    logic [ActionAddrWidth-1:0] action_base;
  } fixed_node_t;

  // Leaf extension, stored only at the last fixed level
  typedef struct packed {
    logic [LeafSparePointers-1:0][SpareBlockFieldWidth-1:0] spare_block;
    logic [LeafSparePointers-1:0][SpareBlockNodes-1:0] spare_occupancy;
  } leaf_ext_t;

  typedef logic [MaxChildren-1:0][LenWidth-1:0] length_word_t;
  typedef logic [MaxChildren-1:0][SlotIndexWidth-1:0] pointer_word_t;

  // Spare node: full-width bounds, sorted ascending
  typedef struct packed {
    logic [255:0] bounds;
    logic [2:0] count;
    logic [SpareMaxBounds4-1:0][SpareCounterWidth-1:0] counter;
    logic [SpareBlockFieldWidth-1:0] child_block;
    logic [SpareChildren-1:0] child_occupancy;
    logic [SpareChildren-1:0][LenWidth-1:0] length;
    logic [SpareChildren-1:0][SpareSlotWidth-1:0] slot;
  } spare_node_t;

  typedef struct packed {
    logic valid;
    logic [1:0] level;
  } spare_owner_t;

  // ECMP group: member count and cumulative thresholds on the hash range
  typedef struct packed {
    logic [EcmpMemberWidth:0] member_count;
    logic [EcmpMaxMembers-1:0][HashWidth-1:0] threshold;
  } ecmp_group_t;

  localparam int unsigned RootEntryWidth = $bits(root_entry_t);
  localparam int unsigned FixedNodeWidth = $bits(fixed_node_t);
  localparam int unsigned LeafExtWidth = $bits(leaf_ext_t);
  localparam int unsigned LengthWordWidth = $bits(length_word_t);
  localparam int unsigned PointerWordWidth = $bits(pointer_word_t);
  localparam int unsigned SpareNodeWordWidth = $bits(spare_node_t);
  localparam int unsigned EcmpGroupWordWidth = $bits(ecmp_group_t);

  // Slots
  typedef enum logic [2:0] {
    SlotIdle = 3'd0,
    SlotLookup = 3'd1,
    SlotTokenLow = 3'd2,
    SlotTokenHigh = 3'd3,
    SlotWriteA = 3'd4,
    SlotWriteB = 3'd5,
    SlotTableWrite = 3'd6,
    SlotScrub = 3'd7
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    logic [TableWriteSeqWidth-1:0] seq;
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] key;
    logic [HashWidth-1:0] hash;
    logic [TagWidth-1:0] tag;
    logic [LevelIdWidth-1:0] next_level;
    logic [NodeAddrWidth-1:0] next_addr;
    logic [LenWidth-1:0] match_len;
    logic [ActionWidth-1:0] match_action;
    logic matched;
    logic default_hit;
    logic error;
    logic top;
  } slot_t;

  // Action read of a winning level, ActionLag cycles behind its slot
  typedef struct packed {
    logic valid;
    logic [ActionWidth-1:0] action;
    logic error;
  } action_result_t;

  // Table write posted ahead of its slot
  typedef struct packed {
    logic valid;
    logic [TableWriteSeqWidth-1:0] seq;
    table_id_t table_id;
    logic [TableWriteAddrWidth-1:0] addr;
    logic [TableWriteDataWidth-1:0] data;
  } table_write_t;

  // Lookup result
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    result_status_e status;
    logic [LenWidth-1:0] len;
    logic [ActionWidth-1:0] action;
    logic [NextHopWidth-1:0] next_hop;
  } result_t;

  // Update token request from the walker to the scheduler
  typedef struct packed {
    logic [VrfWidth-1:0] vrf;
    logic family;
    logic [KeyWidth-1:0] low_bound;
    logic [KeyWidth-1:0] high_bound;
    logic high_is_top;
  } token_request_t;

  // Error and correction events from every read port
  typedef enum logic [1:0] {
    EccSourceLookup = 2'd0,
    EccSourceUpdate = 2'd1,
    EccSourceScrub  = 2'd2
  } ecc_source_e;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    ecc_source_e source;
    table_id_t table_id;
    logic [TableWriteAddrWidth-1:0] addr;
  } ecc_event_t;

  // Scrub slot target, carried in key[31:0] of a scrub slot. A scrub slot with no table leaves
  // every memory free for a write-back.
  localparam logic [7:0] ScrubTableNone = 8'hFF;

  typedef struct packed {
    table_id_t table_id;
    logic [TableWriteAddrWidth-1:0] addr;
  } scrub_target_t;

  localparam int unsigned ScrubTargetWidth = $bits(scrub_target_t);

  // What the slot at a memory's access point means to that memory
  typedef struct packed {
    logic free;
    logic update;
    scrub_target_t target;
  } access_slot_t;

  function automatic access_slot_t access_slot_of(slot_kind_e kind,
                                                  logic [ScrubTargetWidth-1:0] key_low);
    access_slot_t access;
    access.free = (kind == SlotIdle) || (kind == SlotScrub);
    access.update = (kind == SlotTokenLow) || (kind == SlotTokenHigh);
    access.target = (kind == SlotScrub) ? scrub_target_t'(key_low)
        : scrub_target_t'({ScrubTableNone, TableWriteAddrWidth'(0)});
    return access;
  endfunction

  // Event of one read, with the location only when something was found
  function automatic ecc_event_t ecc_event_of(logic corrected, logic uncorrectable,
                                              ecc_source_e source, logic [7:0] table_id,
                                              logic [TableWriteAddrWidth-1:0] addr);
    ecc_event_t event_out;
    event_out = '0;
    if (corrected || uncorrectable) begin
      event_out.corrected = corrected;
      event_out.uncorrectable = uncorrectable;
      event_out.source = source;
      event_out.table_id = table_id_t'(table_id);
      event_out.addr = addr;
    end
    return event_out;
  endfunction

  // Two events of one unit in one cycle: both kinds are kept, and the location is the
  // uncorrectable one's, else the first one's
  function automatic ecc_event_t ecc_event_merge(ecc_event_t first, ecc_event_t second);
    ecc_event_t merged;
    logic first_any;
    first_any = first.corrected || first.uncorrectable;
    merged = (!first_any || (second.uncorrectable && !first.uncorrectable)) ? second : first;
    merged.corrected = first.corrected || second.corrected;
    merged.uncorrectable = first.uncorrectable || second.uncorrectable;
    return merged;
  endfunction

  // Scrubber progress for the registers
  typedef struct packed {
    logic [31:0] passes;
    scrub_target_t position;
  } scrub_status_t;

  // Table ids of the allocator RAMs and the statistics copies. Only the scrubber and the error
  // log name them, and a table write to one of them is a bad command.
  localparam logic [3:0] UnitAlloc = 4'h9;
  localparam logic [3:0] UnitStats = 4'hA;
  localparam logic [3:0] MemAllocState = 4'h0;
  localparam logic [3:0] MemAllocFifoFirst = 4'h1;
  localparam logic [3:0] MemStatsCopyFirst = 4'h0;

  // Scrub reads of the allocator and statistics RAMs that may wait or be in flight at once. It
  // covers the slot chain's round trip from the scrubber to the tap and back at full scrub rate.
  localparam int unsigned ScrubHeldReads = 32;

  /* verilator lint_on UNUSEDPARAM */

endpackage
