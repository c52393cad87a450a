#ifndef FB_HOME_SLICE_REGS_H
#define FB_HOME_SLICE_REGS_H

/* Register offsets */
#define FB_REG_ID                 0x000u
#define FB_REG_BUILD              0x004u
#define FB_REG_CFG_WAY_ENABLE     0x010u
#define FB_REG_CFG_AGENT_ONLINE0  0x014u
#define FB_REG_CFG_AGENT_ONLINE1  0x018u
#define FB_REG_CFG_CONTROL        0x01Cu
#define FB_REG_CFG_RESERVE        0x020u
#define FB_REG_CFG_STASH_ENABLE0  0x024u
#define FB_REG_CFG_STASH_ENABLE1  0x028u
#define FB_REG_COMMIT             0x030u
#define FB_REG_STATUS             0x034u
#define FB_REG_ACT_WAY_ENABLE     0x040u
#define FB_REG_ACT_AGENT_ONLINE0  0x044u
#define FB_REG_ACT_AGENT_ONLINE1  0x048u
#define FB_REG_ACT_CONTROL        0x04Cu
#define FB_REG_ACT_RESERVE        0x050u
#define FB_REG_WAY_STATE          0x054u
#define FB_REG_WAY_DRAINED        0x058u
#define FB_REG_INIT               0x05Cu
#define FB_REG_ACT_STASH_ENABLE0  0x060u
#define FB_REG_ACT_STASH_ENABLE1  0x064u
#define FB_REG_ERR_STATUS         0x080u
#define FB_REG_ERR_LINE0          0x084u
#define FB_REG_ERR_LINE1          0x088u
#define FB_REG_ERR_LOCATION       0x08Cu
#define FB_REG_ECC_CORRECTED      0x090u
#define FB_REG_IRQ_STATUS         0x0A0u
#define FB_REG_IRQ_ENABLE         0x0A4u
#define FB_REG_CFG_LINK           0x0C0u
#define FB_REG_ACT_LINK           0x0C4u
#define FB_REG_LINK_STATUS        0x0C8u
#define FB_REG_PERF(n)            (0x100u + 4u * (unsigned)(n))
#define FB_REG_CFG_MAP_BASE(n)    (0x200u + 8u * (unsigned)(n))
#define FB_REG_CFG_MAP_SIZE(n)    (0x204u + 8u * (unsigned)(n))

#define FB_ID_VALUE               0x46420004u

/* BUILD */
#define FB_BUILD_AGENTS_SHIFT     0u
#define FB_BUILD_AGENTS_MASK      0x000000FFu
#define FB_BUILD_WAYS_SHIFT       8u
#define FB_BUILD_WAYS_MASK        0x0000FF00u
#define FB_BUILD_TRK_SHIFT        16u
#define FB_BUILD_TRK_MASK         0x00FF0000u
#define FB_BUILD_SMALL_SHIFT      24u
#define FB_BUILD_SMALL_MASK       0x01000000u

/* CFG_CONTROL and ACT_CONTROL */
#define FB_CONTROL_SPEC_EN_SHIFT      0u
#define FB_CONTROL_SPEC_EN_MASK       0x00000001u
#define FB_CONTROL_MIG_EN_SHIFT       1u
#define FB_CONTROL_MIG_EN_MASK        0x00000002u
#define FB_CONTROL_MIG_THRESH_SHIFT   4u
#define FB_CONTROL_MIG_THRESH_MASK    0x00000030u
#define FB_CONTROL_SWEEP_SHARE_SHIFT  8u
#define FB_CONTROL_SWEEP_SHARE_MASK   0x00000F00u
#define FB_CONTROL_RESET              0x00000321u

/* CFG_RESERVE and ACT_RESERVE, class c in bits [8c+6:8c] */
#define FB_RESERVE_SHIFT(c)       (8u * (unsigned)(c))
#define FB_RESERVE_MASK(c)        (0x7Fu << FB_RESERVE_SHIFT(c))

/* CFG_LINK and ACT_LINK. The Small build has 4-bit ids. */
#define FB_LINK_ENABLE_SHIFT      0u
#define FB_LINK_ENABLE_MASK       0x00000001u
#define FB_LINK_AGENT_ID_SHIFT    8u
#define FB_LINK_AGENT_ID_MASK     0x00003F00u
#define FB_LINK_GATEWAY_ID_SHIFT  16u
#define FB_LINK_GATEWAY_ID_MASK   0x003F0000u
#define FB_LINK_GW_RESERVE_SHIFT  24u
#define FB_LINK_GW_RESERVE_MASK   0x1F000000u
#define FB_LINK_RESET             0x04000000u
#define FB_LINK_GW_RESERVE_MIN    2u
#define FB_LINK_GW_RESERVE_MAX    16u
#define FB_LINK_SNOOP_ENTRIES     4u

/* LINK_STATUS */
#define FB_LINK_STATUS_LOCKED_SHIFT        0u
#define FB_LINK_STATUS_LOCKED_MASK         0x00000001u
#define FB_LINK_STATUS_READY_SHIFT         1u
#define FB_LINK_STATUS_READY_MASK          0x00000002u
#define FB_LINK_STATUS_REMOTE_READY_SHIFT  2u
#define FB_LINK_STATUS_REMOTE_READY_MASK   0x00000004u

/* CFG_MAP_BASEn and CFG_MAP_SIZEn, in 1 MiB units of address bits [47:20] */
#define FB_MAP_RANGES             8u
#define FB_MAP_UNIT_SHIFT         20u
#define FB_MAP_BASE_MASK          0x0FFFFFFFu
#define FB_MAP_SIZE_MASK          0x0FFFFFFFu
#define FB_MAP_ENABLE_SHIFT       31u
#define FB_MAP_ENABLE_MASK        0x80000000u

/* COMMIT */
#define FB_COMMIT_GO              0x00000001u

/* STATUS */
#define FB_STATUS_IDLE_SHIFT          0u
#define FB_STATUS_IDLE_MASK           0x00000001u
#define FB_STATUS_BUSY_SHIFT          1u
#define FB_STATUS_BUSY_MASK           0x00000002u
#define FB_STATUS_DONE_SHIFT          2u
#define FB_STATUS_DONE_MASK           0x00000004u
#define FB_STATUS_REJECTED_SHIFT      3u
#define FB_STATUS_REJECTED_MASK       0x00000008u
#define FB_STATUS_WAY_PEND_SHIFT      4u
#define FB_STATUS_WAY_PEND_MASK       0x00000010u
#define FB_STATUS_AGENT_PEND_SHIFT    5u
#define FB_STATUS_AGENT_PEND_MASK     0x00000020u
#define FB_STATUS_MIG_PEND_SHIFT      6u
#define FB_STATUS_MIG_PEND_MASK       0x00000040u
#define FB_STATUS_RESERVE_PEND_SHIFT  7u
#define FB_STATUS_RESERVE_PEND_MASK   0x00000080u
#define FB_STATUS_REJ_BUSY_SHIFT      8u
#define FB_STATUS_REJ_BUSY_MASK       0x00000100u
#define FB_STATUS_REJ_NO_WAY_SHIFT    9u
#define FB_STATUS_REJ_NO_WAY_MASK     0x00000200u
#define FB_STATUS_REJ_RESERVE_SHIFT   10u
#define FB_STATUS_REJ_RESERVE_MASK    0x00000400u
#define FB_STATUS_REJ_THRESH_SHIFT    11u
#define FB_STATUS_REJ_THRESH_MASK     0x00000800u
#define FB_STATUS_OFFLINE_TAG_LOST_SHIFT 12u
#define FB_STATUS_OFFLINE_TAG_LOST_MASK  0x00001000u
#define FB_STATUS_REJ_TAG_LOST_SHIFT  13u
#define FB_STATUS_REJ_TAG_LOST_MASK   0x00002000u
#define FB_STATUS_REJ_LINK_SHIFT      14u
#define FB_STATUS_REJ_LINK_MASK       0x00004000u

/* WAY_STATE */
#define FB_WAY_STATE_LIVE_SHIFT   0u
#define FB_WAY_STATE_LIVE_MASK    0x0000FFFFu
#define FB_WAY_STATE_ALLOC_SHIFT  16u
#define FB_WAY_STATE_ALLOC_MASK   0xFFFF0000u

/* INIT */
#define FB_INIT_DONE_MASK         0x00000001u

/* ERR_STATUS */
#define FB_ERR_VALID_SHIFT        0u
#define FB_ERR_VALID_MASK         0x00000001u
#define FB_ERR_FATAL_SHIFT        1u
#define FB_ERR_FATAL_MASK         0x00000002u
#define FB_ERR_CODE_SHIFT         4u
#define FB_ERR_CODE_MASK          0x000000F0u
#define FB_ERR_AGENT_SHIFT        8u
#define FB_ERR_AGENT_MASK         0x0000FF00u
#define FB_ERR_OVERFLOW_SHIFT     16u
#define FB_ERR_OVERFLOW_MASK      0xFFFF0000u

/* ERR_LINE1 */
#define FB_ERR_LINE_HI_MASK       0x000003FFu

/* ERR_LOCATION */
#define FB_ERR_SET_SHIFT          0u
#define FB_ERR_SET_MASK           0x000007FFu
#define FB_ERR_WAY_SHIFT          16u
#define FB_ERR_WAY_MASK           0x000F0000u

/* Error codes */
#define FB_ERR_REQ_OFFLINE        1u
#define FB_ERR_REQ_MALFORMED      2u
#define FB_ERR_CREDIT_OVERRUN     3u
#define FB_ERR_UNEXPECTED_MSG     4u
#define FB_ERR_ECC_CORRECTED      5u
#define FB_ERR_ECC_BODY_UNCORR    6u
#define FB_ERR_ECC_TAG_UNCORR     7u
#define FB_ERR_AXI_READ           8u
#define FB_ERR_AXI_WRITE          9u
#define FB_ERR_OFFLINE_TAG_LOST   10u
#define FB_ERR_LINK_DISABLED      11u
#define FB_ERR_LINK_MAP           12u
#define FB_ERR_LINK_UNEXPECTED    13u
#define FB_ERR_LINK_ERR_RESP      14u

/* Error sources, in the order in which the log takes events of one cycle */
#define FB_ERR_SRC_INGRESS        0u
#define FB_ERR_SRC_TRACKER        1u
#define FB_ERR_SRC_SNOOP          2u
#define FB_ERR_SRC_SF_PIPE0       3u
#define FB_ERR_SRC_SF_PIPE1       4u
#define FB_ERR_SRC_MEM_IF         5u
#define FB_ERR_SRC_DATABUF        6u
#define FB_ERR_SRC_CFG            7u
#define FB_ERR_SRC_LINK           8u

/* IRQ_STATUS and IRQ_ENABLE */
#define FB_IRQ_ERROR_MASK             0x00000001u
#define FB_IRQ_COMMIT_DONE_MASK       0x00000002u
#define FB_IRQ_COMMIT_REJECTED_MASK   0x00000004u

/* Performance counter numbers */
#define FB_PERF_REQ_ACCEPTED      0u
#define FB_PERF_RETRY             1u
#define FB_PERF_SF_HIT            2u
#define FB_PERF_SF_MISS           3u
#define FB_PERF_SNP_SENT          4u
#define FB_PERF_FWD_SNP           5u
#define FB_PERF_SPEC_READ         6u
#define FB_PERF_SPEC_CANCEL       7u
#define FB_PERF_AXI_READ          8u
#define FB_PERF_AXI_WRITE         9u
#define FB_PERF_BACKINV           10u
#define FB_PERF_MIG_GRANT         11u
#define FB_PERF_MIG_DECAY         12u
#define FB_PERF_REPLAY            13u
#define FB_PERF_ATOMIC            14u
#define FB_PERF_ECC_CORRECTED     15u
#define FB_PERF_DRAIN_MOVED       16u
#define FB_PERF_DRAIN_BACKINV     17u
#define FB_PERF_STASH_OFFER       18u
#define FB_PERF_STASH_ACCEPT      19u
#define FB_PERF_STASH_DECLINE     20u
#define FB_PERF_STASH_DROP        21u
#define FB_PERF_LINK_READ         22u
#define FB_PERF_LINK_UPGRADE      23u
#define FB_PERF_LINK_WRITEBACK    24u
#define FB_PERF_LINK_EVICT_CLEAN  25u
#define FB_PERF_LINK_FORWARD      26u
#define FB_PERF_LINK_RETRY        27u
#define FB_PERF_LINK_SNOOP        28u
#define FB_PERF_LINK_READ_CYCLES  29u
#define FB_PERF_STASH_DROP_REMOTE 30u
#define FB_PERF_COUNT             31u

#endif
