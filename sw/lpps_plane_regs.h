/* Lifford-PPS plane die register map */
#ifndef LPPS_PLANE_REGS_H
#define LPPS_PLANE_REGS_H

/* Addresses, byte offsets from the block base */
#define LPPS_PLANE_REG_ID                      0x000u
#define LPPS_PLANE_REG_BUILD                   0x004u
#define LPPS_PLANE_REG_STATUS                  0x010u
#define LPPS_PLANE_REG_LANE_UP                 0x014u
#define LPPS_PLANE_REG_LANE_DOWN               0x018u
#define LPPS_PLANE_REG_INT_STATUS              0x020u
#define LPPS_PLANE_REG_INT_ENABLE              0x024u
#define LPPS_PLANE_REG_XP_ECC_CORR_COUNT       0x040u
#define LPPS_PLANE_REG_XP_ECC_UNCORR_COUNT     0x044u
#define LPPS_PLANE_REG_XP_ECC_FATAL_COUNT      0x048u
#define LPPS_PLANE_REG_REPLAY_ECC_CORR_COUNT   0x04Cu
#define LPPS_PLANE_REG_REPLAY_ECC_UNCORR_COUNT 0x050u
#define LPPS_PLANE_REG_REPLAY_ECC_FATAL_COUNT  0x054u
#define LPPS_PLANE_REG_CRC_ERR_COUNT(i)        (0x100u + 4u * (unsigned)(i))
#define LPPS_PLANE_REG_NAK_COUNT(i)            (0x140u + 4u * (unsigned)(i))
#define LPPS_PLANE_REG_REPLAY_COUNT(i)         (0x180u + 4u * (unsigned)(i))
#define LPPS_PLANE_REG_DOWN_COUNT(i)           (0x1C0u + 4u * (unsigned)(i))

/* Array sizes of the full build */
#define LPPS_PLANE_MAX_LANES                   16u

/* ID */
#define LPPS_PLANE_ID_VALUE                    0x4C505044u

/* BUILD */
#define LPPS_PLANE_BUILD_PORTS_SHIFT           0u
#define LPPS_PLANE_BUILD_PORTS_MASK            0x000000FFu
#define LPPS_PLANE_BUILD_INDEX_SHIFT           8u
#define LPPS_PLANE_BUILD_INDEX_MASK            0x00000F00u
#define LPPS_PLANE_BUILD_CELLS_SHIFT           12u
#define LPPS_PLANE_BUILD_CELLS_MASK            0x000FF000u
#define LPPS_PLANE_BUILD_VERSION_SHIFT         24u
#define LPPS_PLANE_BUILD_VERSION_MASK          0xFF000000u

/* STATUS */
#define LPPS_PLANE_STATUS_EMPTY                0x00000001u
#define LPPS_PLANE_STATUS_FLUSHING             0x00000002u
#define LPPS_PLANE_STATUS_ALL_UP               0x00000004u

/* LANE_UP and LANE_DOWN, one bit per lane */
#define LPPS_PLANE_LANE_RX_SHIFT               0u
#define LPPS_PLANE_LANE_RX_MASK                0x0000FFFFu
#define LPPS_PLANE_LANE_TX_SHIFT               16u
#define LPPS_PLANE_LANE_TX_MASK                0xFFFF0000u

/* INT_STATUS and INT_ENABLE */
#define LPPS_PLANE_INT_LANE_DOWN               0x00000001u
#define LPPS_PLANE_INT_LANES_UP                0x00000002u
#define LPPS_PLANE_INT_ECC_CORR                0x00000004u
#define LPPS_PLANE_INT_ECC_UNCORR              0x00000008u
#define LPPS_PLANE_INT_FATAL                   0x00000010u
#define LPPS_PLANE_INT_ALL                     0x0000001Fu
#define LPPS_PLANE_INT_ENABLE_RESET            0x00000019u

#endif /* LPPS_PLANE_REGS_H */
