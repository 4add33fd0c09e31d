/* Memmingen-CICQ register map */

#ifndef MCQ_REGS_H
#define MCQ_REGS_H

/* Identification */
#define MCQ_ID_VALUE 0x4D435101u

/* Global registers */
#define MCQ_REG_ID 0x000u
#define MCQ_REG_PARAM 0x004u
#define MCQ_REG_IN_ENABLE 0x010u
#define MCQ_REG_OUT_ENABLE 0x014u
#define MCQ_REG_HOL_TIMEOUT 0x018u
#define MCQ_REG_GLOBAL_COMMIT 0x01Cu
#define MCQ_REG_INT_STATUS 0x020u
#define MCQ_REG_INT_ENABLE 0x024u
#define MCQ_REG_INT_SET 0x028u
#define MCQ_REG_ROW_COMMIT 0x030u
#define MCQ_REG_COL_COMMIT 0x034u
#define MCQ_REG_ROW_PENDING 0x038u
#define MCQ_REG_COL_PENDING 0x03Cu
#define MCQ_REG_DRAIN_CTRL 0x040u
#define MCQ_REG_DRAIN_STATUS 0x044u
#define MCQ_REG_GLOBAL_PENDING 0x048u
#define MCQ_REG_COMMIT_ERROR 0x04Cu
#define MCQ_REG_ROW_EPOCH 0x054u
#define MCQ_REG_GANG 0x058u
#define MCQ_REG_GANG_STATUS 0x05Cu
#define MCQ_REG_PLANE_ID 0x060u
#define MCQ_REG_STAMP_CTRL 0x064u

/* Per-row registers */
#define MCQ_REG_ROW_BASE 0x100u
#define MCQ_REG_ROW_STRIDE 8u
#define MCQ_REG_ROW_MODE_OFFSET 0x000u
#define MCQ_REG_ROW_REGION_OFFSET 0x004u
#define MCQ_REG_ROW_MODE(row) \
  (MCQ_REG_ROW_BASE + MCQ_REG_ROW_STRIDE * (row) + MCQ_REG_ROW_MODE_OFFSET)
#define MCQ_REG_ROW_REGION(row) \
  (MCQ_REG_ROW_BASE + MCQ_REG_ROW_STRIDE * (row) + MCQ_REG_ROW_REGION_OFFSET)

/* Per-column registers */
#define MCQ_REG_COL_BASE 0x200u
#define MCQ_REG_COL_STRIDE 8u
#define MCQ_REG_COL_MODE_OFFSET 0x000u
#define MCQ_REG_COL_QUANTA_OFFSET 0x004u
#define MCQ_REG_COL_MODE(col) \
  (MCQ_REG_COL_BASE + MCQ_REG_COL_STRIDE * (col) + MCQ_REG_COL_MODE_OFFSET)
#define MCQ_REG_COL_QUANTA(col) \
  (MCQ_REG_COL_BASE + MCQ_REG_COL_STRIDE * (col) + MCQ_REG_COL_QUANTA_OFFSET)

/* Per-column marking registers */
#define MCQ_REG_COL_MARK_BASE 0x300u
#define MCQ_REG_COL_MARK_STRIDE 4u
#define MCQ_REG_COL_MARK(col) (MCQ_REG_COL_MARK_BASE + MCQ_REG_COL_MARK_STRIDE * (col))

/* APB address width in bits */
#define MCQ_APB_ADDR_W 16u

/* Error injection */
#define MCQ_REG_ECC_INJECT 0x050u

/* Switch-wide counters */
#define MCQ_REG_ECC_CORR 0x800u
#define MCQ_REG_ECC_UNCORR 0x804u
#define MCQ_REG_CREDIT_VIOL 0x808u
#define MCQ_REG_PROTO_ERRORS 0x80Cu

/* Per-port statistics, class counters at a stride of 32 bytes */
#define MCQ_REG_STAT_BASE 0x1000u
#define MCQ_REG_STAT_STRIDE 256u
#define MCQ_REG_STAT_CLASS_STRIDE 32u
#define MCQ_REG_STAT_IN_PKTS_OFFSET 0x000u
#define MCQ_REG_STAT_IN_BYTES_LO_OFFSET 0x004u
#define MCQ_REG_STAT_IN_BYTES_HI_OFFSET 0x008u
#define MCQ_REG_STAT_OUT_PKTS_OFFSET 0x00Cu
#define MCQ_REG_STAT_OUT_BYTES_LO_OFFSET 0x010u
#define MCQ_REG_STAT_OUT_BYTES_HI_OFFSET 0x014u
#define MCQ_REG_STAT_IN_PROTO_OFFSET 0x080u
#define MCQ_REG_STAT_IN_DISABLED_OFFSET 0x084u
#define MCQ_REG_STAT_IN_MARKED_OFFSET 0x088u
#define MCQ_REG_STAT_IN_CREDIT_VIOL_OFFSET 0x08Cu
#define MCQ_REG_STAT_IN_LINK_LOSS_OFFSET 0x090u
#define MCQ_REG_STAT_IN_LENGTH_OFFSET 0x094u
#define MCQ_REG_STAT_OUT_DISC_MARKED_OFFSET 0x098u
#define MCQ_REG_STAT_OUT_DISC_ERRORED_OFFSET 0x09Cu
#define MCQ_REG_STAT_OUT_DISC_TIMEOUT_OFFSET 0x0A0u
#define MCQ_REG_STAT_OUT_DISC_DISABLED_OFFSET 0x0A4u
#define MCQ_REG_STAT_OUT_DISC_DRAIN_OFFSET 0x0A8u
#define MCQ_REG_STAT_OUT_POISONED_OFFSET 0x0ACu
#define MCQ_REG_STAT_MAX_RES_OFFSET 0x0B0u
#define MCQ_REG_STAT_ECC_DATA_CORR_OFFSET 0x0B4u
#define MCQ_REG_STAT_ECC_DATA_UNCORR_OFFSET 0x0B8u
#define MCQ_REG_STAT_ECC_DESC_CORR_OFFSET 0x0BCu
#define MCQ_REG_STAT_ECC_DESC_UNCORR_OFFSET 0x0C0u
#define MCQ_REG_STAT_IN_PLANE_OFFSET 0x0C4u
#define MCQ_REG_STAT_OUT_CONGESTED_OFFSET 0x0C8u
#define MCQ_REG_STAT(port, offset) \
  (MCQ_REG_STAT_BASE + MCQ_REG_STAT_STRIDE * (port) + (offset))
#define MCQ_REG_STAT_CLASS(port, cls, offset) \
  (MCQ_REG_STAT((port), (offset)) + MCQ_REG_STAT_CLASS_STRIDE * (cls))

/* Byte counters are 48 bits; read the low word first, it latches the high bits */
#define MCQ_STAT_BYTES_HI_MASK 0x0000FFFFu

/* PARAM fields */
#define MCQ_PARAM_PORTS_SHIFT 0u
#define MCQ_PARAM_PORTS_MASK 0x000000FFu
#define MCQ_PARAM_XP_WORDS_SHIFT 8u
#define MCQ_PARAM_XP_WORDS_MASK 0x00FFFF00u

/* HOL_TIMEOUT fields, one tick is 1024 core cycles */
#define MCQ_HOL_TIMEOUT_SHIFT 0u
#define MCQ_HOL_TIMEOUT_MASK 0x0000FFFFu
#define MCQ_TIMEOUT_TICK 1024u

/* Commit command fields */
#define MCQ_COMMIT_INDEX_SHIFT 0u
#define MCQ_COMMIT_INDEX_MASK 0x0000001Fu
#define MCQ_COMMIT_GO (1u << 31)

/* Row drain command fields */
#define MCQ_DRAIN_INDEX_SHIFT 0u
#define MCQ_DRAIN_INDEX_MASK 0x0000001Fu
#define MCQ_DRAIN_DISCARD (1u << 8)
#define MCQ_DRAIN_RESUME (1u << 30)
#define MCQ_DRAIN_GO (1u << 31)

/* GLOBAL_PENDING fields */
#define MCQ_GLOBAL_PENDING_GANG (1u << 1)

/* Port groups, port 4g leads group g */
#define MCQ_GANG_LANES 4u
#define MCQ_GANG_GROUPS(ports) ((ports) / MCQ_GANG_LANES)
#define MCQ_GANG_LEADER(group) (MCQ_GANG_LANES * (group))
#define MCQ_GANG_GROUP(port) ((port) / MCQ_GANG_LANES)

/* GANG fields, bit g for group g */
#define MCQ_GANG_BIT(group) (1u << (group))
#define MCQ_GANG_MASK(ports) ((1u << MCQ_GANG_GROUPS(ports)) - 1u)

/* GANG_STATUS fields, bit g of each field for group g */
#define MCQ_GANG_STATUS_ACTIVE_SHIFT 0u
#define MCQ_GANG_STATUS_ACTIVE_MASK 0x000000FFu
#define MCQ_GANG_STATUS_PENDING_SHIFT 8u
#define MCQ_GANG_STATUS_PENDING_MASK 0x0000FF00u

/* ROW_MODE fields */
#define MCQ_ROW_MODE_SHIFT 0u
#define MCQ_ROW_MODE_MASK 0x00000003u
#define MCQ_MODE_ONE 0u
#define MCQ_MODE_TWO 1u
#define MCQ_MODE_FOUR 2u

/* PLANE_ID fields */
#define MCQ_PLANE_ID_SHIFT 0u
#define MCQ_PLANE_ID_MASK 0x3u
#define MCQ_PLANE_CHECK (1u << 8)

/* STAMP_CTRL fields */
#define MCQ_STAMP_SOURCE (1u << 0)
#define MCQ_STAMP_RESIDENCE (1u << 1)

/* ROW_REGION fields, size of class k in words */
#define MCQ_ROW_REGION_SIZE_W 8u
#define MCQ_ROW_REGION_SIZE_SHIFT(cls) (8u * (cls))
#define MCQ_ROW_REGION_SIZE_MASK(cls) (0xFFu << (8u * (cls)))

/* COL_MODE fields */
#define MCQ_COL_MODE_CT_SHIFT 0u
#define MCQ_COL_MODE_CT_MASK 0x00000001u
#define MCQ_COL_MODE_THR_SHIFT 4u
#define MCQ_COL_MODE_THR_MASK 0x000000F0u

/* COL_QUANTA fields, quantum of class k in 4-byte units */
#define MCQ_QUANTUM_W 8u
#define MCQ_COL_QUANTUM_SHIFT(cls) (8u * (cls))
#define MCQ_COL_QUANTUM_MASK(cls) (0xFFu << (8u * (cls)))

/* COL_MARK fields, threshold of class k in sixteenths of its region size */
#define MCQ_COL_MARK_THR_W 5u
#define MCQ_COL_MARK_THR_SHIFT(cls) (8u * (cls))
#define MCQ_COL_MARK_THR_MASK(cls) (0x1Fu << (8u * (cls)))
#define MCQ_COL_MARK_ENABLE (1u << 31)

/* ECC_INJECT fields */
#define MCQ_INJECT_ROW_SHIFT 0u
#define MCQ_INJECT_ROW_MASK 0x0000001Fu
#define MCQ_INJECT_COL_SHIFT 8u
#define MCQ_INJECT_COL_MASK 0x00001F00u
#define MCQ_INJECT_TARGET_SHIFT 16u
#define MCQ_INJECT_TARGET_MASK 0x00030000u
#define MCQ_INJECT_TARGET_DATA 0u
#define MCQ_INJECT_TARGET_SIDE 1u
#define MCQ_INJECT_TARGET_DESC 2u
#define MCQ_INJECT_LANE_SHIFT 20u
#define MCQ_INJECT_LANE_MASK 0x00300000u
#define MCQ_INJECT_DOUBLE (1u << 24)
#define MCQ_INJECT_ARM (1u << 31)

/* MAX_RES fields */
#define MCQ_STAT_MAX_RES_SHIFT 0u
#define MCQ_STAT_MAX_RES_MASK 0x0000FFFFu

/* Interrupt causes */
#define MCQ_INT_PROTOCOL (1u << 0)
#define MCQ_INT_CREDIT_VIOL (1u << 1)
#define MCQ_INT_DESC_UNCORR (1u << 2)
#define MCQ_INT_DATA_UNCORR (1u << 3)
#define MCQ_INT_CORRECTED (1u << 4)
#define MCQ_INT_DRAIN_DONE (1u << 5)
#define MCQ_INT_TIMEOUT (1u << 6)
#define MCQ_INT_LINK_LOSS (1u << 7)
#define MCQ_INT_MASK 0x000000FFu

/* Port vector of a build with the given port count */
#define MCQ_PORT_MASK(ports) \
  ((ports) >= 32u ? 0xFFFFFFFFu : ((1u << (ports)) - 1u))

/* Reset values */
#define MCQ_PARAM_RESET(ports) \
  ((128u << MCQ_PARAM_XP_WORDS_SHIFT) | ((ports) << MCQ_PARAM_PORTS_SHIFT))
#define MCQ_IN_ENABLE_RESET(ports) MCQ_PORT_MASK(ports)
#define MCQ_OUT_ENABLE_RESET(ports) MCQ_PORT_MASK(ports)
#define MCQ_HOL_TIMEOUT_RESET 0x00000000u
#define MCQ_INT_STATUS_RESET 0x00000000u
#define MCQ_INT_ENABLE_RESET 0x00000000u
#define MCQ_PENDING_RESET 0x00000000u
#define MCQ_DRAIN_STATUS_RESET 0x00000000u
#define MCQ_COMMIT_ERROR_RESET 0x00000000u
#define MCQ_ROW_EPOCH_RESET 0x00000000u
#define MCQ_GANG_RESET 0x00000000u
#define MCQ_GANG_STATUS_RESET 0x00000000u
#define MCQ_PLANE_ID_RESET 0x00000000u
#define MCQ_STAMP_CTRL_RESET 0x00000000u
#define MCQ_ROW_MODE_RESET 0x00000000u
#define MCQ_ROW_REGION_RESET 0x00000080u
#define MCQ_COL_MODE_RESET 0x00000010u
#define MCQ_COL_QUANTA_RESET 0x28282828u
#define MCQ_COL_MARK_RESET 0x00000000u
#define MCQ_STAT_RESET 0x00000000u
#define MCQ_ECC_INJECT_RESET 0x00000000u

#endif
