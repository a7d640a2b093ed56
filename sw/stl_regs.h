/* ============================================================================
 * stl_regs.h : Stilton-LB registers, commands and error codes
 * ============================================================================
 */
#ifndef STL_REGS_H
#define STL_REGS_H

/* ----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ----------------------------------------------------------------------------
 */
#define STL_REG_ID              0x000u
#define STL_REG_BUILD           0x004u
#define STL_REG_STATUS          0x008u
#define STL_REG_CMD_LO          0x00Cu
#define STL_REG_CMD_HI          0x010u
#define STL_REG_ERR_INFO        0x014u
#define STL_REG_ERR_COUNT       0x018u
#define STL_REG_ERR_CLEAR       0x01Cu
#define STL_REG_DONE_COUNT      0x020u
#define STL_REG_ERR_CMD_LO      0x024u
#define STL_REG_ERR_CMD_HI      0x028u
#define STL_REG_TICK_PERIOD     0x040u
#define STL_REG_IDLE_TMO        0x044u
#define STL_REG_CLOSE_TMO       0x048u
#define STL_REG_SCAN_INTVL      0x04Cu
#define STL_REG_TEL_SCALE       0x050u
#define STL_REG_PEND_SHIFT      0x054u
#define STL_REG_TPEND_SHIFT     0x058u
#define STL_REG_STALE_RATE      0x05Cu
#define STL_REG_EVENT_MASK      0x060u
#define STL_REG_ECC_INJECT      0x064u
#define STL_REG_FLOWLET_TICK_PERIOD 0x068u
#define STL_REG_SCAN_FORCE      0x06Cu
#define STL_REG_RAMP_PERIOD     0x070u
#define STL_REG_CONN_SELECT     0x074u
#define STL_REG_CONN_COUNT      0x078u
#define STL_REG_CONN_LIMIT      0x07Cu
#define STL_REG_GCNT_BASE       0x080u
#define STL_REG_GCNT(index)     (STL_REG_GCNT_BASE + 4u * (unsigned)(index))
#define STL_REG_CNT_SELECT      0x0C0u
#define STL_REG_CNT_DATA        0x0C4u
#define STL_REG_SNAP_COUNT      0x0C8u
#define STL_REG_SCAN_PASSES     0x0CCu
#define STL_REG_TICK            0x0D0u
#define STL_REG_FTICK           0x0D4u
#define STL_REG_CONN_STATE      0x0D8u
#define STL_REG_RAMP_TIME       0x0DCu
#define STL_REG_TEL_KIND        0x0E0u
#define STL_REG_SYNC_ROLE       0x100u
#define STL_REG_SYNC_CTRL       0x104u
#define STL_REG_SYNC_HB         0x108u
#define STL_REG_SYNC_STATUS_PERIOD 0x10Cu
#define STL_REG_SYNC_TIMEOUT    0x110u
#define STL_REG_WALK_INTVL      0x114u
#define STL_REG_SYNC_STATUS     0x118u
#define STL_REG_SYNC_SEQ        0x11Cu
#define STL_REG_SYNC_PEER       0x120u
#define STL_REG_SYNC_SENT       0x140u
#define STL_REG_SYNC_DROPPED    0x144u
#define STL_REG_SYNC_APPLIED    0x148u
#define STL_REG_SYNC_BAD_CRC    0x14Cu
#define STL_REG_SYNC_BAD_KIND   0x150u
#define STL_REG_SYNC_BAD_RANGE  0x154u
#define STL_REG_SYNC_UNEXPECTED 0x158u
#define STL_REG_SYNC_GAPS       0x15Cu
#define STL_REG_SYNC_WALKS      0x160u
#define STL_REG_SYNC_ADDED      0x164u
#define STL_REG_SYNC_REMOVED    0x168u
#define STL_REG_SYNC_TIMEOUTS   0x16Cu
#define STL_REG_SYNC_STALLS     0x170u
#define STL_REG_SCNT(index)     (STL_REG_SYNC_SENT + 4u * (unsigned)(index))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define STL_ID_VALUE            0x53544C42u
#define STL_RST_TICK_PERIOD     0x00010000u
#define STL_RST_IDLE_TMO        0x40u
#define STL_RST_CLOSE_TMO       0x02u
#define STL_RST_SCAN_INTVL      0x0010u
#define STL_RST_TEL_SCALE       0x0u
#define STL_RST_PEND_SHIFT      0x8u
#define STL_RST_TPEND_SHIFT     0x2u
#define STL_RST_STALE_RATE      0x0010u
#define STL_RST_EVENT_MASK      0xFEu
#define STL_RST_FLOWLET_TICK_PERIOD 0x0u
#define STL_RST_SCAN_FORCE      0x0u
#define STL_RST_RAMP_PERIOD     0x00010000u
#define STL_RST_SYNC_ROLE       0x0u
#define STL_RST_SYNC_HB         0x0100u
#define STL_RST_SYNC_STATUS_PERIOD 0x0400u
#define STL_RST_SYNC_TIMEOUT    0x1000u
#define STL_RST_WALK_INTVL      0x0009u

/* ----------------------------------------------------------------------------
 * Register fields
 * ----------------------------------------------------------------------------
 */
#define STL_BUILD_HAS_TREE_SHIFT        0
#define STL_BUILD_HAS_TREE_MASK         0x00000001u
#define STL_BUILD_HAS_WEIGHT_SHIFT      1
#define STL_BUILD_HAS_WEIGHT_MASK       0x00000002u
#define STL_BUILD_HAS_ECC_SHIFT         2
#define STL_BUILD_HAS_ECC_MASK          0x00000004u
#define STL_BUILD_HAS_FTAB_SHIFT        3
#define STL_BUILD_HAS_FTAB_MASK         0x00000008u
#define STL_BUILD_SLOT_W_SHIFT          8
#define STL_BUILD_SLOT_W_MASK           0x00000F00u
#define STL_BUILD_BKT_W_SHIFT           16
#define STL_BUILD_BKT_W_MASK            0x000F0000u
#define STL_BUILD_POOL_W_SHIFT          24
#define STL_BUILD_POOL_W_MASK           0x0F000000u

#define STL_STATUS_INIT_DONE_SHIFT      0
#define STL_STATUS_INIT_DONE_MASK       0x00000001u
#define STL_STATUS_BUSY_SHIFT           1
#define STL_STATUS_BUSY_MASK            0x00000002u
#define STL_STATUS_QUEUE_FULL_SHIFT     2
#define STL_STATUS_QUEUE_FULL_MASK      0x00000004u
#define STL_STATUS_QUEUE_LEVEL_SHIFT    8
#define STL_STATUS_QUEUE_LEVEL_MASK     0x00001F00u

#define STL_ERR_INFO_CODE_SHIFT         0
#define STL_ERR_INFO_CODE_MASK          0x000000FFu
#define STL_ERR_INFO_OPCODE_SHIFT       8
#define STL_ERR_INFO_OPCODE_MASK        0x00000F00u
#define STL_ERR_INFO_VALID_SHIFT        31
#define STL_ERR_INFO_VALID_MASK         0x80000000u

#define STL_ECC_INJECT_ARM_SHIFT        0
#define STL_ECC_INJECT_ARM_MASK         0x00000001u
#define STL_ECC_INJECT_BIT_A_SHIFT      8
#define STL_ECC_INJECT_BIT_A_MASK       0x00007F00u
#define STL_ECC_INJECT_BIT_B_SHIFT      16
#define STL_ECC_INJECT_BIT_B_MASK       0x007F0000u
#define STL_ECC_INJECT_DOUBLE_SHIFT     24
#define STL_ECC_INJECT_DOUBLE_MASK      0x01000000u

#define STL_CNT_SELECT_INDEX_SHIFT      0
#define STL_CNT_SELECT_INDEX_MASK       0x00000FFFu
#define STL_CNT_SELECT_GROUP_SHIFT      12
#define STL_CNT_SELECT_GROUP_MASK       0x0000F000u

#define STL_CONN_LIMIT_LIMIT0_SHIFT     0
#define STL_CONN_LIMIT_LIMIT0_MASK      0x0000FFFFu
#define STL_CONN_LIMIT_LIMIT1_SHIFT     16
#define STL_CONN_LIMIT_LIMIT1_MASK      0xFFFF0000u

#define STL_CONN_STATE_STAGE_SHIFT      0
#define STL_CONN_STATE_STAGE_MASK       0x00000007u
#define STL_CONN_STATE_RAMPING_SHIFT    3
#define STL_CONN_STATE_RAMPING_MASK     0x00000008u
#define STL_CONN_STATE_FULL0_SHIFT      4
#define STL_CONN_STATE_FULL0_MASK       0x00000010u
#define STL_CONN_STATE_FULL1_SHIFT      5
#define STL_CONN_STATE_FULL1_MASK       0x00000020u
#define STL_CONN_STATE_RAMP_SHIFT       8
#define STL_CONN_STATE_RAMP_MASK        0x00000700u
#define STL_CONN_STATE_ARMED_SHIFT      12
#define STL_CONN_STATE_ARMED_MASK       0x00001000u

#define STL_SYNC_CTRL_WALK_SHIFT        0
#define STL_SYNC_CTRL_WALK_MASK         0x00000001u

#define STL_SYNC_STATUS_ROLE_SHIFT      0
#define STL_SYNC_STATUS_ROLE_MASK       0x00000003u
#define STL_SYNC_STATUS_STATE_SHIFT     4
#define STL_SYNC_STATUS_STATE_MASK      0x00000030u
#define STL_SYNC_STATUS_GEN_SHIFT       8
#define STL_SYNC_STATUS_GEN_MASK        0x0000FF00u
#define STL_SYNC_STATUS_PROMO_STATE_SHIFT 16
#define STL_SYNC_STATUS_PROMO_STATE_MASK  0x00030000u
#define STL_SYNC_STATUS_PROMOTED_SHIFT  20
#define STL_SYNC_STATUS_PROMOTED_MASK   0x00100000u
#define STL_SYNC_STATUS_REFUSED_SHIFT   21
#define STL_SYNC_STATUS_REFUSED_MASK    0x00200000u
#define STL_SYNC_STATUS_WALKING_SHIFT   22
#define STL_SYNC_STATUS_WALKING_MASK    0x00400000u
#define STL_SYNC_STATUS_DRAINING_SHIFT  23
#define STL_SYNC_STATUS_DRAINING_MASK   0x00800000u
#define STL_SYNC_STATUS_ROLE_REFUSED_SHIFT 24
#define STL_SYNC_STATUS_ROLE_REFUSED_MASK  0x01000000u
#define STL_SYNC_STATUS_STALLED_SHIFT   25
#define STL_SYNC_STATUS_STALLED_MASK    0x02000000u

#define STL_SYNC_SEQ_SENT_SHIFT         0
#define STL_SYNC_SEQ_SENT_MASK          0x0000FFFFu
#define STL_SYNC_SEQ_ACCEPTED_SHIFT     16
#define STL_SYNC_SEQ_ACCEPTED_MASK      0xFFFF0000u

/* ----------------------------------------------------------------------------
 * Commands (CMD_HI:CMD_LO)
 * ----------------------------------------------------------------------------
 */
#define STL_CMD_OPCODE_SHIFT            60
#define STL_CMD_OPCODE_MASK             0xF000000000000000ull

#define STL_OP_POOL_SET                 1u
#define STL_OP_MEMBER_ADD               2u
#define STL_OP_MEMBER_DRAIN             3u
#define STL_OP_MEMBER_DOWN              4u
#define STL_OP_EPOCH_COMMIT             5u
#define STL_OP_SNAPSHOT                 6u
#define STL_OP_POOL_KEY                 7u

#define STL_POOL_SET_POOL_SHIFT         0
#define STL_POOL_SET_POOL_MASK          0x00000000000000FFull
#define STL_POOL_SET_BASE_SHIFT         8
#define STL_POOL_SET_BASE_MASK          0x00000000000FFF00ull
#define STL_POOL_SET_SIZE_LOG_SHIFT     20
#define STL_POOL_SET_SIZE_LOG_MASK      0x0000000000F00000ull
#define STL_POOL_SET_POLICY_SHIFT       24
#define STL_POOL_SET_POLICY_MASK        0x0000000001000000ull
#define STL_POOL_SET_D_SHIFT            25
#define STL_POOL_SET_D_MASK             0x0000000006000000ull
#define STL_POOL_SET_WEIGHTED_SHIFT     27
#define STL_POOL_SET_WEIGHTED_MASK      0x0000000008000000ull
#define STL_POOL_SET_ALPHA_SHIFT        28
#define STL_POOL_SET_ALPHA_MASK         0x00000000F0000000ull
#define STL_POOL_SET_HYST_SHIFT         32
#define STL_POOL_SET_HYST_MASK          0x0000000F00000000ull
#define STL_POOL_SET_STALE_SHIFT        36
#define STL_POOL_SET_STALE_MASK         0x000FFFF000000000ull
#define STL_POOL_SET_GAP_SHIFT          52
#define STL_POOL_SET_GAP_MASK           0x0FF0000000000000ull

#define STL_MEMBER_ADD_SLOT_SHIFT       0
#define STL_MEMBER_ADD_SLOT_MASK        0x0000000000000FFFull
#define STL_MEMBER_ADD_POOL_SHIFT       12
#define STL_MEMBER_ADD_POOL_MASK        0x00000000000FF000ull
#define STL_MEMBER_ADD_WEIGHT_SHIFT     20
#define STL_MEMBER_ADD_WEIGHT_MASK      0x000000000FF00000ull
#define STL_MEMBER_ADD_SOURCE_SHIFT     28
#define STL_MEMBER_ADD_SOURCE_MASK      0x000000FFF0000000ull
#define STL_MEMBER_ADD_SOURCE_VALID_SHIFT 40
#define STL_MEMBER_ADD_SOURCE_VALID_MASK  0x0000010000000000ull
#define STL_MEMBER_ADD_LIMIT_SHIFT      41
#define STL_MEMBER_ADD_LIMIT_MASK       0x01FFFE0000000000ull
#define STL_MEMBER_ADD_RAMP_SHIFT       57
#define STL_MEMBER_ADD_RAMP_MASK        0x0E00000000000000ull

#define STL_MEMBER_DRAIN_SLOT_SHIFT     0
#define STL_MEMBER_DRAIN_SLOT_MASK      0x0000000000000FFFull
#define STL_MEMBER_DOWN_SLOT_SHIFT      0
#define STL_MEMBER_DOWN_SLOT_MASK       0x0000000000000FFFull
#define STL_EPOCH_COMMIT_POOL_SHIFT     0
#define STL_EPOCH_COMMIT_POOL_MASK      0x00000000000000FFull

#define STL_POOL_KEY_POOL_SHIFT         0
#define STL_POOL_KEY_POOL_MASK          0x00000000000000FFull
#define STL_POOL_KEY_DEPTH_SHIFT        8
#define STL_POOL_KEY_DEPTH_MASK         0x0000000000000100ull
#define STL_POOL_KEY_ECN_SHIFT          9
#define STL_POOL_KEY_ECN_MASK           0x0000000000000200ull
#define STL_POOL_KEY_GAIN_SHIFT         12
#define STL_POOL_KEY_GAIN_MASK          0x000000000000F000ull
#define STL_POOL_KEY_ECN_ALPHA_SHIFT    16
#define STL_POOL_KEY_ECN_ALPHA_MASK     0x00000000000F0000ull
#define STL_POOL_KEY_ECN_HYST_SHIFT     20
#define STL_POOL_KEY_ECN_HYST_MASK      0x0000000000F00000ull

#define STL_POLICY_P2C                  0u
#define STL_POLICY_LEAST_LOADED         1u
#define STL_D_2                         0u
#define STL_D_4                         1u
#define STL_D_8                         2u

/* ----------------------------------------------------------------------------
 * Error codes (ERR_INFO.CODE)
 * ----------------------------------------------------------------------------
 */
#define STL_ERR_OPCODE                  1u
#define STL_ERR_POOL                    2u
#define STL_ERR_ALIGN                   3u
#define STL_ERR_OVERLAP                 4u
#define STL_ERR_UNSUPPORTED             5u
#define STL_ERR_SLOT_RANGE              6u
#define STL_ERR_WEIGHT                  7u
#define STL_ERR_SOURCE_FULL             8u
#define STL_ERR_NOT_MEMBER              9u
#define STL_ERR_RETIRING                10u
#define STL_ERR_EXISTS                  11u
#define STL_ERR_RAMP                    12u
#define STL_ERR_KEY                     13u

/* ----------------------------------------------------------------------------
 * Telemetry record (s_tel_tdata)
 * ----------------------------------------------------------------------------
 */
#define STL_TEL_SOURCE_SHIFT            0
#define STL_TEL_SOURCE_MASK             0x0000000000000FFFull
#define STL_TEL_KIND_SHIFT              12
#define STL_TEL_KIND_MASK               0x0000000000003000ull
#define STL_TEL_SEQ_SHIFT               16
#define STL_TEL_SEQ_MASK                0x00000000FFFF0000ull
#define STL_TEL_DEPTH_SHIFT             32
#define STL_TEL_DEPTH_MASK              0xFFFFFFFF00000000ull
#define STL_TEL_RATE_SHIFT              32
#define STL_TEL_RATE_MASK               0x0000FFFF00000000ull

#define STL_TEL_KIND_DEPTH              0u
#define STL_TEL_KIND_ECN                1u

/* ----------------------------------------------------------------------------
 * Decision status (decision bits 15:13)
 * ----------------------------------------------------------------------------
 */
#define STL_STS_HIT                     0u
#define STL_STS_P2C                     1u
#define STL_STS_ROOT                    2u
#define STL_STS_FALLBACK                3u
#define STL_STS_EMPTY                   4u
#define STL_STS_NOPOOL                  5u
#define STL_STS_LIMIT                   6u

/* ----------------------------------------------------------------------------
 * Event types (event bits 3:0, EVENT_MASK bit per type)
 * ----------------------------------------------------------------------------
 */
#define STL_EVT_EVICTED                 1u
#define STL_EVT_REHOMED                 2u
#define STL_EVT_ECC_CORR                3u
#define STL_EVT_ECC_LOST                4u
#define STL_EVT_POOL_EMPTY              5u
#define STL_EVT_POOL_FULL               6u
#define STL_EVT_SYNC                    7u

/* ----------------------------------------------------------------------------
 * Global counters (GCNT index)
 * ----------------------------------------------------------------------------
 */
#define STL_GCNT_INSERTED               0u
#define STL_GCNT_LIVE                   1u
#define STL_GCNT_AGED                   2u
#define STL_GCNT_CLOSED                 3u
#define STL_GCNT_RESET                  4u
#define STL_GCNT_EVICTED                5u
#define STL_GCNT_ECC_LOST               6u
#define STL_GCNT_ECC_CORR               7u
#define STL_GCNT_PURGED                 8u
#define STL_GCNT_TEL_ACCEPT             9u
#define STL_GCNT_TEL_OLD                10u
#define STL_GCNT_TEL_UNMAPPED           11u
#define STL_GCNT_EVENT_DROP             12u
#define STL_GCNT_LOOKUPS                13u
#define STL_GCNT_DECISIONS              14u
#define STL_GCNT_SCAN_OPS               15u

/* ----------------------------------------------------------------------------
 * Snapshot counter groups (CNT_SELECT.GROUP)
 * ----------------------------------------------------------------------------
 */
#define STL_CNT_SLOT_DEC                0u
#define STL_CNT_SLOT_NEW                1u
#define STL_CNT_POOL_LOOKUP             2u
#define STL_CNT_POOL_HIT                3u
#define STL_CNT_POOL_NEW                4u
#define STL_CNT_POOL_REHOME             5u
#define STL_CNT_POOL_FALLBK             6u
#define STL_CNT_POOL_EMPTY              7u
#define STL_CNT_POOL_FLOWLT             8u
#define STL_CNT_POOL_LIMIT              9u

/* ----------------------------------------------------------------------------
 * Sync roles (SYNC_ROLE) and protocol states (SYNC_STATUS.STATE, record state)
 * ----------------------------------------------------------------------------
 */
#define STL_ROLE_ALONE                  0u
#define STL_ROLE_ACTIVE                 1u
#define STL_ROLE_STANDBY                2u

#define STL_SS_OUT                      0u
#define STL_SS_WALK                     1u
#define STL_SS_WAIT                     2u
#define STL_SS_IN_SYNC                  3u

/* ----------------------------------------------------------------------------
 * Sync counters (index i at STL_REG_SCNT(i))
 * ----------------------------------------------------------------------------
 */
#define STL_SCNT_SENT                   0u
#define STL_SCNT_DROPPED                1u
#define STL_SCNT_APPLIED                2u
#define STL_SCNT_BAD_CRC                3u
#define STL_SCNT_BAD_KIND               4u
#define STL_SCNT_BAD_RANGE              5u
#define STL_SCNT_UNEXPECTED             6u
#define STL_SCNT_GAPS                   7u
#define STL_SCNT_WALKS                  8u
#define STL_SCNT_ADDED                  9u
#define STL_SCNT_REMOVED                10u
#define STL_SCNT_TIMEOUTS               11u
#define STL_SCNT_STALLS                 12u
#define STL_SCNT_COUNT                  13u

/* ----------------------------------------------------------------------------
 * Sync record (m_sync_tdata, s_sync_tdata), 64-bit words 0 to 2
 * ----------------------------------------------------------------------------
 */
#define STL_SR_WORDS                    3u

#define STL_SR_KIND_SHIFT               0
#define STL_SR_KIND_MASK                0x000000000000000Full
#define STL_SR_STATE_SHIFT              4
#define STL_SR_STATE_MASK               0x0000000000000030ull
#define STL_SR_SEQ_SHIFT                8
#define STL_SR_SEQ_MASK                 0x0000000000FFFF00ull
#define STL_SR_GEN_SHIFT                24
#define STL_SR_GEN_MASK                 0x00000000FF000000ull
#define STL_SR_LOC_STASH_SHIFT          32
#define STL_SR_LOC_STASH_MASK           0x0000000100000000ull
#define STL_SR_LOC_SUB_SHIFT            33
#define STL_SR_LOC_SUB_MASK             0x0000000200000000ull
#define STL_SR_LOC_WAY_SHIFT            34
#define STL_SR_LOC_WAY_MASK             0x0000000C00000000ull
#define STL_SR_LOC_INDEX_SHIFT          36
#define STL_SR_LOC_INDEX_MASK           0x0001FFF000000000ull
#define STL_SR_VALID_SHIFT              49
#define STL_SR_VALID_MASK               0x0002000000000000ull
#define STL_SR_CLOSING_SHIFT            50
#define STL_SR_CLOSING_MASK             0x0004000000000000ull
#define STL_SR_MEMBER_SHIFT             51
#define STL_SR_MEMBER_MASK              0x7FF8000000000000ull
#define STL_SR_GEOM_SHIFT               32
#define STL_SR_GEOM_MASK                0xFFFFFFFF00000000ull

/* The fingerprint fills word 1, and the CRC sits at the top of word 2 */
#define STL_SR_FP_WORD                  1u
#define STL_SR_CRC_WORD                 2u
#define STL_SR_CRC_SHIFT                48
#define STL_SR_CRC_MASK                 0xFFFF000000000000ull

#define STL_SRK_DATA                    1u
#define STL_SRK_WALK_START              2u
#define STL_SRK_WALK_END                3u
#define STL_SRK_HEARTBEAT               4u
#define STL_SRK_STATUS                  5u

/* CRC-16 over bits 175:0, most significant bit first */
#define STL_SR_CRC_POLY                 0x1021u
#define STL_SR_CRC_INIT                 0xFFFFu
#define STL_SR_CRC_BITS                 176u

/* Geometry word: BUILD with the protocol version in bits 31:28 */
#define STL_SR_VERSION                  1u
#define STL_SR_VERSION_SHIFT            28

/* ----------------------------------------------------------------------------
 * SYNC event (type STL_EVT_SYNC), fields of event bits 63:0
 * ----------------------------------------------------------------------------
 */
#define STL_EV_SYNC_CAUSE_SHIFT         16
#define STL_EV_SYNC_CAUSE_MASK          0x00000000000F0000ull
#define STL_EV_SYNC_ROLE_SHIFT          20
#define STL_EV_SYNC_ROLE_MASK           0x0000000000300000ull
#define STL_EV_SYNC_STATE_SHIFT         22
#define STL_EV_SYNC_STATE_MASK          0x0000000000C00000ull
#define STL_EV_SYNC_GEN_SHIFT           24
#define STL_EV_SYNC_GEN_MASK            0x00000000FF000000ull
#define STL_EV_SYNC_SEQ_SHIFT           32
#define STL_EV_SYNC_SEQ_MASK            0x0000FFFF00000000ull
#define STL_EV_SYNC_KIND_SHIFT          48
#define STL_EV_SYNC_KIND_MASK           0x000F000000000000ull

#define STL_SEC_WALK                    1u
#define STL_SEC_BAD_CRC                 2u
#define STL_SEC_BAD_KIND                3u
#define STL_SEC_BAD_RANGE               4u
#define STL_SEC_UNEXPECTED              5u
#define STL_SEC_GAP                     6u
#define STL_SEC_REFUSED                 7u
#define STL_SEC_DROP                    8u
#define STL_SEC_TIMEOUT                 9u
#define STL_SEC_PEER_STATE              10u
#define STL_SEC_ECC_LOST                11u
#define STL_SEC_ROLE                    12u
#define STL_SEC_STATUS                  13u
#define STL_SEC_STALL                   14u

#endif
