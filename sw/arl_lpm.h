/* Annecy-LPM registers, host ring formats and table word layouts */

#ifndef ARL_LPM_H
#define ARL_LPM_H

#include <stdint.h>

#define ARL_MASK(width) ((width) >= 64u ? ~0ull : ((1ull << (width)) - 1ull))

/* Build figures */
#define ARL_ID_VALUE            0x41524C01u
#define ARL_FIXED_LEVELS        6u
#define ARL_SPARE_LEVELS        3u
#define ARL_LOOKUP_LATENCY      61u
#define ARL_RESULT_FIFO_DEPTH   80u
#define ARL_VRFS                4096u

/* Register offsets */
#define ARL_REG_ID                0x000u
#define ARL_REG_PARAMS            0x004u
#define ARL_REG_CTRL              0x008u
#define ARL_REG_STATUS            0x00Cu
#define ARL_REG_IRQ_STATUS        0x010u
#define ARL_REG_IRQ_ENABLE        0x014u
#define ARL_REG_TW_BUDGET         0x018u
#define ARL_REG_SCRUB_INTERVAL    0x01Cu
#define ARL_REG_CMD_BASE_LO       0x020u
#define ARL_REG_CMD_BASE_HI       0x024u
#define ARL_REG_CMD_SIZE          0x028u
#define ARL_REG_CMD_PROD          0x02Cu
#define ARL_REG_CMD_CONS          0x030u
#define ARL_REG_CPL_BASE_LO       0x040u
#define ARL_REG_CPL_BASE_HI       0x044u
#define ARL_REG_CPL_SIZE          0x048u
#define ARL_REG_CPL_PROD          0x04Cu
#define ARL_REG_CPL_CONS          0x050u
#define ARL_REG_ERR_STATUS        0x060u
#define ARL_REG_ERR_ADDR_LO       0x064u
#define ARL_REG_ERR_ADDR_HI       0x068u
#define ARL_REG_ECC_CORRECTED     0x070u
#define ARL_REG_ECC_UNCORRECTABLE 0x074u

/* PARAMS */
#define ARL_PARAMS_FIXED_LEVELS_SHIFT   0u
#define ARL_PARAMS_FIXED_LEVELS_MASK    0x0000000Fu
#define ARL_PARAMS_SPARE_LEVELS_SHIFT   4u
#define ARL_PARAMS_SPARE_LEVELS_MASK    0x000000F0u
#define ARL_PARAMS_LOOKUP_LATENCY_SHIFT 8u
#define ARL_PARAMS_LOOKUP_LATENCY_MASK  0x0000FF00u
#define ARL_PARAMS_VALUE                0x00003D36u

/* CTRL */
#define ARL_CTRL_ENABLE (1u << 0)
#define ARL_CTRL_RESUME (1u << 1)

/* STATUS */
#define ARL_STATUS_INIT_DONE (1u << 0)
#define ARL_STATUS_HALTED    (1u << 1)
#define ARL_STATUS_SKIPPING  (1u << 2)
#define ARL_STATUS_IDLE      (1u << 3)
#define ARL_STATUS_QUIET     (1u << 4) /* disabled, nothing executing, no AXI4 transfer open */

/* IRQ_STATUS and IRQ_ENABLE */
#define ARL_IRQ_COMPLETION (1u << 0)
#define ARL_IRQ_ERROR      (1u << 1)
#define ARL_IRQ_ECC        (1u << 2)

/* TW_BUDGET and SCRUB_INTERVAL */
#define ARL_TW_BUDGET_MASK      0x00000007u
#define ARL_TW_BUDGET_MIN       1u
#define ARL_TW_BUDGET_MAX       4u
#define ARL_SCRUB_INTERVAL_MASK 0x000000FFu
#define ARL_SCRUB_INTERVAL_IDLE (1u << 8)

/* ERR_STATUS */
#define ARL_ERR_RING_FETCH  (1u << 0)
#define ARL_ERR_LIST_FETCH  (1u << 1)
#define ARL_ERR_CPL_WRITE   (1u << 2)
#define ARL_ERR_UNKNOWN_RID (1u << 3)
#define ARL_ERR_RING_SIZE   (1u << 4) /* enabled with a ring size that is not supported */
#define ARL_ERR_RESP_SHIFT  8u
#define ARL_ERR_RESP_MASK   0x00000300u
#define ARL_AXI_RESP_SLVERR 2u
#define ARL_AXI_RESP_DECERR 3u

/* Rings */
#define ARL_CMD_ENTRY_BYTES 64u
#define ARL_CPL_ENTRY_BYTES 16u
#define ARL_CMD_BASE_ALIGN  64u
#define ARL_CPL_BASE_ALIGN  16u
#define ARL_RING_SIZE_MIN   2u
#define ARL_RING_SIZE_MAX   65536u

/* Command opcodes */
#define ARL_OP_ADD       0x01u
#define ARL_OP_DELETE    0x02u
#define ARL_OP_BULK_LOAD 0x03u
#define ARL_OP_COMMIT    0x04u
#define ARL_OP_FENCE     0x05u

/* Command entry fields, bit positions in the 512-bit entry */
#define ARL_CMD_OPCODE_LSB              0u
#define ARL_CMD_OPCODE_WIDTH            8u
#define ARL_CMD_REPLACE_BIT             8u
#define ARL_CMD_REPLACEMENT_VALID_BIT   9u
#define ARL_CMD_RELEASE_ONLY_BIT        10u
#define ARL_CMD_VRF_LSB                 16u
#define ARL_CMD_VRF_WIDTH               12u
#define ARL_CMD_FAMILY_BIT              31u
#define ARL_CMD_LENGTH_LSB              32u
#define ARL_CMD_LENGTH_WIDTH            8u
#define ARL_CMD_REPL_LENGTH_LSB         40u
#define ARL_CMD_REPL_LENGTH_WIDTH       8u
#define ARL_CMD_ADDRESS_LSB             64u
#define ARL_CMD_ADDRESS_WIDTH           128u
#define ARL_CMD_ACTION_LSB              192u
#define ARL_CMD_ACTION_WIDTH            20u
#define ARL_CMD_REPL_ACTION_LSB         224u
#define ARL_CMD_REPL_ACTION_WIDTH       20u
#define ARL_CMD_LIST_ADDRESS_LSB        256u
#define ARL_CMD_LIST_ADDRESS_WIDTH      64u
#define ARL_CMD_COUNT_LSB               320u
#define ARL_CMD_COUNT_WIDTH             32u
#define ARL_CMD_RELEASE_ADDRESS_LSB     384u
#define ARL_CMD_RELEASE_ADDRESS_WIDTH   64u
#define ARL_CMD_RELEASE_COUNT_LSB       448u
#define ARL_CMD_RELEASE_COUNT_WIDTH     16u

/* Command limits */
#define ARL_BULK_COUNT_MAX      (1u << 20)
#define ARL_COMMIT_TARGETS_MAX  3u
#define ARL_RELEASE_COUNT_MAX   1024u
#define ARL_LIST_ALIGN          16u

/* Completion entry fields, bit positions in the 128-bit entry */
#define ARL_CPL_SEQ_LSB      0u
#define ARL_CPL_SEQ_WIDTH    32u
#define ARL_CPL_STATUS_LSB   32u
#define ARL_CPL_STATUS_WIDTH 8u
#define ARL_CPL_OPCODE_LSB   40u
#define ARL_CPL_OPCODE_WIDTH 8u
#define ARL_CPL_REPORT_COUNT_LSB   48u
#define ARL_CPL_REPORT_COUNT_WIDTH 16u
#define ARL_CPL_REPORTS_LOST_BIT   64u

/* Completion status codes */
#define ARL_CPL_DONE           0x00u
#define ARL_CPL_REBUILD_NEEDED 0x01u
#define ARL_CPL_ECC_ABORT      0x02u
#define ARL_CPL_BAD_COMMAND    0x03u
#define ARL_CPL_NOT_SUPPORTED  0x04u
#define ARL_CPL_SKIPPED        0x05u

/* Table-write list entry: 16-byte header, then 64 bytes of data */
#define ARL_TW_ENTRY_BYTES      80u
#define ARL_TW_DATA_OFFSET      16u
#define ARL_TW_DATA_LSB         128u
#define ARL_TW_DATA_BITS        512u
#define ARL_TW_TABLE_ID_LSB     0u
#define ARL_TW_TABLE_ID_WIDTH   8u
#define ARL_TW_ADDRESS_LSB      32u
#define ARL_TW_ADDRESS_WIDTH    24u

/* Release list entry, 16 bytes */
#define ARL_REL_ENTRY_BYTES     16u
#define ARL_REL_BLOCK_LSB       0u
#define ARL_REL_BLOCK_WIDTH     13u
#define ARL_REL_LEVEL_LSB       16u
#define ARL_REL_LEVEL_WIDTH     2u
#define ARL_REL_PARENT_LSB      32u
#define ARL_REL_PARENT_WIDTH    20u
#define ARL_REL_POSITION_LSB    56u
#define ARL_REL_POSITION_WIDTH  2u
#define ARL_REL_GRANT_SEQ_LSB   64u
#define ARL_REL_GRANT_SEQ_WIDTH 32u

/* Block report entry, 16 bytes in the completion ring after its completion. The block and
   owner tag fields are those of the release list entry. */
#define ARL_REPORT_ENTRY_BYTES  16u
#define ARL_REPORT_KIND_LSB     96u
#define ARL_REPORT_KIND_WIDTH   8u
#define ARL_REPORT_GRANT        1u
#define ARL_REPORT_FREE         2u
#define ARL_REPORT_REFUSED      3u

/* Result status on res_status */
#define ARL_RES_FORWARD 0u
#define ARL_RES_MISS    1u
#define ARL_RES_DROP    2u
#define ARL_RES_TRAP    3u
#define ARL_RES_ERROR   4u

/* Table ids: unit in [7:4], memory in [3:0] */
#define ARL_MEM_NODE     0x0u
#define ARL_MEM_LENGTH   0x1u
#define ARL_MEM_POINTER  0x2u
#define ARL_MEM_ACTION   0x3u
#define ARL_TABLE_ROOT   0x00u
#define ARL_TABLE_FIXED(level, mem) ((uint8_t)((((level) + 1u) << 4) | (mem)))
#define ARL_TABLE_SPARE_NODE      0x70u
#define ARL_TABLE_SPARE_ACTION    0x71u
#define ARL_TABLE_SPARE_OWNER     0x72u
#define ARL_TABLE_ECMP_COUNT      0x80u
#define ARL_TABLE_ECMP_MEMBER     0x81u
#define ARL_TABLE_NEXT_HOP        0x82u
#define ARL_TABLE_ECMP_THRESH_LOW  0x83u
#define ARL_TABLE_ECMP_THRESH_HIGH 0x84u

/* Scrubbed RAMs outside the table-write path, for SCRUB_POSITION and ELOG_INFO only */
#define ARL_TABLE_ALLOC_STATE     0x90u
#define ARL_TABLE_ALLOC_FIFO(level) ((uint8_t)(0x90u + (level)))  /* spare level 1 to 3 */
#define ARL_TABLE_STATS_COPY(copy)  ((uint8_t)(0xA0u + (copy)))   /* copy 0 or 1 */

/* Table depths of this build */
#define ARL_ROOT_DEPTH           8192u
#define ARL_SPARE_NODE_DEPTH     65536u
#define ARL_SPARE_ACTION_DEPTH   524288u
#define ARL_SPARE_PAGES          64u
#define ARL_SPARE_PAGE_NODES     1024u
#define ARL_SPARE_BLOCK_NODES    8u
#define ARL_SPARE_BLOCKS         8192u
#define ARL_ALLOC_STATE_DEPTH    8192u
#define ARL_ALLOC_FIFO_DEPTH     8192u
#define ARL_STATS_COPY_DEPTH     4096u
#define ARL_ECMP_GROUPS          4096u
#define ARL_ECMP_MEMBERS_MAX     64u
#define ARL_NEXT_HOPS            65536u

#define ARL_FIXED_NODE_DEPTH_L0   2048u
#define ARL_FIXED_NODE_DEPTH_L1   2048u
#define ARL_FIXED_NODE_DEPTH_L2   2048u
#define ARL_FIXED_NODE_DEPTH_L3   10240u
#define ARL_FIXED_NODE_DEPTH_L4   38912u
#define ARL_FIXED_NODE_DEPTH_L5   571392u
#define ARL_FIXED_ACTION_DEPTH_L0 2048u
#define ARL_FIXED_ACTION_DEPTH_L1 2048u
#define ARL_FIXED_ACTION_DEPTH_L2 2048u
#define ARL_FIXED_ACTION_DEPTH_L3 38912u
#define ARL_FIXED_ACTION_DEPTH_L4 571392u
#define ARL_FIXED_ACTION_DEPTH_L5 3796992u

/* Root address of a VRF and family */
#define ARL_ROOT_ADDR(family, vrf) ((uint32_t)(((family) << 12) | ((vrf) & 0xFFFu)))

/* Root and default entry, 46 bits */
#define ARL_ROOT_WIDTH                46u
#define ARL_ROOT_DEFAULT_ACTION_LSB   0u
#define ARL_ROOT_DEFAULT_ACTION_WIDTH 20u
#define ARL_ROOT_DEFAULT_VALID_BIT    20u
#define ARL_ROOT_ADDR_LSB             21u
#define ARL_ROOT_ADDR_WIDTH           20u
#define ARL_ROOT_LEVEL_LSB            41u
#define ARL_ROOT_LEVEL_WIDTH          4u
#define ARL_ROOT_VALID_BIT            45u

/* Action, 20 bits */
#define ARL_ACTION_WIDTH        20u
#define ARL_ACTION_VALUE_LSB    0u
#define ARL_ACTION_VALUE_WIDTH  16u
#define ARL_ACTION_KIND_LSB     18u
#define ARL_ACTION_KIND_WIDTH   2u
#define ARL_ACTION_ECMP_GROUP_MASK 0x0FFFu
#define ARL_ACT_NEXT_HOP 0u
#define ARL_ACT_ECMP     1u
#define ARL_ACT_DROP     2u
#define ARL_ACT_TRAP     3u
#define ARL_ACTION(kind, value) \
    ((uint32_t)((((kind) & 0x3u) << ARL_ACTION_KIND_LSB) | ((value) & 0xFFFFu)))

/* Fixed node, 388 bits; level 5 adds the leaf extension above it (472 bits) */
#define ARL_NODE_WIDTH               388u
#define ARL_LEAF_NODE_WIDTH          472u
#define ARL_NODE_LANES               28u
#define ARL_NODE_ACTION_BASE_LSB     0u
#define ARL_NODE_ACTION_BASE_WIDTH   23u
#define ARL_NODE_CHILD_BASE_LSB      23u
#define ARL_NODE_CHILD_BASE_WIDTH    20u
#define ARL_NODE_SUFFIX_SHARED_LSB   43u
#define ARL_NODE_SUFFIX_SHARED_WIDTH 28u
#define ARL_NODE_SUFFIX_LEN_LSB      71u
#define ARL_NODE_SUFFIX_LEN_WIDTH    6u
#define ARL_NODE_PREFIX_LEN_LSB      77u
#define ARL_NODE_PREFIX_LEN_WIDTH    6u
#define ARL_NODE_ALIGN_LSB           83u
#define ARL_NODE_ALIGN_WIDTH         32u
#define ARL_NODE_WINDOW_TOP_LSB      115u
#define ARL_NODE_WINDOW_TOP_WIDTH    8u
#define ARL_NODE_PART_BYTES_M1_LSB   123u
#define ARL_NODE_PART_BYTES_M1_WIDTH 4u
#define ARL_NODE_COUNT_LSB           127u
#define ARL_NODE_COUNT_WIDTH         5u
#define ARL_NODE_SHARED_LSB          132u
#define ARL_NODE_SHARED_WIDTH        32u
#define ARL_NODE_LANE_LSB(n)         (164u + 8u * (n))
#define ARL_NODE_LANE_WIDTH          8u

/* Leaf extension, level 5 node words only */
#define ARL_LEAF_SPARE_POINTERS          4u
#define ARL_LEAF_OCCUPANCY_LSB(n)        (388u + 8u * (n))
#define ARL_LEAF_OCCUPANCY_WIDTH         8u
#define ARL_LEAF_SPARE_BLOCK_LSB(n)      (420u + 13u * (n))
#define ARL_LEAF_SPARE_BLOCK_WIDTH       13u

/* Length and pointer words, one element per child j (0..28) */
#define ARL_CHILDREN_MAX          29u
#define ARL_LENGTH_WORD_WIDTH     232u
#define ARL_LENGTH_LSB(j)         (8u * (j))
#define ARL_LENGTH_WIDTH          8u
#define ARL_POINTER_WORD_WIDTH    145u
#define ARL_POINTER_LSB(j)        (5u * (j))
#define ARL_POINTER_WIDTH         5u

/* Spare node, 438 bits */
#define ARL_SPARE_NODE_WIDTH          438u
#define ARL_SPARE_SLOT_LSB(j)         (3u * (j))
#define ARL_SPARE_SLOT_WIDTH          3u
#define ARL_SPARE_LENGTH_LSB(j)       (24u + 8u * (j))
#define ARL_SPARE_LENGTH_WIDTH        8u
#define ARL_SPARE_OCCUPANCY_LSB       88u
#define ARL_SPARE_OCCUPANCY_WIDTH     8u
#define ARL_SPARE_CHILD_BLOCK_LSB     96u
#define ARL_SPARE_CHILD_BLOCK_WIDTH   13u
#define ARL_SPARE_COUNTER_LSB(i)      (109u + 10u * (i))
#define ARL_SPARE_COUNTER_WIDTH       10u
#define ARL_SPARE_COUNT_LSB           179u
#define ARL_SPARE_COUNT_WIDTH         3u
#define ARL_SPARE_BOUND4_LSB(i)       (182u + 32u * (i))
#define ARL_SPARE_BOUND4_WIDTH        32u
#define ARL_SPARE_BOUND6_LSB(i)       (182u + 128u * (i))
#define ARL_SPARE_BOUND6_WIDTH        128u
#define ARL_SPARE_BOUNDS4_MAX         7u
#define ARL_SPARE_BOUNDS6_MAX         2u

/* Spare page owner, 3 bits. Software rewrites the owner of one of its own pages only while no
   pointer reaches the page, and only after it has seen the completion of the command that removed
   the last pointer. A fence does not hold back later commands, so it is no substitute. */
#define ARL_OWNER_WIDTH       3u
#define ARL_OWNER_LEVEL_LSB   0u
#define ARL_OWNER_LEVEL_WIDTH 2u
#define ARL_OWNER_VALID_BIT   2u

/* ECMP and next-hop tables */
#define ARL_ECMP_COUNT_WIDTH        7u
#define ARL_ECMP_THRESHOLD_LSB(i)   (16u * ((i) & 31u))
#define ARL_ECMP_THRESHOLD_WIDTH    16u
#define ARL_ECMP_THRESHOLD_TABLE(i) ((i) < 32u ? ARL_TABLE_ECMP_THRESH_LOW : ARL_TABLE_ECMP_THRESH_HIGH)
#define ARL_ECMP_MEMBER_ADDR(group, member) ((uint32_t)((group) * 64u + (member)))
#define ARL_NEXT_HOP_INDEX_WIDTH    16u
#define ARL_NEXT_HOP_RECORD_WIDTH   32u

/* Per-VRF statistics snapshot registers */
#define ARL_REG_STATS_CTRL        0x200u
#define ARL_REG_STATS_LOOKUPS_LO  0x204u
#define ARL_REG_STATS_LOOKUPS_HI  0x208u
#define ARL_REG_STATS_DEFAULT_LO  0x20Cu
#define ARL_REG_STATS_DEFAULT_HI  0x210u
#define ARL_STATS_CTRL_VRF_MASK   0x00000FFFu
#define ARL_STATS_CTRL_CLEAR      (1u << 16)
#define ARL_STATS_CTRL_ERROR      (1u << 30)
#define ARL_STATS_CTRL_BUSY       (1u << 31)

/* Spare occupancy registers, where a write resets the high-water mark to the current count */
#define ARL_REG_SPARE_LEVEL(level) (0x240u + 4u * ((level) - 1u))
#define ARL_REG_SPARE_TOTAL        0x24Cu
#define ARL_REG_SPARE_FREE_PAGES   0x250u
#define ARL_SPARE_BLOCKS_MASK      0x00003FFFu
#define ARL_SPARE_HIGH_WATER_SHIFT 16u
#define ARL_SPARE_HIGH_WATER_MASK  0x3FFF0000u
#define ARL_SPARE_FREE_PAGES_MASK  0x0000007Fu

/* SPARE_POOL_SIZE: pages 0 to size_in_effect - 1 are the allocator's pool and the others are
   software's. size_in_effect follows size until the first cycle after reset with
   STATUS.init_done and CTRL.enable both set, and then holds until the next reset, so write size
   after every reset and before setting CTRL.enable. */
#define ARL_REG_SPARE_POOL_SIZE          0x254u
#define ARL_SPARE_POOL_SIZE_RESET        0x00400040u
#define ARL_SPARE_POOL_SIZE_MASK         0x0000007Fu
#define ARL_SPARE_POOL_IN_EFFECT_SHIFT   16u
#define ARL_SPARE_POOL_IN_EFFECT_MASK    0x007F0000u

/* Page of a spare table address, for the pool check of bulk-load entries */
#define ARL_SPARE_NODE_PAGE(node)     ((uint32_t)(node) >> 10)
#define ARL_SPARE_ACTION_PAGE(addr)   ((uint32_t)(addr) >> 13)

/* Field access on little-endian host structures (byte j holds bits [8j+7:8j]) */
static inline uint64_t arl_field_get(const uint8_t *bytes, unsigned lsb, unsigned width)
{
    uint64_t value = 0;
    unsigned bit;

    for (bit = 0; bit < width && bit < 64u; bit++) {
        unsigned pos = lsb + bit;
        value |= (uint64_t)((bytes[pos >> 3] >> (pos & 7u)) & 1u) << bit;
    }
    return value;
}

static inline void arl_field_set(uint8_t *bytes, unsigned lsb, unsigned width, uint64_t value)
{
    unsigned bit;

    for (bit = 0; bit < width && bit < 64u; bit++) {
        unsigned pos = lsb + bit;
        uint8_t mask = (uint8_t)(1u << (pos & 7u));

        if ((value >> bit) & 1u) {
            bytes[pos >> 3] |= mask;
        } else {
            bytes[pos >> 3] &= (uint8_t)~mask;
        }
    }
}

/* Scrubber and ECC error log */
#define ARL_REG_SCRUB_PASSES      0x100u
#define ARL_REG_SCRUB_POSITION    0x104u
#define ARL_REG_ELOG_STATUS       0x110u
#define ARL_REG_ELOG_INFO(n)      (0x140u + 8u * (n))
#define ARL_REG_ELOG_ADDR(n)      (0x144u + 8u * (n))
#define ARL_ELOG_ENTRIES          8u

#define ARL_SCRUB_POSITION_ADDR_MASK   0x00FFFFFFu
#define ARL_SCRUB_POSITION_TABLE_SHIFT 24u
#define ARL_SCRUB_POSITION_TABLE_MASK  0xFF000000u
#define ARL_SCRUB_POSITION(table, addr) \
    ((((uint32_t)(table)) << ARL_SCRUB_POSITION_TABLE_SHIFT) | ((addr) & ARL_SCRUB_POSITION_ADDR_MASK))

#define ARL_ELOG_STATUS_COUNT_MASK 0x0000000Fu
#define ARL_ELOG_STATUS_OVERFLOW   (1u << 8)

#define ARL_ELOG_INFO_UNCORRECTABLE (1u << 0)
#define ARL_ELOG_INFO_SOURCE_SHIFT  4u
#define ARL_ELOG_INFO_SOURCE_MASK   0x00000030u
#define ARL_ELOG_INFO_TABLE_SHIFT   8u
#define ARL_ELOG_INFO_TABLE_MASK    0x0000FF00u
#define ARL_ELOG_INFO_VALID         (1u << 31)
#define ARL_ELOG_ADDR_MASK          0x00FFFFFFu

#define ARL_ELOG_SOURCE_LOOKUP 0u
#define ARL_ELOG_SOURCE_UPDATE 1u
#define ARL_ELOG_SOURCE_SCRUB  2u

#endif /* ARL_LPM_H */
