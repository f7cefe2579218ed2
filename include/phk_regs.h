#ifndef PHK_REGS_H
#define PHK_REGS_H

#include <stdint.h>

/* register offsets */
#define PHK_REG_ID              0x0000u
#define PHK_REG_CTRL            0x0004u
#define PHK_REG_PORT_ENABLE_LO  0x0008u
#define PHK_REG_PORT_ENABLE_HI  0x000Cu
#define PHK_REG_CLASS_WEIGHT    0x0010u
#define PHK_REG_C0_RATE         0x0014u
#define PHK_REG_C0_BURST        0x0018u
#define PHK_REG_STALL_LIMIT     0x001Cu
#define PHK_REG_GAP_LIMIT       0x0020u
#define PHK_REG_IRQ_STATUS      0x0024u
#define PHK_REG_IRQ_MASK        0x0028u
#define PHK_REG_ERR_LOG0        0x002Cu
#define PHK_REG_ERR_LOG1        0x0030u
#define PHK_REG_FLOW_RESET      0x0034u
#define PHK_REG_FLOW_FENCE      0x0038u
#define PHK_REG_VERSION         0x003Cu
#define PHK_REG_FAIR            0x0040u
#define PHK_REG_COUNTER_BASE    0x1000u
#define PHK_REG_DRAINED_BASE    0x2000u

/* counters */
#define PHK_COUNTER_NODE_STRIDE 64u
#define PHK_COUNTER_STRIDE      4u
#define PHK_COUNTER_ADDR(node, index) \
    (PHK_REG_COUNTER_BASE + PHK_COUNTER_NODE_STRIDE * (uint32_t)(node) + \
     PHK_COUNTER_STRIDE * (uint32_t)(index))

/* DRAINED, bit d of word d / 32 is set when the node has no packet to d unacknowledged */
#define PHK_DRAINED_NODE_STRIDE 8u
#define PHK_DRAINED_ADDR(node, dest) \
    (PHK_REG_DRAINED_BASE + PHK_DRAINED_NODE_STRIDE * (uint32_t)(node) + \
     4u * ((uint32_t)(dest) / 32u))
#define PHK_DRAINED_BIT(dest)   (1u << ((uint32_t)(dest) % 32u))

/* ID */
#define PHK_ID_MAGIC            0x504Bu
#define PHK_ID_MESH_X_SHIFT     0u
#define PHK_ID_MESH_X_MASK      0x000000FFu
#define PHK_ID_MESH_Y_SHIFT     8u
#define PHK_ID_MESH_Y_MASK      0x0000FF00u
#define PHK_ID_MAGIC_SHIFT      16u
#define PHK_ID_MAGIC_MASK       0xFFFF0000u

/* VERSION */
#define PHK_VERSION_MINOR_SHIFT 0u
#define PHK_VERSION_MINOR_MASK  0x0000FFFFu
#define PHK_VERSION_MAJOR_SHIFT 16u
#define PHK_VERSION_MAJOR_MASK  0xFFFF0000u

/* CTRL */
#define PHK_CTRL_XY_ONLY_SHIFT        0u
#define PHK_CTRL_XY_ONLY_MASK         0x00000001u
#define PHK_CTRL_CLEAR_COUNTERS_SHIFT 1u
#define PHK_CTRL_CLEAR_COUNTERS_MASK  0x00000002u

/* CLASS_WEIGHT, one byte per class */
#define PHK_CLASS_WEIGHT_SHIFT(cls)   (8u * (uint32_t)(cls))
#define PHK_CLASS_WEIGHT_MASK(cls)    (0xFFu << PHK_CLASS_WEIGHT_SHIFT(cls))

/* limits */
#define PHK_C0_RATE_SHIFT       0u
#define PHK_C0_RATE_MASK        0x000000FFu
#define PHK_C0_BURST_SHIFT      0u
#define PHK_C0_BURST_MASK       0x00000FFFu
#define PHK_STALL_LIMIT_SHIFT   0u
#define PHK_STALL_LIMIT_MASK    0x000FFFFFu
#define PHK_GAP_LIMIT_SHIFT     0u
#define PHK_GAP_LIMIT_MASK      0x000000FFu

/* FAIR, period in 1/16 cycle per flit and window in 16-cycle epochs, either 0 turns it off */
#define PHK_FAIR_PERIOD_SHIFT   0u
#define PHK_FAIR_PERIOD_MASK    0x00000FFFu
#define PHK_FAIR_WINDOW_SHIFT   16u
#define PHK_FAIR_WINDOW_MASK    0x007F0000u
#define PHK_FAIR_WINDOW_MAX     64u

/* IRQ_STATUS and IRQ_MASK, one bit per error kind */
#define PHK_IRQ_MASK_ALL        0x0001FFFFu
#define PHK_IRQ_BIT(kind)       (1u << (uint32_t)(kind))

/* ERR_LOG0 */
#define PHK_ERR_LOG0_VALID_SHIFT   31u
#define PHK_ERR_LOG0_VALID_MASK    0x80000000u
#define PHK_ERR_LOG0_KIND_SHIFT    24u
#define PHK_ERR_LOG0_KIND_MASK     0x1F000000u
#define PHK_ERR_LOG0_NODE_SHIFT    16u
#define PHK_ERR_LOG0_NODE_MASK     0x003F0000u
#define PHK_ERR_LOG0_DETAIL_SHIFT  0u
#define PHK_ERR_LOG0_DETAIL_MASK   0x0000FFFFu

/* ERR_LOG0 detail, ingress kinds */
#define PHK_DETAIL_DEST_SHIFT         0u
#define PHK_DETAIL_DEST_MASK          0x00FFu
#define PHK_DETAIL_TUSER_CLASS_SHIFT  8u
#define PHK_DETAIL_TUSER_CLASS_MASK   0x0700u
#define PHK_DETAIL_LENGTH_SHIFT       0u
#define PHK_DETAIL_LENGTH_MASK        0x3FFFu
#define PHK_DETAIL_BEAT_SHIFT         0u
#define PHK_DETAIL_BEAT_MASK          0x01FFu

/* ERR_LOG0 detail, egress kinds */
#define PHK_DETAIL_SOURCE_SHIFT       8u
#define PHK_DETAIL_SOURCE_MASK        0xFF00u
#define PHK_DETAIL_CLASS_SHIFT        4u
#define PHK_DETAIL_CLASS_MASK         0x00F0u

/* ERR_LOG0 detail, PROTOCOL for a message, origin and class as the egress kinds */
#define PHK_DETAIL_MSG_FLOW_SHIFT     3u
#define PHK_DETAIL_MSG_FLOW_MASK      0x0008u
#define PHK_DETAIL_MSG_PAGES_SHIFT    2u
#define PHK_DETAIL_MSG_PAGES_MASK     0x0004u
#define PHK_DETAIL_MSG_KIND_SHIFT     0u
#define PHK_DETAIL_MSG_KIND_MASK      0x0003u

/* ERR_LOG0 detail, FLOW_FENCED */
#define PHK_DETAIL_FENCE_NODE_SHIFT   8u
#define PHK_DETAIL_FENCE_NODE_MASK    0xFF00u
#define PHK_DETAIL_FENCE_START_SHIFT  3u
#define PHK_DETAIL_FENCE_START_MASK   0x0008u
#define PHK_DETAIL_FENCE_TABLE_SHIFT  0u
#define PHK_DETAIL_FENCE_TABLE_MASK   0x0007u

/* FLOW_RESET and FLOW_FENCE, every write resets or fences the flow it names */
#define PHK_FLOW_RESET_SRC_SHIFT      0u
#define PHK_FLOW_RESET_SRC_MASK       0x0000003Fu
#define PHK_FLOW_RESET_DEST_SHIFT     8u
#define PHK_FLOW_RESET_DEST_MASK      0x00003F00u
#define PHK_FLOW_RESET_CLASS_SHIFT    16u
#define PHK_FLOW_RESET_CLASS_MASK     0x00030000u
#define PHK_FLOW_RESET_VALUE(src, dest, cls) \
    (((uint32_t)(src) << PHK_FLOW_RESET_SRC_SHIFT) | \
     ((uint32_t)(dest) << PHK_FLOW_RESET_DEST_SHIFT) | \
     ((uint32_t)(cls) << PHK_FLOW_RESET_CLASS_SHIFT))

/* ERR_LOG0 detail, ECC kinds */
#define PHK_DETAIL_VC_SHIFT        0u
#define PHK_DETAIL_VC_MASK         0x0007u
#define PHK_DETAIL_PLACE_SHIFT     3u
#define PHK_DETAIL_PLACE_MASK      0x0038u

enum phk_place {
    PHK_PLACE_LOCAL = 0,
    PHK_PLACE_EAST = 1,
    PHK_PLACE_WEST = 2,
    PHK_PLACE_NORTH = 3,
    PHK_PLACE_SOUTH = 4,
    PHK_PLACE_LANDING = 5,
    PHK_PLACE_STORE = 6,
    PHK_PLACE_TABLE = 7
};

/* reset values */
#define PHK_CLASS_WEIGHT_RESET  0x04040404u
#define PHK_C0_RATE_RESET       64u
#define PHK_C0_BURST_RESET      64u
#define PHK_STALL_LIMIT_RESET   4096u
#define PHK_GAP_LIMIT_RESET     16u
#define PHK_FAIR_RESET          0x00200028u
#define PHK_VERSION_RESET       0x00010000u

enum phk_counter {
    PHK_CNT_RX_PACKETS = 0,
    PHK_CNT_RX_FLITS = 1,
    PHK_CNT_RX_DROPS = 2,
    PHK_CNT_RX_ERROR_TAILS = 3,
    PHK_CNT_TX_PACKETS = 4,
    PHK_CNT_TX_FLITS = 5,
    PHK_CNT_TX_ERROR_PACKETS = 6,
    PHK_CNT_TX_DISCARDS = 7,
    PHK_CNT_ECC_CORRECTED = 8,
    PHK_CNT_ECC_UNCORRECTED = 9,
    PHK_CNT_HDR_REPAIRS = 10,
    PHK_CNT_STALL_EVENTS = 11,
    PHK_CNT_ADMIT_WAITS = 12,
    PHK_CNT_SPACE_REQUESTS = 13,
    PHK_CNT_ORDERED_SENT = 14,
    PHK_CNT_OPEN_SENT = 15,
    PHK_NUM_COUNTERS = 16
};

enum phk_err_kind {
    PHK_ERR_ECC_SINGLE = 0,
    PHK_ERR_DEST_RANGE = 1,
    PHK_ERR_DEST_DISABLED = 2,
    PHK_ERR_CLASS_RANGE = 3,
    PHK_ERR_LEN_RANGE = 4,
    PHK_ERR_SHORT_FRAME = 5,
    PHK_ERR_LONG_FRAME = 6,
    PHK_ERR_KEEP_HOLE = 7,
    PHK_ERR_GAP = 8,
    PHK_ERR_ECC_DOUBLE = 9,
    PHK_ERR_HDR_COPY = 10,
    PHK_ERR_ERROR_DELIVERY = 11,
    PHK_ERR_EGRESS_DROP = 12,
    PHK_ERR_STALL = 13,
    PHK_ERR_PORT_DISABLED = 14,
    PHK_ERR_PROTOCOL = 15,
    PHK_ERR_FLOW_FENCED = 16,
    PHK_NUM_ERR_KINDS = 17
};

#endif
