/* Rapakivi-C2C agent registers (APB byte offsets), same map on both agents */
#ifndef RK_C2C_REGS_H
#define RK_C2C_REGS_H

#define RK_REG_ID               0x000u
#define RK_REG_VERSION          0x004u
#define RK_REG_CONTROL          0x008u
#define RK_REG_STATUS           0x00Cu
#define RK_REG_IRQ_STATUS       0x010u
#define RK_REG_IRQ_ENABLE       0x014u
#define RK_REG_ERROR_LOG        0x018u
#define RK_REG_CNT_FLITS_TX     0x040u
#define RK_REG_CNT_SLOTS_TX     0x044u
#define RK_REG_CNT_DATA_TX      0x048u
#define RK_REG_CNT_FLITS_RX     0x04Cu
#define RK_REG_CNT_CRC_ERR      0x050u
#define RK_REG_CNT_REPLAY       0x054u

#define RK_ID_DEVICE            0x524B4441u
#define RK_ID_HOST              0x524B4841u
#define RK_VERSION_1_0          0x00010000u

/* CONTROL */
#define RK_CONTROL_GRANULE_MASK 0x3u
#define RK_GRANULE_16           0x0u
#define RK_GRANULE_32           0x1u
#define RK_GRANULE_64           0x2u
#define RK_GRANULE_128          0x3u

/* STATUS */
#define RK_STATUS_LINK_UP        (1u << 0)
#define RK_STATUS_FILTER_TRUSTED (1u << 1)

/* IRQ_STATUS and IRQ_ENABLE */
#define RK_IRQ_LINK_DOWN        (1u << 0)
#define RK_IRQ_LINK_ERROR       (1u << 1)
#define RK_IRQ_PROTOCOL_ERROR   (1u << 2)

/* ERROR_LOG codes */
#define RK_ERR_OK               0u
#define RK_ERR_SLVERR           1u
#define RK_ERR_DECERR           2u
#define RK_ERR_POISON           3u
#define RK_ERR_LINK             4u
#define RK_ERR_PROTOCOL         5u

#endif
