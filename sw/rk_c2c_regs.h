/* Rapakivi-C2C agent registers (APB byte offsets) and command ring format */
#ifndef RK_C2C_REGS_H
#define RK_C2C_REGS_H

#include <stdint.h>

/* Both agents */
#define RK_REG_ID               0x000u
#define RK_REG_VERSION          0x004u
#define RK_REG_CONTROL          0x008u
#define RK_REG_STATUS           0x00Cu
#define RK_REG_IRQ_STATUS       0x010u
#define RK_REG_IRQ_ENABLE       0x014u
#define RK_REG_ERROR_LOG        0x018u
#define RK_REG_CNT_CONTROL      0x01Cu

/* Link counters, both agents */
#define RK_REG_CNT_FLITS_TX     0x040u
#define RK_REG_CNT_SLOTS_TX     0x044u
#define RK_REG_CNT_DATA_TX      0x048u
#define RK_REG_CNT_FLITS_RX     0x04Cu
#define RK_REG_CNT_CRC_ERR      0x050u
#define RK_REG_CNT_REPLAY       0x054u
#define RK_REG_CNT_IDLE_TX      0x058u
#define RK_REG_CNT_CYCLES       0x05Cu
#define RK_REG_CNT_SLOTS_RX     0x060u
#define RK_REG_CNT_DATA_RX      0x064u

/* Device agent counters and gauges */
#define RK_REG_CNT_READS             0x080u
#define RK_REG_CNT_READS_MERGED      0x084u
#define RK_REG_CNT_FOLLOWUPS         0x088u
#define RK_REG_CNT_READ_REQS         0x08Cu
#define RK_REG_CNT_SECTORS_REQ       0x090u
#define RK_REG_CNT_SECTORS_RX        0x094u
#define RK_REG_CNT_SECTORS_DISCARDED 0x098u
#define RK_REG_CNT_WRITES            0x09Cu
#define RK_REG_FILTER_VALID          0x0A0u
#define RK_REG_FILTER_HIGH           0x0A4u
#define RK_REG_CNT_RECALLS           0x0A8u
#define RK_REG_CNT_RECALLS_DONE      0x0ACu
#define RK_REG_RECALLS_IN_FLIGHT     0x0B0u
#define RK_REG_CNT_VICTIM_WAITS      0x0B4u
#define RK_REG_CNT_HOST_REQS         0x0B8u
#define RK_REG_CNT_HOST_PARKED       0x0BCu

/* Host agent counters and gauges */
#define RK_REG_CNT_CLIENT_HITS        0x080u
#define RK_REG_CNT_CLIENT_MISSES      0x084u
#define RK_REG_CNT_SNOOPS             0x088u
#define RK_REG_CNT_WRITEBACKS         0x08Cu
#define RK_REG_CNT_PROXY_READS        0x090u
#define RK_REG_CNT_PROXY_CLAIMS       0x094u
#define RK_REG_CNT_PROXY_WRITES       0x098u
#define RK_REG_CNT_RECALLS_RX         0x09Cu
#define RK_REG_CNT_RECALL_LINES       0x0A0u
#define RK_REG_HOST_RECALLS_IN_FLIGHT 0x0A4u
#define RK_REG_CNT_POISON             0x0A8u

/* Snapshot shadow of a counter or gauge */
#define RK_REG_SNAPSHOT_OFFSET  0x200u
#define RK_REG_SNAPSHOT(reg)    ((reg) + RK_REG_SNAPSHOT_OFFSET)

/* Command ring, device agent */
#define RK_REG_RING_BASE_LO     0x0C0u
#define RK_REG_RING_BASE_HI     0x0C4u
#define RK_REG_RING_SIZE        0x0C8u
#define RK_REG_RING_TAIL        0x0CCu
#define RK_REG_RING_HEAD        0x0D0u
#define RK_REG_RING_DONE        0x0D4u
#define RK_REG_RING_CONTROL     0x0D8u
#define RK_REG_RING_ERROR       0x0DCu

/* Error logs: four registers for each class */
#define RK_REG_LOG_BASE         0x100u
#define RK_REG_LOG_STRIDE       0x010u
#define RK_REG_LOG_CODE(class)    (RK_REG_LOG_BASE + RK_REG_LOG_STRIDE * (class))
#define RK_REG_LOG_ADDR_LO(class) (RK_REG_LOG_CODE(class) + 0x4u)
#define RK_REG_LOG_ADDR_HI(class) (RK_REG_LOG_CODE(class) + 0x8u)
#define RK_REG_LOG_COUNT(class)   (RK_REG_LOG_CODE(class) + 0xCu)

#define RK_LOG_PROTOCOL         0u
#define RK_LOG_LINK             1u
#define RK_LOG_MEMORY           2u
#define RK_LOG_RING             3u
#define RK_LOG_POISON           4u
#define RK_LOG_CLASSES          5u

#define RK_LOG_CODE_VALID       (1u << 31)
#define RK_LOG_CODE_MASK        0xFFu
#define RK_LOG_ADDR_HI_MASK     0x1FFFu

/* ID and VERSION */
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
#define RK_STATUS_RING_BUSY      (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define RK_IRQ_LINK_DOWN        (1u << 0)
#define RK_IRQ_LINK_ERROR       (1u << 1)
#define RK_IRQ_PROTOCOL_ERROR   (1u << 2)
#define RK_IRQ_RING_COMPLETE    (1u << 3)
#define RK_IRQ_RING_ERROR       (1u << 4)
#define RK_IRQ_MEMORY_ERROR     (1u << 5)
#define RK_IRQ_POISON           (1u << 6)
#define RK_IRQ_DEVICE_MASK      0x3Fu
#define RK_IRQ_HOST_MASK        0x67u

/* CNT_CONTROL */
#define RK_CNT_SNAPSHOT         (1u << 0)
#define RK_CNT_CLEAR            (1u << 1)

/* Error codes of ERROR_LOG and the protocol and memory logs */
#define RK_ERR_OK               0u
#define RK_ERR_SLVERR           1u
#define RK_ERR_DECERR           2u
#define RK_ERR_POISON           3u
#define RK_ERR_LINK             4u
#define RK_ERR_PROTOCOL         5u

/* Ring register fields */
#define RK_RING_BASE_LO_MASK    0xFFFFFFC0u
#define RK_RING_BASE_HI_MASK    0x000FFFFFu
#define RK_RING_SIZE_MASK       0x1Fu
#define RK_RING_SIZE_MIN        1u
#define RK_RING_SIZE_MAX        16u
#define RK_RING_INDEX_MASK      0xFFFFu
#define RK_RING_ENABLE          (1u << 0)
#define RK_RING_RESTART         (1u << 1)
#define RK_RING_STOPPED         (1u << 2)
#define RK_RING_ERROR_VALID     (1u << 31)
#define RK_RING_ERROR_CAUSE_SHIFT 16u
#define RK_RING_ERROR_CAUSE_MASK  0xFu
#define RK_RING_ERROR_INDEX_MASK  0xFFFFu
#define RK_RING_ERR_MALFORMED   1u
#define RK_RING_ERR_FETCH       2u

/* Ring commands: 32 bytes, little-endian, command i at RING_BASE + 32 i */
#define RK_CMD_BYTES            32u
#define RK_CMD_PAGE_FLUSH       0x01u
#define RK_CMD_FILTER_DRAIN     0x02u
#define RK_CMD_FENCE            0x03u
#define RK_CMD_FLAG_IRQ         (1u << 0)
#define RK_CMD_SIZE_4K          0u
#define RK_CMD_SIZE_64K         1u
#define RK_CMD_ADDR_MASK        0x000FFFFFFFFFFFFFull
#define RK_CMD_LIMIT_MASK       0x001FFFFFFFFFFFFFull

struct rk_ring_cmd {
    uint8_t  opcode;
    uint8_t  flags;
    uint8_t  size;
    uint8_t  zero0[5];
    uint64_t addr;
    uint64_t limit;
    uint64_t zero1;
};

#endif
