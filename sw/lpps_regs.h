/* Lifford-PPS register map. Define LPPS_32 for the 32-port family. */
#ifndef LPPS_REGS_H
#define LPPS_REGS_H

/* Fields that hold a port or a plane are wider in the 32-port family */
#ifdef LPPS_32
#define LPPS_PORT_BITS                5u
#define LPPS_MAX_PORTS                32u
#define LPPS_NUM_PLANES               8u
#define LPPS_DROP_COUNT_BASE          0x600u
#else
#define LPPS_PORT_BITS                4u
#define LPPS_MAX_PORTS                16u
#define LPPS_NUM_PLANES               4u
#define LPPS_DROP_COUNT_BASE          0x100u
#endif
#define LPPS_PORT_FIELD_MASK          ((1u << LPPS_PORT_BITS) - 1u)
#define LPPS_PLANE_FIELD_MASK         ((1u << LPPS_NUM_PLANES) - 1u)

/* Addresses, byte offsets from the block base */
#define LPPS_REG_ID                   0x000u
#define LPPS_REG_BUILD                0x004u
#define LPPS_REG_LIMITS               0x008u
#define LPPS_REG_PLANE_EN             0x010u
#define LPPS_REG_PLANE_STATUS         0x014u
#define LPPS_REG_CLASS_CFG(c)         (0x020u + 4u * (unsigned)(c))
#define LPPS_REG_ISCH_WEIGHT(c)       (0x030u + 4u * (unsigned)(c))
#define LPPS_REG_RESEQ_WEIGHT(c)      (0x040u + 4u * (unsigned)(c))
#define LPPS_REG_POOL_MIN(c)          (0x050u + 4u * (unsigned)(c))
#define LPPS_REG_INT_STATUS           0x060u
#define LPPS_REG_INT_ENABLE           0x064u
#define LPPS_REG_ECC_CORR_COUNT       0x070u
#define LPPS_REG_ECC_UNCORR_COUNT     0x074u
#define LPPS_REG_ERRLOG0              0x080u
#define LPPS_REG_ERRLOG1              0x084u
#define LPPS_REG_POOL_CAP(c)          (0x090u + 4u * (unsigned)(c))
#define LPPS_REG_DROP_COUNT(i, c)     (LPPS_DROP_COUNT_BASE + 4u * (4u * (unsigned)(i) + (unsigned)(c)))
#define LPPS_REG_MALFORMED_COUNT(i)   (0x200u + 4u * (unsigned)(i))
#define LPPS_REG_LENERR_COUNT(i)      (0x200u + (4u << LPPS_PORT_BITS) + 4u * (unsigned)(i))
#define LPPS_REG_FLOW_SEL             0x300u
#define LPPS_REG_FLOW_STATUS          0x304u
#define LPPS_REG_FLOW_PKTS            0x308u
#define LPPS_REG_FLOW_BYTES_LO        0x30Cu
#define LPPS_REG_FLOW_BYTES_HI        0x310u
#define LPPS_REG_MCAST_GROUP(g)       (0x400u + 4u * (unsigned)(g))

/* Port die only: link registers of plane p, outside the map in lpps_top */
#define LPPS_REG_LANE_UP(p)           (0x500u + 4u * (unsigned)(p))
#define LPPS_REG_LANE_DOWN(p)         (0x510u + 4u * (unsigned)(p))
#define LPPS_REG_CRC_ERR_COUNT(p)     (0x520u + 4u * (unsigned)(p))
#define LPPS_REG_NAK_COUNT(p)         (0x530u + 4u * (unsigned)(p))
#define LPPS_REG_REPLAY_COUNT(p)      (0x540u + 4u * (unsigned)(p))
#define LPPS_REG_DOWN_COUNT(p)        (0x550u + 4u * (unsigned)(p))

/* Array sizes of the full build of the family */
#define LPPS_NUM_CLASSES              4u
#define LPPS_NUM_GROUPS               64u

/* ID */
#define LPPS_ID_VALUE                 0x4C505053u

/* BUILD */
#define LPPS_BUILD_PORTS_SHIFT        0u
#define LPPS_BUILD_PORTS_MASK         0x000000FFu
#define LPPS_BUILD_PLANES_SHIFT       8u
#define LPPS_BUILD_PLANES_MASK        0x00000F00u
#define LPPS_BUILD_CLASSES_SHIFT      12u
#define LPPS_BUILD_CLASSES_MASK       0x0000F000u
#define LPPS_BUILD_MCAST_SHIFT        16u
#define LPPS_BUILD_MCAST_MASK         0x00010000u
#define LPPS_BUILD_DRAIN_SHIFT        17u
#define LPPS_BUILD_DRAIN_MASK         0x00020000u
#define LPPS_BUILD_FLOWSTATS_SHIFT    18u
#define LPPS_BUILD_FLOWSTATS_MASK     0x00040000u
#define LPPS_BUILD_PORT_DIE_SHIFT     19u
#define LPPS_BUILD_PORT_DIE_MASK      0x00080000u
#define LPPS_BUILD_VERSION_SHIFT      24u
#define LPPS_BUILD_VERSION_MASK       0xFF000000u

/* LIMITS, buffer sizes in units of 8 cells */
#define LPPS_LIMITS_IBUF_SHIFT        0u
#define LPPS_LIMITS_IBUF_MASK         0x00000FFFu
#define LPPS_LIMITS_EBUF_SHIFT        12u
#define LPPS_LIMITS_EBUF_MASK         0x00FFF000u
#define LPPS_LIMITS_LMAX_SHIFT        24u
#define LPPS_LIMITS_LMAX_MASK         0xFF000000u

/* PLANE_EN */
#define LPPS_PLANE_EN_SHIFT           0u
#define LPPS_PLANE_EN_MASK            LPPS_PLANE_FIELD_MASK

/* PLANE_STATUS. On the port die the enabled bits show the effective
 * enables: PLANE_EN with every lane pair of the plane up. */
#define LPPS_PLANE_STATUS_DRAINED_SHIFT 0u
#define LPPS_PLANE_STATUS_DRAINED_MASK  LPPS_PLANE_FIELD_MASK
#define LPPS_PLANE_STATUS_ENABLED_SHIFT LPPS_NUM_PLANES
#define LPPS_PLANE_STATUS_ENABLED_MASK  (LPPS_PLANE_FIELD_MASK << LPPS_NUM_PLANES)

/* CLASS_CFG */
#define LPPS_CLASS_CFG_LOSSLESS_SHIFT 0u
#define LPPS_CLASS_CFG_LOSSLESS_MASK  0x00000001u
#define LPPS_CLASS_CFG_ALPHA_SHIFT    1u
#define LPPS_CLASS_CFG_ALPHA_MASK     0x0000000Eu
#define LPPS_CLASS_CFG_HEADROOM_SHIFT 16u
#define LPPS_CLASS_CFG_HEADROOM_MASK  0x0FFF0000u

/* ISCH_WEIGHT and RESEQ_WEIGHT, in cells, 0 refused */
#define LPPS_WEIGHT_SHIFT             0u
#define LPPS_WEIGHT_MASK              0x0000FFFFu

/* POOL_MIN and POOL_CAP, egress cells of a class. A write is checked
 * against the current register values, so raise a cap before the minimum
 * under it, and lower one minimum before raising another. */
#define LPPS_POOL_MIN_SHIFT           0u
#define LPPS_POOL_MIN_MASK            0x00000FFFu
#define LPPS_POOL_CAP_SHIFT           0u
#define LPPS_POOL_CAP_MASK            0x00000FFFu

/* INT_STATUS and INT_ENABLE */
#define LPPS_INT_LENERR               0x00000001u
#define LPPS_INT_MALFORMED            0x00000002u
#define LPPS_INT_ECC_CORR             0x00000004u
#define LPPS_INT_ECC_UNCORR           0x00000008u
#define LPPS_INT_FATAL                0x00000010u
#define LPPS_INT_DRAINED              0x00000020u
#define LPPS_INT_ALL                  0x0000003Fu
#define LPPS_INT_ENABLE_RESET         0x0000003Bu

/* Port die only: INT_STATUS and INT_ENABLE bits 6 and 7 */
#define LPPS_INT_LINK_DOWN            0x00000040u
#define LPPS_INT_LINKS_UP             0x00000080u
#define LPPS_INT_ALL_PORT_DIE         0x000000FFu
#define LPPS_INT_ENABLE_RESET_PORT_DIE 0x0000007Bu

/* ERRLOG0 */
#define LPPS_ERRLOG0_VALID_SHIFT      0u
#define LPPS_ERRLOG0_VALID_MASK       0x00000001u
#define LPPS_ERRLOG0_KIND_SHIFT       1u
#define LPPS_ERRLOG0_KIND_MASK        0x0000000Eu
#define LPPS_ERRLOG_KIND_CELL_CORR    0u
#define LPPS_ERRLOG_KIND_CELL_UNCORR  1u
#define LPPS_ERRLOG_KIND_TABLE_CORR   2u
#define LPPS_ERRLOG_KIND_TABLE_UNCORR 3u
#define LPPS_ERRLOG0_EGRESS_SHIFT     4u
#define LPPS_ERRLOG0_EGRESS_MASK      0x00000010u
#define LPPS_ERRLOG0_PORT_SHIFT       8u
#define LPPS_ERRLOG0_PORT_MASK        (LPPS_PORT_FIELD_MASK << 8u)
#define LPPS_ERRLOG0_ADDRESS_SHIFT    16u
#define LPPS_ERRLOG0_ADDRESS_MASK     0x0FFF0000u

/* ERRLOG1 */
#define LPPS_ERRLOG1_SYNDROME_SHIFT   0u
#define LPPS_ERRLOG1_SYNDROME_MASK    0x000007FFu
#define LPPS_ERRLOG1_TABLE_SHIFT      12u
#define LPPS_ERRLOG1_TABLE_MASK       0x0000F000u

/* ERRLOG1 table codes, 0 for a cell store */
#define LPPS_TABLE_CELL_STORE         0u
#define LPPS_TABLE_CELL_LINK          1u
#define LPPS_TABLE_READ_COUNT         2u
#define LPPS_TABLE_FREE_RING          3u
#define LPPS_TABLE_FLOW_LINK          4u
#define LPPS_TABLE_VOQ_LINK           5u
#define LPPS_TABLE_OFFER              6u
#define LPPS_TABLE_CONTEXT            8u
#define LPPS_TABLE_EGRESS_LINK        9u
#define LPPS_TABLE_EGRESS_FREE        10u
#define LPPS_TABLE_PACKET_LINK        11u

/* FLOW_SEL */
#define LPPS_FLOW_SEL_INPUT_SHIFT     0u
#define LPPS_FLOW_SEL_INPUT_MASK      LPPS_PORT_FIELD_MASK
#define LPPS_FLOW_SEL_OUTPUT_SHIFT    LPPS_PORT_BITS
#define LPPS_FLOW_SEL_OUTPUT_MASK     (LPPS_PORT_FIELD_MASK << LPPS_PORT_BITS)
#define LPPS_FLOW_SEL_CLASS_SHIFT     (2u * LPPS_PORT_BITS)
#define LPPS_FLOW_SEL_CLASS_MASK      (3u << (2u * LPPS_PORT_BITS))

/* FLOW_STATUS */
#define LPPS_FLOW_STATUS_BUSY_SHIFT   0u
#define LPPS_FLOW_STATUS_BUSY_MASK    0x00000001u

/* FLOW_BYTES_HI */
#define LPPS_FLOW_BYTES_HI_SHIFT      0u
#define LPPS_FLOW_BYTES_HI_MASK       0x0000FFFFu

/* MCAST_GROUP, destination bitmap */
#define LPPS_MCAST_GROUP_SHIFT        0u
#ifdef LPPS_32
#define LPPS_MCAST_GROUP_MASK         0xFFFFFFFFu
#else
#define LPPS_MCAST_GROUP_MASK         0x0000FFFFu
#endif

/* Port die only: LANE_UP and LANE_DOWN, bit i for lane pair (p, i) */
#define LPPS_LANE_SHIFT               0u
#define LPPS_LANE_MASK                0x0000FFFFu

#endif /* LPPS_REGS_H */
