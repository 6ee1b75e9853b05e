/* Watzmann-ME register map, descriptor and completion layouts */
#ifndef WME_REGS_H
#define WME_REGS_H

#include <stdint.h>

/* Register offsets */
#define WME_ID                  0x000u
#define WME_CTRL                0x004u
#define WME_STATUS              0x008u
#define WME_IRQ_STATUS          0x00Cu
#define WME_IRQ_ENABLE          0x010u
#define WME_FAULT_STATUS        0x014u
#define WME_FAULT_ADDR_LO       0x018u
#define WME_FAULT_ADDR_HI       0x01Cu
#define WME_DESC_BASE_LO        0x020u
#define WME_DESC_BASE_HI        0x024u
#define WME_DESC_SIZE           0x028u
#define WME_DESC_PROD           0x02Cu
#define WME_DESC_CONS           0x030u
#define WME_CMPL_BASE_LO        0x040u
#define WME_CMPL_BASE_HI        0x044u
#define WME_CMPL_SIZE           0x048u
#define WME_CMPL_PROD           0x04Cu
#define WME_CMPL_CONS           0x050u
#define WME_FILTER_TAPS0        0x060u
#define WME_FILTER_TAPS1        0x064u
#define WME_FILTER_CTRL         0x068u
#define WME_RD_REF_LO           0x080u
#define WME_RD_REF_HI           0x084u
#define WME_RD_CUR_LO           0x088u
#define WME_RD_CUR_HI           0x08Cu
#define WME_RD_PRED_LO          0x090u
#define WME_RD_PRED_HI          0x094u
#define WME_RD_DESC_LO          0x098u
#define WME_RD_DESC_HI          0x09Cu
#define WME_WR_LO               0x0A0u
#define WME_WR_HI               0x0A4u
#define WME_BUSY_CYC_LO         0x0A8u
#define WME_BUSY_CYC_HI         0x0ACu
#define WME_STRIPE_CYC_LO       0x0B0u
#define WME_STRIPE_CYC_HI       0x0B4u
#define WME_COST_TABLE(i)       (0x100u + 4u * (uint32_t)(i))
#define WME_COST_TABLE_ENTRIES  64u

/* Reset values */
#define WME_ID_VALUE            0x574D0103u
#define WME_FILTER_TAPS0_RESET  0x14FB0100u
#define WME_FILTER_TAPS1_RESET  0x0001FB14u
#define WME_FILTER_CTRL_RESET   0x65u

/* CTRL */
#define WME_CTRL_ENABLE         (1u << 0)
#define WME_CTRL_ABORT          (1u << 1)
#define WME_CTRL_INIT           (1u << 2)
#define WME_CTRL_CLEAR_COUNTERS (1u << 3)

/* STATUS */
#define WME_STATUS_BUSY            (1u << 0)
#define WME_STATUS_HALTED          (1u << 1)
#define WME_STATUS_ABORTING        (1u << 2)
#define WME_STATUS_COMPLETION_FULL (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define WME_IRQ_COMPLETION      (1u << 0)
#define WME_IRQ_JOB_ERROR       (1u << 1)
#define WME_IRQ_ABORT_DONE      (1u << 2)
#define WME_IRQ_FAULT           (1u << 3)

/* FAULT_STATUS */
#define WME_FAULT_DESC_READ     (1u << 0)
#define WME_FAULT_CMPL_WRITE    (1u << 1)
#define WME_FAULT_RESP_SHIFT    2u
#define WME_FAULT_RESP_MASK     (3u << WME_FAULT_RESP_SHIFT)
#define WME_FAULT_ADDR_HI_MASK  0xFFu

/* Ring registers */
#define WME_DESC_BASE_LO_MASK   0xFFFFFFC0u
#define WME_CMPL_BASE_LO_MASK   0xFFFFFFE0u
#define WME_BASE_HI_MASK        0xFFu
#define WME_RING_SIZE_MIN       2u
#define WME_RING_SIZE_MAX       4096u

/* FILTER_CTRL */
#define WME_FILTER_SHIFT_SHIFT  0u
#define WME_FILTER_SHIFT_MASK   (0xFu << WME_FILTER_SHIFT_SHIFT)
#define WME_FILTER_LENGTH_SHIFT 4u
#define WME_FILTER_LENGTH_MASK  (0xFu << WME_FILTER_LENGTH_SHIFT)
#define WME_COST_ENTRY_MASK     0xFFu

/* Descriptor: 32 little-endian words, addresses in 64-byte units */
#define WME_DESC_BYTES          128u
#define WME_DESC_WORDS          32u
#define WME_ADDR_SHIFT          6u

#define WME_DESC_W_CTRL         0u
#define WME_DESC_W_SIZE         1u
#define WME_DESC_W_RANGE        2u
#define WME_DESC_W_LAMBDA       3u
#define WME_DESC_W_MV_SCALE     4u
#define WME_DESC_W_POS_SCALE    5u
#define WME_DESC_W_SOURCE       6u
#define WME_DESC_W_SPATIAL_PROD 7u
#define WME_DESC_W_TEMPORAL_PROD 8u
#define WME_DESC_W_DIST_CUR     9u
#define WME_DESC_W_DIST_SRC     10u
#define WME_DESC_W_CUR_A        11u
#define WME_DESC_W_CUR_B        12u
#define WME_DESC_W_REF(s)       (13u + (uint32_t)(s))
#define WME_DESC_W_RECORD(s)    (17u + (uint32_t)(s))
#define WME_DESC_W_SPATIAL(s)   (21u + (uint32_t)(s))
#define WME_DESC_W_TEMPORAL(s)  (25u + (uint32_t)(s))
#define WME_DESC_W_TABLE        29u
#define WME_DESC_W_MORE_REFS    30u
#define WME_DESC_W_COOKIE       31u

/* Word 30: further references of the list of search s */
#define WME_DESC_MORE_REFS_SHIFT(s) (2u * (uint32_t)(s))
#define WME_DESC_MORE_REFS_MASK(s)  (0x3u << WME_DESC_MORE_REFS_SHIFT(s))
#define WME_MORE_REFS_MAX           3u

/* Search table: 32-byte entries of eight words */
#define WME_TABLE_ENTRY_BYTES       32u
#define WME_TABLE_ENTRIES_MAX       12u
#define WME_TABLE_W_REF             0u
#define WME_TABLE_W_RECORD          1u
#define WME_TABLE_W_SPATIAL         2u
#define WME_TABLE_W_TEMPORAL        3u
#define WME_TABLE_W_LINKS           4u
#define WME_TABLE_W_COST_SUM        5u
#define WME_TABLE_W_BI_SUM          6u
#define WME_TABLE_SPATIAL_PROD_SHIFT  0u
#define WME_TABLE_TEMPORAL_PROD_SHIFT 8u
#define WME_TABLE_DIST_CUR_SHIFT      16u
#define WME_TABLE_DIST_SRC_SHIFT      24u

/* Word 0 */
#define WME_DESC_LAYER_SHIFT        0u
#define WME_DESC_LAYER_MASK         (0x3u << WME_DESC_LAYER_SHIFT)
#define WME_DESC_PAIR               (1u << 2)
#define WME_DESC_LEVEL_CPLUS        (1u << 3)
#define WME_DESC_PAIRING            (1u << 4)
#define WME_DESC_MERGED             (1u << 5)
#define WME_DESC_FRAC_ENABLE        (1u << 6)
#define WME_DESC_AGGREGATE          (1u << 7)
#define WME_DESC_PRED_ENABLE_SHIFT  8u
#define WME_DESC_PRED_ENABLE_MASK   (0xFFu << WME_DESC_PRED_ENABLE_SHIFT)
#define WME_DESC_REFS_A_SHIFT       16u
#define WME_DESC_REFS_A_MASK        (0x3u << WME_DESC_REFS_A_SHIFT)
#define WME_DESC_REFS_B_SHIFT       18u
#define WME_DESC_REFS_B_MASK        (0x3u << WME_DESC_REFS_B_SHIFT)
#define WME_DESC_GOP_LOG2_SHIFT     20u
#define WME_DESC_GOP_LOG2_MASK      (0x7u << WME_DESC_GOP_LOG2_SHIFT)
#define WME_DESC_DEPTH10            (1u << 23)
#define WME_DESC_GOP_LEVEL_SHIFT    24u
#define WME_DESC_GOP_LEVEL_MASK     (0xFu << WME_DESC_GOP_LEVEL_SHIFT)

/* Predictor enables, bit i of pred_enable */
#define WME_PRED_ZERO               (1u << 0)
#define WME_PRED_CENTER             (1u << 1)
#define WME_PRED_SPATIAL            (1u << 2)
#define WME_PRED_SPATIAL_LEFT       (1u << 3)
#define WME_PRED_SPATIAL_RIGHT      (1u << 4)
#define WME_PRED_SPATIAL_UP         (1u << 5)
#define WME_PRED_SPATIAL_DOWN       (1u << 6)
#define WME_PRED_TEMPORAL           (1u << 7)
#define WME_PRED_SPATIAL_ANY        0x7Cu

/* Word 1 */
#define WME_DESC_WIDTH_SHIFT        0u
#define WME_DESC_WIDTH_MASK         (0x1FFFu << WME_DESC_WIDTH_SHIFT)
#define WME_DESC_HEIGHT_SHIFT       16u
#define WME_DESC_HEIGHT_MASK        (0xFFFu << WME_DESC_HEIGHT_SHIFT)

/* Word 2 */
#define WME_DESC_RANGE_X_SHIFT      0u
#define WME_DESC_RANGE_X_MASK       (0x7Fu << WME_DESC_RANGE_X_SHIFT)
#define WME_DESC_RANGE_Y_SHIFT      8u
#define WME_DESC_RANGE_Y_MASK       (0x1Fu << WME_DESC_RANGE_Y_SHIFT)
#define WME_DESC_REFINE_X_SHIFT     16u
#define WME_DESC_REFINE_X_MASK      (0x7Fu << WME_DESC_REFINE_X_SHIFT)
#define WME_DESC_REFINE_Y_SHIFT     24u
#define WME_DESC_REFINE_Y_MASK      (0x1Fu << WME_DESC_REFINE_Y_SHIFT)

/* Word 3 */
#define WME_DESC_LAMBDA_SHIFT       0u
#define WME_DESC_LAMBDA_MASK        (0xFFFu << WME_DESC_LAMBDA_SHIFT)
#define WME_DESC_STRIDE_SHIFT       16u
#define WME_DESC_STRIDE_MASK        (0xFFFFu << WME_DESC_STRIDE_SHIFT)

/* Word 4 */
#define WME_DESC_MV_SCALE_X_SHIFT   0u
#define WME_DESC_MV_SCALE_X_MASK    (0xFFFu << WME_DESC_MV_SCALE_X_SHIFT)
#define WME_DESC_MV_SCALE_Y_SHIFT   16u
#define WME_DESC_MV_SCALE_Y_MASK    (0xFFFu << WME_DESC_MV_SCALE_Y_SHIFT)

/* Word 5 */
#define WME_DESC_POS_SCALE_X_SHIFT  0u
#define WME_DESC_POS_SCALE_X_MASK   (0xFFFFu << WME_DESC_POS_SCALE_X_SHIFT)
#define WME_DESC_POS_SCALE_Y_SHIFT  16u
#define WME_DESC_POS_SCALE_Y_MASK   (0xFFFFu << WME_DESC_POS_SCALE_Y_SHIFT)

/* Word 6 */
#define WME_DESC_SRC_BLOCKS_X_SHIFT 0u
#define WME_DESC_SRC_BLOCKS_X_MASK  (0x1FFu << WME_DESC_SRC_BLOCKS_X_SHIFT)
#define WME_DESC_SRC_BLOCKS_Y_SHIFT 16u
#define WME_DESC_SRC_BLOCKS_Y_MASK  (0xFFu << WME_DESC_SRC_BLOCKS_Y_SHIFT)
#define WME_DESC_GROUP_SHIFT        24u
#define WME_DESC_GROUP_MASK         (0xFFu << WME_DESC_GROUP_SHIFT)

/* Words 7 to 10: one byte per search s */
#define WME_DESC_BYTE_SHIFT(s)      (8u * (uint32_t)(s))
#define WME_DESC_PROD_MASK(s)       (0xFFu << WME_DESC_BYTE_SHIFT(s))
#define WME_DESC_DIST_MASK(s)       (0x3Fu << WME_DESC_BYTE_SHIFT(s))
#define WME_PRODUCER_NONE           0x80u
#define WME_PRODUCER_EARLIEST       (-15)
#define WME_PRODUCER_LATEST         3

/* Searches: picture A list 0 and 1, picture B list 0 and 1 */
#define WME_NUM_SEARCHES            4u

/* Completion entry: 8 little-endian words */
#define WME_CMPL_BYTES              32u
#define WME_CMPL_WORDS              8u
#define WME_CMPL_W_HEADER           0u
#define WME_CMPL_W_COOKIE           1u
#define WME_CMPL_W_COST_SUM(s)      (2u + (uint32_t)(s))
#define WME_CMPL_W_BI_SUM_A         6u
#define WME_CMPL_W_BI_SUM_B         7u
#define WME_CMPL_INDEX_SHIFT        0u
#define WME_CMPL_INDEX_MASK         (0xFFFFu << WME_CMPL_INDEX_SHIFT)
#define WME_CMPL_STATUS_SHIFT       16u
#define WME_CMPL_STATUS_MASK        (0xFFu << WME_CMPL_STATUS_SHIFT)
#define WME_CMPL_REASON_SHIFT       24u
#define WME_CMPL_REASON_MASK        (0xFFu << WME_CMPL_REASON_SHIFT)

/* Completion status bits */
#define WME_CMPL_VALID              (1u << 0)
#define WME_CMPL_INVALID            (1u << 1)
#define WME_CMPL_READ_ERROR         (1u << 2)
#define WME_CMPL_WRITE_ERROR        (1u << 3)
#define WME_CMPL_SOURCE_FAILED      (1u << 4)
#define WME_CMPL_ERRORS             0x1Eu

/* Validation reason codes */
#define WME_REASON_NONE             0u
#define WME_REASON_SIZE             1u
#define WME_REASON_STRIDE           2u
#define WME_REASON_REFERENCES       3u
#define WME_REASON_RANGE            4u
#define WME_REASON_REFINEMENT       5u
#define WME_REASON_MERGED           6u
#define WME_REASON_GOP              7u
#define WME_REASON_LAYER            8u
#define WME_REASON_SCALE            9u
#define WME_REASON_OWN_FIELD        10u
#define WME_REASON_DISTANCE         11u
#define WME_REASON_PRODUCER         12u
#define WME_REASON_AGGREGATE_LEVEL  13u
#define WME_REASON_AGGREGATE_REGION 14u
#define WME_REASON_FURTHER_REFERENCES 15u

/* Largest refinement region of an aggregating job, (2 rx + 1) * (2 ry + 1) */
#define WME_AGGREGATE_MAX_CANDIDATES 1225u

/* Record: 64 bytes per block and search, bit i in byte i / 8 */
#define WME_RECORD_BYTES            64u
#define WME_RECORD_PARTITIONS       9u
#define WME_RECORD_MV_X_BIT(p)      (32u * (uint32_t)(p))
#define WME_RECORD_MV_Y_BIT(p)      (32u * (uint32_t)(p) + 16u)
#define WME_RECORD_MV_BITS          16u
#define WME_RECORD_COST_BIT(p)      (288u + 20u * (uint32_t)(p))
#define WME_RECORD_COST_BITS        20u
#define WME_RECORD_BI_COST_BIT      468u
#define WME_RECORD_BI_VALID_BIT     488u
#define WME_RECORD_FRAC_BIT         489u

/* Area record: 64 bytes per 64x64 area and search, after the block records */
#define WME_AREA_PARTITIONS         9u
#define WME_AREA_BLOCKS             4u
#define WME_AREA_MV_X_BIT(p)        (32u * (uint32_t)(p))
#define WME_AREA_MV_Y_BIT(p)        (32u * (uint32_t)(p) + 16u)
#define WME_AREA_COST_BIT(p)        (288u + 21u * (uint32_t)(p))
#define WME_AREA_COST_BITS          21u
#define WME_AREA_VALID_BIT(p)       (477u + (uint32_t)(p))
#define WME_AREA_COST_HIGH_BIT(p)   (486u + 2u * (uint32_t)(p))
#define WME_AREA_COST_HIGH_BITS     2u

/* Picture layout: tiles of 16 columns by 4 rows */
#define WME_TILE_COLS               16u
#define WME_TILE_ROWS               4u
#define WME_TILE_BYTES              64u

/* LSB plane of a 10-bit picture: tiles of 16 columns by 16 rows, 2 bits per sample,
   stride * ceil(height / 4) units after the MSB plane */
#define WME_LSB_TILE_ROWS           16u
#define WME_LSB_SAMPLE_BITS         2u
#define WME_LSB_PLANE_OFFSET(stride, height) \
  ((uint32_t)(stride) * (((uint32_t)(height) + 3u) / 4u))

#endif /* WME_REGS_H */
