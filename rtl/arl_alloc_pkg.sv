// Spare allocator internals: recycle FIFO entries, block state words, page bookkeeping

package arl_alloc_pkg;

  import arl_pkg::*;
  import arl_walk_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Pool shape
  localparam int unsigned SpareBlocks = SpareNodes / SpareBlockNodes;
  localparam int unsigned PageBlocks = SparePageNodes / SpareBlockNodes;
  localparam int unsigned PageBlockWidth = $clog2(PageBlocks);
  localparam int unsigned PageLiveWidth = PageBlockWidth + 1;

  // A FIFO holds each block at most once, so three FIFOs hold at most 384 entries of one page
  localparam int unsigned PageQueuedWidth = 9;

  // Page generation and the number of pool returns an entry may wait through
`ifdef ARL_FORMAL_SIZE
  localparam int unsigned GenerationWidth = 2;
`else
  localparam int unsigned GenerationWidth = 8;
`endif
  localparam logic [GenerationWidth-1:0] ReturnsLimit = '1;

  // Tentative grants and frees of one pass
  localparam int unsigned ListEntries = 6;
  localparam int unsigned ListIndexWidth = 3;
  localparam int unsigned GraceBanks = 2;

  // Allocator RAMs use register-file tiles, so they clear in 128 cycles
  localparam int unsigned AllocTileDepth = 128;

  localparam int unsigned FifoCountWidth = SpareBlockWidth + 1;
  localparam int unsigned LevelBlocksWidth = SpareBlockWidth + 1;

  typedef struct packed {
    logic [SpareBlockWidth-1:0] block;
    logic [GenerationWidth-1:0] generation;
  } recycle_entry_t;

  typedef logic [SparePages-1:0][GenerationWidth-1:0] generation_table_t;

  // Block state word. Tentative and in-grace blocks are stored as not owned, because the grant
  // and grace lists hold them and no release may match them.
  typedef struct packed {
    logic owned;
    owner_tag_t tag;
  } block_word_t;

  // Block on its way into the recycle FIFO of its level
  typedef struct packed {
    logic valid;
    logic [SpareBlockWidth-1:0] block;
    logic [SpareLevelWidth-1:0] level;
  } block_push_t;

  // The block bits within the page are not part of the page number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SparePageWidth-1:0] block_page(logic [SpareBlockWidth-1:0] block);
    return block[SpareBlockWidth-1-:SparePageWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
