#ifndef AMB_REGS_H
#define AMB_REGS_H

#include <stdint.h>

/* Byte offsets from the APB base. Every register is 32 bits wide. */
#define AMB_REG_ID                 0x0000u
#define AMB_REG_BUILD_INFO         0x0004u
#define AMB_REG_CMD                0x0008u
#define AMB_REG_STATUS             0x000Cu
#define AMB_REG_INT_STATUS         0x0010u
#define AMB_REG_INT_ENABLE         0x0014u
#define AMB_REG_ERR_STATUS         0x0018u
#define AMB_REG_TOGGLE_BUDGET      0x0020u
#define AMB_REG_HAMMER_COUNT       0x0024u
#define AMB_REG_PAUSE_CYCLES       0x0028u
#define AMB_REG_WALK_BASE          0x002Cu
#define AMB_REG_KEYON_CYCLES       0x0030u
#define AMB_REG_RUN_CYCLES         0x0034u
#define AMB_REG_GROUP_CFG(g)       (0x0100u + 8u * (unsigned)(g))
#define AMB_REG_GROUP_TIMEOUT(g)   (0x0104u + 8u * (unsigned)(g))
#define AMB_REG_GROUP_STATUS(g)    (0x0140u + 4u * (unsigned)(g))
#define AMB_REG_GROUP_CYCLES(g)    (0x0160u + 4u * (unsigned)(g))
#define AMB_REG_COLLAR_GROUP(c)    (0x0200u + 4u * (unsigned)(c))
#define AMB_REG_COLLAR_STATUS(c)   (0x0300u + 4u * (unsigned)(c))
#define AMB_REG_SHAPE0(c)          (0x0400u + 8u * (unsigned)(c))
#define AMB_REG_SHAPE1(c)          (0x0404u + 8u * (unsigned)(c))
#define AMB_REG_FIFO_STATUS        0x0800u
#define AMB_REG_FIFO_OVERFLOW      0x0804u
#define AMB_REG_FIFO_HEAD_INFO     0x0808u
#define AMB_REG_FIFO_HEAD_ADDR     0x080Cu
#define AMB_REG_FIFO_HEAD_BITS(k)  (0x0810u + 4u * (unsigned)(k))
#define AMB_REG_FIFO_HEAD_REPEAT   0x0824u
#define AMB_REG_FIFO_POP           0x0830u
#define AMB_REG_PROG_DESC_LO(e)    (0x0A00u + 8u * (unsigned)(e))
#define AMB_REG_PROG_DESC_HI(e)    (0x0A04u + 8u * (unsigned)(e))
#define AMB_REG_PROG_TABLE(k)      (0x0C00u + 4u * (unsigned)(k))
#define AMB_REG_ONLINE_CTRL        0x0D00u
#define AMB_REG_ONLINE_MASK_LO     0x0D04u
#define AMB_REG_ONLINE_MASK_HI     0x0D08u
#define AMB_REG_ONLINE_STATUS      0x0D0Cu
#define AMB_REG_FUSE_STATUS        0x0E00u
#define AMB_REG_FUSE_CYCLES        0x0E04u
#define AMB_REG_FUSE_VERIFY        0x0E08u
#define AMB_REG_ECC_CE_THRESHOLD   0x0F00u
#define AMB_REG_ECC_CAPTURE        0x0F04u
#define AMB_REG_ECC_INJECT         0x0F08u
#define AMB_REG_ECC_VALID_LO       0x0F0Cu
#define AMB_REG_ECC_VALID_HI       0x0F10u
#define AMB_REG_COLLAR_WINDOW(c, r) (0x4000u + 0x100u * (unsigned)(c) + 4u * (unsigned)(r))
#define AMB_REG_COLLAR_COUNT(c, r) (0x8000u + 0x200u * (unsigned)(c) + 4u * (unsigned)(r))

/* Limits */
#define AMB_MAX_COLLARS            64u
#define AMB_MAX_GROUPS             8u
#define AMB_MAX_SLOTS              8u
#define AMB_PROG_ELEMS             32u
#define AMB_ELEM_OPS               8u
#define AMB_STORE_ELEMS            64u
#define AMB_USER_PROGS             4u
#define AMB_FIFO_HEAD_BITS_WORDS   5u
#define AMB_MAX_SPARE_ROWS         4u
#define AMB_MAX_SPARE_COLS         4u
#define AMB_MAX_SPARE_WORDS        8u
#define AMB_ID_VALUE               0x414D4201u

/* Field helpers */
#define AMB_FIELD_GET(value, pos, width) (((uint32_t)(value) >> (pos)) & ((1u << (width)) - 1u))
#define AMB_FIELD_PUT(field, pos, width) (((uint32_t)(field) & ((1u << (width)) - 1u)) << (pos))

/* BUILD_INFO */
#define AMB_BUILD_INFO_COLLARS_POS      0u
#define AMB_BUILD_INFO_COLLARS_W        7u
#define AMB_BUILD_INFO_SLOTS_POS        8u
#define AMB_BUILD_INFO_SLOTS_W          4u
#define AMB_BUILD_INFO_GROUPS_POS       12u
#define AMB_BUILD_INFO_GROUPS_W         4u
#define AMB_BUILD_INFO_FIFO_DEPTH_POS   16u
#define AMB_BUILD_INFO_FIFO_DEPTH_W     8u
#define AMB_BUILD_INFO_LINK_STAGES_POS  24u
#define AMB_BUILD_INFO_LINK_STAGES_W    3u

/* CMD codes, bits 3:0 */
#define AMB_CMD_NONE               0u
#define AMB_CMD_RUN                1u
#define AMB_CMD_ABORT              2u
#define AMB_CMD_KEYON              3u
#define AMB_CMD_FIFO_CLEAR         4u
#define AMB_CMD_REPAIR_APPLY       5u
#define AMB_CMD_FUSE_PROGRAM       6u
#define AMB_CMD_FUSE_LOAD          7u
#define AMB_CMD_ONLINE_START       8u
#define AMB_CMD_ONLINE_STOP        9u

/* STATUS */
#define AMB_ST_BUSY                (1u << 0)
#define AMB_ST_DONE                (1u << 1)
#define AMB_ST_PASS                (1u << 2)
#define AMB_ST_KEYON_ACTIVE        (1u << 3)
#define AMB_ST_KEYON_DONE          (1u << 4)
#define AMB_ST_KEYON_PASS          (1u << 5)
#define AMB_ST_ONLINE_ACTIVE       (1u << 6)
#define AMB_ST_FUSE_STATE_POS      8u
#define AMB_ST_FUSE_STATE_W        2u
#define AMB_ST_FUSE_BUSY           (1u << 10)

#define AMB_FUSE_LOADING           0u
#define AMB_FUSE_APPLIED           1u
#define AMB_FUSE_BLANK             2u
#define AMB_FUSE_CORRUPT           3u

/* INT_STATUS and INT_ENABLE */
#define AMB_INT_DONE               (1u << 0)
#define AMB_INT_FAIL               (1u << 1)
#define AMB_INT_TIMEOUT            (1u << 2)
#define AMB_INT_ONLINE_ERR         (1u << 3)
#define AMB_INT_FUSE_ERR           (1u << 4)
#define AMB_INT_OVERFLOW           (1u << 5)
#define AMB_INT_ECC_UE             (1u << 6)
#define AMB_INT_ECC_CE             (1u << 7)
#define AMB_INT_ALL                0xFFu

/* ERR_STATUS */
#define AMB_ERR_APB_CMD_REJECTED   (1u << 0)
#define AMB_ERR_TAP_CMD_REJECTED   (1u << 1)
#define AMB_ERR_OVER_BUDGET        (1u << 2)
#define AMB_ERR_ILLEGAL_WRITE      (1u << 3)
#define AMB_ERR_ALL                0xFu

/* Run parameters */
#define AMB_TOGGLE_BUDGET_W        16u
#define AMB_HAMMER_COUNT_W         16u
#define AMB_PAUSE_CYCLES_W         24u
#define AMB_WALK_BASE_W            17u

/* GROUP_CFG */
#define AMB_GROUP_CFG_ENABLE       (1u << 0)
#define AMB_GROUP_CFG_PROG_POS     4u
#define AMB_GROUP_CFG_PROG_W       4u
#define AMB_GROUP_CFG_MODE_POS     8u
#define AMB_GROUP_CFG_MODE_W       2u
#define AMB_GROUP_CFG_DIAG         (1u << 10)

/* Test modes (GROUP_CFG mode and collar window STATE mode) */
#define AMB_MODE_FUNC              0u
#define AMB_MODE_RAW               1u
#define AMB_MODE_REPAIRED          2u
#define AMB_MODE_ONLINE            3u

/* Program identifiers */
#define AMB_PROG_MARCH_CM          0u
#define AMB_PROG_MARCH_CP          1u
#define AMB_PROG_CHECKER           2u
#define AMB_PROG_USER0             8u
#define AMB_PROG_USER(k)           (8u + (unsigned)(k))

/* GROUP_STATUS */
#define AMB_GROUP_STATUS_STATE_POS 0u
#define AMB_GROUP_STATUS_STATE_W   3u
#define AMB_GROUP_STATUS_WIDTH_POS 16u
#define AMB_GROUP_STATUS_WIDTH_W   16u

#define AMB_GSTATE_IDLE            0u
#define AMB_GSTATE_PENDING         1u
#define AMB_GSTATE_RUNNING         2u
#define AMB_GSTATE_PASS            3u
#define AMB_GSTATE_FAIL            4u
#define AMB_GSTATE_TIMEOUT         5u
#define AMB_GSTATE_SKIPPED         6u
#define AMB_GSTATE_ABORTED         7u

/* COLLAR_GROUP and COLLAR_STATUS */
#define AMB_COLLAR_GROUP_W         3u
#define AMB_COLLAR_STATUS_DONE     (1u << 0)
#define AMB_COLLAR_STATUS_FAIL     (1u << 1)
#define AMB_COLLAR_STATUS_REPAIR_NEEDED  (1u << 2)
#define AMB_COLLAR_STATUS_NOT_REPAIRABLE (1u << 3)

/* SHAPE0 */
#define AMB_SHAPE0_WORDS_POS       0u
#define AMB_SHAPE0_WORDS_W         17u
#define AMB_SHAPE0_DATA_BITS_POS   24u
#define AMB_SHAPE0_DATA_BITS_W     8u

/* SHAPE1 */
#define AMB_SHAPE1_PORT_1R1W       (1u << 0)
#define AMB_SHAPE1_MUX_POS         1u
#define AMB_SHAPE1_MUX_W           4u
#define AMB_SHAPE1_READ_LAT_POS    5u
#define AMB_SHAPE1_READ_LAT_W      2u
#define AMB_SHAPE1_SPARE_ROWS_POS  7u
#define AMB_SHAPE1_SPARE_ROWS_W    3u
#define AMB_SHAPE1_SPARE_COLS_POS  10u
#define AMB_SHAPE1_SPARE_COLS_W    3u
#define AMB_SHAPE1_SPARE_WORDS_POS 13u
#define AMB_SHAPE1_SPARE_WORDS_W   4u
#define AMB_SHAPE1_BIRA_POS        17u
#define AMB_SHAPE1_BIRA_W          2u
#define AMB_SHAPE1_GROUP_POS       19u
#define AMB_SHAPE1_GROUP_W         3u
#define AMB_SHAPE1_ECC_POS         22u
#define AMB_SHAPE1_ECC_W           3u

#define AMB_BIRA_NONE              0u
#define AMB_BIRA_ESP               1u
#define AMB_BIRA_RM                2u
#define AMB_BIRA_WORD              3u

/* SHAPE1 ECC field: SECDED lane width */
#define AMB_ECC_NONE               0u
#define AMB_ECC_D16                1u
#define AMB_ECC_D32                2u
#define AMB_ECC_D64                3u
#define AMB_ECC_D128               4u

/* FIFO_STATUS */
#define AMB_FIFO_STATUS_COUNT_POS  0u
#define AMB_FIFO_STATUS_COUNT_W    8u
#define AMB_FIFO_STATUS_EMPTY      (1u << 8)
#define AMB_FIFO_STATUS_FULL       (1u << 9)

/* FIFO_HEAD_INFO */
#define AMB_FIFO_INFO_COLLAR_POS   0u
#define AMB_FIFO_INFO_COLLAR_W     6u
#define AMB_FIFO_INFO_ELEM_POS     8u
#define AMB_FIFO_INFO_ELEM_W       5u
#define AMB_FIFO_INFO_OP_POS       16u
#define AMB_FIFO_INFO_OP_W         3u
#define AMB_FIFO_INFO_VALID        (1u << 31)

/* FIFO_HEAD_ADDR and FIFO_HEAD_REPEAT */
#define AMB_FIFO_ADDR_W            17u
#define AMB_FIFO_REPEAT_W          16u

/* PROG_DESC_LO: operation k in bits 4k+3:4k, kind in 4k+3:4k+1, polarity in 4k */
#define AMB_DESC_OP_POS(k)         (4u * (unsigned)(k))
#define AMB_DESC_OP(kind, pol)     ((((uint32_t)(kind) & 7u) << 1) | ((uint32_t)(pol) & 1u))

#define AMB_OP_READ                0u
#define AMB_OP_WRITE               1u
#define AMB_OP_INV_WRITE           2u
#define AMB_OP_HAMMER_READ         3u
#define AMB_OP_HAMMER_WRITE        4u
#define AMB_OP_PAUSE               5u

/* PROG_DESC_HI */
#define AMB_DESC_HI_LAST_OP_POS    0u
#define AMB_DESC_HI_LAST_OP_W      3u
#define AMB_DESC_HI_AMODE_POS      4u
#define AMB_DESC_HI_AMODE_W        3u
#define AMB_DESC_HI_COL_FAST       (1u << 7)
#define AMB_DESC_HI_BG_POS         8u
#define AMB_DESC_HI_BG_W           3u
#define AMB_DESC_HI_ORDER_POS      12u
#define AMB_DESC_HI_ORDER_W        2u

#define AMB_ORDER_UP               0u
#define AMB_ORDER_DOWN             1u
#define AMB_ORDER_EITHER           2u

#define AMB_AMODE_BINARY           0u
#define AMB_AMODE_GRAY             1u
#define AMB_AMODE_COMPLEMENT       2u
#define AMB_AMODE_LFSR             3u
#define AMB_AMODE_WALKING          4u

#define AMB_BG_SOLID               0u
#define AMB_BG_CHECKER             1u
#define AMB_BG_ROW_STRIPE          2u
#define AMB_BG_COL_STRIPE          3u
#define AMB_BG_PAIR_55AA           4u

#define AMB_DESC_HI(last_op, amode, col_fast, bg, order)                   \
  (AMB_FIELD_PUT((last_op), AMB_DESC_HI_LAST_OP_POS, AMB_DESC_HI_LAST_OP_W) | \
   AMB_FIELD_PUT((amode), AMB_DESC_HI_AMODE_POS, AMB_DESC_HI_AMODE_W) |       \
   ((col_fast) ? AMB_DESC_HI_COL_FAST : 0u) |                                \
   AMB_FIELD_PUT((bg), AMB_DESC_HI_BG_POS, AMB_DESC_HI_BG_W) |                \
   AMB_FIELD_PUT((order), AMB_DESC_HI_ORDER_POS, AMB_DESC_HI_ORDER_W))

/* PROG_TABLE */
#define AMB_PROG_TABLE_BASE_POS    0u
#define AMB_PROG_TABLE_BASE_W      6u
#define AMB_PROG_TABLE_LAST_POS    8u
#define AMB_PROG_TABLE_LAST_W      5u

/* ONLINE_CTRL */
#define AMB_ONLINE_CTRL_RATE_POS       0u
#define AMB_ONLINE_CTRL_RATE_W         16u
#define AMB_ONLINE_CTRL_THRESHOLD_POS  16u
#define AMB_ONLINE_CTRL_THRESHOLD_W    8u
#define AMB_ONLINE_CTRL_SCRUB          (1u << 24)
#define AMB_ONLINE_CTRL_RESET          0x00040010u

/* ONLINE_STATUS */
#define AMB_ONLINE_STATUS_ACTIVE           (1u << 0)
#define AMB_ONLINE_STATUS_ERROR            (1u << 1)
#define AMB_ONLINE_STATUS_FIRST_COLLAR_POS 2u
#define AMB_ONLINE_STATUS_FIRST_COLLAR_W   6u
#define AMB_ONLINE_STATUS_PASSES_POS       16u
#define AMB_ONLINE_STATUS_PASSES_W         16u

/* FUSE_STATUS */
#define AMB_FUSE_STATUS_STATE_POS      0u
#define AMB_FUSE_STATUS_STATE_W        2u
#define AMB_FUSE_STATUS_BUSY           (1u << 2)
#define AMB_FUSE_STATUS_PROGRAMMED     (1u << 3)
#define AMB_FUSE_STATUS_ERROR_POS      4u
#define AMB_FUSE_STATUS_ERROR_W        4u
#define AMB_FUSE_STATUS_RECORDS_POS    16u
#define AMB_FUSE_STATUS_RECORDS_W      10u

/* Fuse error codes (FUSE_STATUS error field) */
#define AMB_FUSE_ERR_NONE          0u
#define AMB_FUSE_ERR_CRC           1u
#define AMB_FUSE_ERR_HEADER        2u
#define AMB_FUSE_ERR_COUNT         3u
#define AMB_FUSE_ERR_ORDER         4u
#define AMB_FUSE_ERR_RECORD        5u
#define AMB_FUSE_ERR_NOT_BLANK     6u
#define AMB_FUSE_ERR_VERIFY        7u

/* Fuse image: header word 0, records 1 to n, CRC-32 word n + 1 */
#define AMB_FUSE_WORDS             1024u
#define AMB_FUSE_MAGIC             0x4D42u
#define AMB_FUSE_HEADER_MAGIC_POS  16u
#define AMB_FUSE_HEADER_COUNT_POS  0u
#define AMB_FUSE_HEADER_COUNT_W    16u
#define AMB_FUSE_REC_ENTRY_POS     16u
#define AMB_FUSE_REC_ENTRY_W       10u
#define AMB_FUSE_REC_VALUE_POS     0u
#define AMB_FUSE_REC_VALUE_W       16u
#define AMB_FUSE_CRC_POLY          0xEDB88320u
#define AMB_FUSE_CRC_INIT          0xFFFFFFFFu
#define AMB_FUSE_CRC_XOR_OUT       0xFFFFFFFFu

/* ECC_CE_THRESHOLD: corrected count that raises ECC_CE, 0 never */
#define AMB_ECC_CE_THRESHOLD_W     16u

/* ECC_CAPTURE and ECC_INJECT, written with all four byte strobes */
#define AMB_ECC_COLLAR_POS         0u
#define AMB_ECC_COLLAR_W           6u
#define AMB_ECC_INJ_LANE_POS       6u
#define AMB_ECC_INJ_LANE_W         3u
#define AMB_ECC_INJ_POS0_VALID     (1u << 9)
#define AMB_ECC_INJ_POS1_VALID     (1u << 10)
#define AMB_ECC_INJ_POS0_POS       16u
#define AMB_ECC_INJ_POS1_POS       24u
#define AMB_ECC_INJ_POS_W          8u

/* ECC_VALID_LO bit c for collars 0 to 31, ECC_VALID_HI bit c - 32 for collars 32 to 63 */
#define AMB_ECC_VALID_REG(c)       ((unsigned)(c) < 32u ? AMB_REG_ECC_VALID_LO : AMB_REG_ECC_VALID_HI)
#define AMB_ECC_VALID_BIT(c)       (1u << ((unsigned)(c) % 32u))

/* Collar window words */
#define AMB_COLLAR_STATE           0u
#define AMB_COLLAR_FAIL_COUNT      1u
#define AMB_COLLAR_DROP_COUNT      2u
#define AMB_COLLAR_OP_COUNT        3u
#define AMB_COLLAR_ELEM_COUNT      4u
#define AMB_COLLAR_REPAIR_RESULT   5u
#define AMB_COLLAR_REPAIR_ACTIVE   6u
#define AMB_COLLAR_RESULT_ROW(k)   (8u + (unsigned)(k))
#define AMB_COLLAR_RESULT_COL(k)   (12u + (unsigned)(k))
#define AMB_COLLAR_RESULT_WORD(k)  (16u + (unsigned)(k))
#define AMB_COLLAR_ACTIVE_ROW(k)   (24u + (unsigned)(k))
#define AMB_COLLAR_ACTIVE_COL(k)   (28u + (unsigned)(k))
#define AMB_COLLAR_ACTIVE_WORD(k)  (32u + (unsigned)(k))
#define AMB_COLLAR_ONLINE_STATE    40u
#define AMB_COLLAR_ONLINE_ERROR    41u
#define AMB_COLLAR_ONLINE_EXP      42u
#define AMB_COLLAR_ONLINE_OBS      43u
#define AMB_COLLAR_ECC_STATE       48u
#define AMB_COLLAR_ECC_FUNC_REC    49u
#define AMB_COLLAR_ECC_FUNC_ADDR   50u
#define AMB_COLLAR_ECC_FUNC_COUNT  51u
#define AMB_COLLAR_ECC_ONLINE_REC  52u
#define AMB_COLLAR_ECC_ONLINE_ADDR 53u
#define AMB_COLLAR_ECC_ONLINE_COUNT 54u
#define AMB_COLLAR_SCRUB_WRITEBACKS 55u
#define AMB_COLLAR_SCRUB_DEMANDS   56u
#define AMB_COLLAR_SCRUB_DROPS     57u

/* Collar count words */
#define AMB_COUNT_STATUS           0u
#define AMB_COUNT_ROW(k)           (8u + (unsigned)(k))
#define AMB_COUNT_IO(j)            (16u + (unsigned)(j))
#define AMB_COUNT_WORDS            128u
#define AMB_COUNT_IO_WORDS         37u
/* Word and bit position of IO i's count, four IOs to a word */
#define AMB_COUNT_IO_WORD(i)       AMB_COUNT_IO((unsigned)(i) / 4u)
#define AMB_COUNT_IO_POS(i)        (8u * ((unsigned)(i) % 4u))
#define AMB_COUNT_ROWS             8u
#define AMB_COUNT_MAX              255u
#define AMB_COUNT_UNTRACKED_MAX    0xFFFFu
#define AMB_COUNT_STATUS_ROWS_MASK 0xFu
#define AMB_COUNT_STATUS_OVERFLOW  (1u << 4)
#define AMB_COUNT_STATUS_UNTRACKED_POS 16u
#define AMB_COUNT_ROW_ROW_MASK     0x1FFFFu
#define AMB_COUNT_ROW_COUNT_POS    24u

/* FUSE_VERIFY fields */
#define AMB_FUSE_VERIFY_VALID      (1u << 31)
#define AMB_FUSE_VERIFY_ADDR_MASK  0x3FFu

#define AMB_COLLAR_STATE_BUSY      (1u << 0)
#define AMB_COLLAR_STATE_DONE      (1u << 1)
#define AMB_COLLAR_STATE_FAIL      (1u << 2)
#define AMB_COLLAR_STATE_STALLED   (1u << 3)
#define AMB_COLLAR_STATE_MODE_POS  4u
#define AMB_COLLAR_STATE_MODE_W    2u

/* REPAIR_RESULT */
#define AMB_REPAIR_RESULT_VALID        (1u << 0)
#define AMB_REPAIR_RESULT_REPAIRABLE   (1u << 1)
#define AMB_REPAIR_RESULT_OVERFLOW     (1u << 2)
#define AMB_REPAIR_RESULT_ROWS_POS     4u
#define AMB_REPAIR_RESULT_ROWS_W       3u
#define AMB_REPAIR_RESULT_COLS_POS     8u
#define AMB_REPAIR_RESULT_COLS_W       3u
#define AMB_REPAIR_RESULT_WORDS_POS    12u
#define AMB_REPAIR_RESULT_WORDS_W      4u

/* REPAIR_ACTIVE: valid bits of the active entries */
#define AMB_REPAIR_ACTIVE_ROWS_POS     0u
#define AMB_REPAIR_ACTIVE_ROWS_W       4u
#define AMB_REPAIR_ACTIVE_COLS_POS     4u
#define AMB_REPAIR_ACTIVE_COLS_W       4u
#define AMB_REPAIR_ACTIVE_WORDS_POS    8u
#define AMB_REPAIR_ACTIVE_WORDS_W      8u

/* RESULT_* and ACTIVE_* entry words */
#define AMB_REPAIR_ENTRY_VALID         (1u << 31)
#define AMB_REPAIR_ENTRY_ROW_W         16u
#define AMB_REPAIR_ENTRY_IO_W          8u
#define AMB_REPAIR_ENTRY_WORD_W        16u

/* ONLINE_STATE and ONLINE_ERROR */
#define AMB_COLLAR_ONLINE_BUSY         (1u << 0)
#define AMB_COLLAR_ONLINE_ERR          (1u << 1)
#define AMB_COLLAR_ONLINE_ECC_ERR      (1u << 2)
#define AMB_COLLAR_ONLINE_SCRUB        (1u << 3)
#define AMB_COLLAR_ONLINE_PASSES_POS   16u
#define AMB_COLLAR_ONLINE_PASSES_W     16u
#define AMB_COLLAR_ONLINE_ERROR_VALID  (1u << 31)
#define AMB_COLLAR_ONLINE_ERROR_ADDR_W 17u

/* ECC_STATE */
#define AMB_ECC_STATE_FUNC_VALID       (1u << 0)
#define AMB_ECC_STATE_ONLINE_VALID     (1u << 1)
#define AMB_ECC_STATE_ARMED            (1u << 2)
#define AMB_ECC_STATE_TAKEN            (1u << 3)
#define AMB_ECC_STATE_ECC_POS          4u
#define AMB_ECC_STATE_ECC_W            3u

/* ECC_FUNC_REC and ECC_ONLINE_REC: snapshot of the record */
#define AMB_ECC_REC_VALID              (1u << 31)
#define AMB_ECC_REC_UE                 (1u << 30)
#define AMB_ECC_REC_OVERFLOW           (1u << 29)
#define AMB_ECC_REC_LANE_POS           16u
#define AMB_ECC_REC_LANE_W             3u
#define AMB_ECC_REC_SYNDROME_POS       0u
#define AMB_ECC_REC_SYNDROME_W         9u

/* ECC_FUNC_ADDR and ECC_ONLINE_ADDR; ECC_FUNC_COUNT and ECC_ONLINE_COUNT, saturating */
#define AMB_ECC_ADDR_W                 16u
#define AMB_ECC_COUNT_CE_POS           0u
#define AMB_ECC_COUNT_UE_POS           16u
#define AMB_ECC_COUNT_W                16u
#define AMB_ECC_COUNT_MAX              0xFFFFu

/* TAP instructions */
#define AMB_IR_W                   4u
#define AMB_IR_IDCODE              0x2u
#define AMB_IR_NETWORK             0xAu
#define AMB_IR_BYPASS              0xFu

/* Access network: REG_ACCESS TDR, shifted in (64-bit image) */
#define AMB_NET_ACCESS_W           58u
#define AMB_NET_IN_START           (1ull << 0)
#define AMB_NET_IN_KEY_POS         1u
#define AMB_NET_KEY_W              8u
#define AMB_NET_KEY                0x4Bu
#define AMB_NET_IN_WRITE           (1ull << 9)
#define AMB_NET_IN_ADDR_POS        10u
#define AMB_NET_IN_ADDR_W          16u
#define AMB_NET_IN_WDATA_POS       26u
#define AMB_NET_IN_KEYED_START     (AMB_NET_IN_START | ((uint64_t)AMB_NET_KEY << AMB_NET_IN_KEY_POS))

/* REG_ACCESS TDR, captured */
#define AMB_NET_OUT_READY          (1ull << 0)
#define AMB_NET_OUT_ERROR          (1ull << 1)
#define AMB_NET_OUT_REJECTED       (1ull << 2)
#define AMB_NET_OUT_LOST           (1ull << 3)
#define AMB_NET_OUT_RDATA_POS      26u

/* STATUS TDR */
#define AMB_NET_STATUS_W           32u
#define AMB_NET_STATUS_INT_POS     16u
#define AMB_NET_STATUS_INT_W       8u
#define AMB_NET_STATUS_CORE_UP     (1u << 31)

/* Collar result TDR, COLLAR_STATUS bits 3:0 */
#define AMB_NET_RESULT_W           4u
#define AMB_NET_RESULT_DONE        (1u << 0)
#define AMB_NET_RESULT_FAIL        (1u << 1)
#define AMB_NET_RESULT_REPAIR_NEEDED  (1u << 2)
#define AMB_NET_RESULT_NOT_REPAIRABLE (1u << 3)

/* Path: collar, status and access SIB from the TDO side */
#define AMB_NET_ROOT_SIBS          3u
#define AMB_NET_BANK_SIZE          8u
#define AMB_NET_BANKS(n)           (((unsigned)(n) + AMB_NET_BANK_SIZE - 1u) / AMB_NET_BANK_SIZE)
#define AMB_NET_SIB_COLLAR_POS     0u

/* Scan length; collar_len is the collar segment's length, 0 while the collar SIB is closed */
#define AMB_NET_SCAN_LEN(collar_len, status_open, access_open) \
  (AMB_NET_ROOT_SIBS + (unsigned)(collar_len) + ((status_open) ? AMB_NET_STATUS_W : 0u) + \
   ((access_open) ? AMB_NET_ACCESS_W : 0u))

/* Collar segment lengths of n collars: banks closed, banks open, every collar SIB open */
#define AMB_NET_COLLAR_LEN_BANKS(n)   AMB_NET_BANKS(n)
#define AMB_NET_COLLAR_LEN_SIBS(n)    (AMB_NET_BANKS(n) + (unsigned)(n))
#define AMB_NET_COLLAR_LEN_RESULTS(n) \
  (AMB_NET_BANKS(n) + (unsigned)(n) * (1u + AMB_NET_RESULT_W))

/* Scan bits with every collar result open; b bank, c collar, k result bit */
#define AMB_NET_FULL_BANK_LEN      (1u + AMB_NET_BANK_SIZE * (1u + AMB_NET_RESULT_W))
#define AMB_NET_BANK_SIB_POS(b)    (1u + AMB_NET_FULL_BANK_LEN * (unsigned)(b))
#define AMB_NET_COLLAR_SIB_POS(c) \
  (AMB_NET_BANK_SIB_POS((unsigned)(c) / AMB_NET_BANK_SIZE) + 1u + \
   (1u + AMB_NET_RESULT_W) * ((unsigned)(c) % AMB_NET_BANK_SIZE))
#define AMB_NET_RESULT_POS(c, k)   (AMB_NET_COLLAR_SIB_POS(c) + 1u + (unsigned)(k))

/* Status and access SIBs follow the collar segment; their TDR bits follow each SIB */
#define AMB_NET_SIB_STATUS_POS(collar_len)  (1u + (unsigned)(collar_len))
#define AMB_NET_SIB_ACCESS_POS(collar_len, status_open) \
  (AMB_NET_SIB_STATUS_POS(collar_len) + 1u + ((status_open) ? AMB_NET_STATUS_W : 0u))

#endif
