/* Tokay-LSU register map */

#ifndef TKY_LSU_REGS_H
#define TKY_LSU_REGS_H

#include <stdint.h>

/* Register offsets */
#define TKY_REG_ID                0x000u
#define TKY_REG_CTRL              0x004u
#define TKY_REG_STATUS            0x008u
#define TKY_REG_SSBD              0x00Cu
#define TKY_REG_CLEAR_INTERVAL    0x010u
#define TKY_REG_CTX_FLUSH         0x014u
#define TKY_REG_ERR_STATUS        0x018u
#define TKY_REG_ERR_ADDR_LO       0x01Cu
#define TKY_REG_ERR_ADDR_HI       0x020u
#define TKY_REG_IRQ_ENABLE        0x024u
#define TKY_REG_T0_LQ_PART        0x040u
#define TKY_REG_T0_SQ_PART        0x044u
#define TKY_REG_T0_MSHR_PART      0x048u
#define TKY_REG_T1_LQ_PART        0x050u
#define TKY_REG_T1_SQ_PART        0x054u
#define TKY_REG_T1_MSHR_PART      0x058u
#define TKY_REG_CNT_BASE          0x100u
#define TKY_REG_CNT_THREAD_STRIDE 0x100u

/* ID, "TK" in bits 31:16, then the major and minor version */
#define TKY_ID_VALUE              0x544B0100u
#define TKY_ID_MAGIC(value)       (((value) >> 16) & 0xFFFFu)
#define TKY_ID_MAJOR(value)       (((value) >> 8) & 0xFFu)
#define TKY_ID_MINOR(value)       ((value) & 0xFFu)

/* Partition register of a thread, part is 0 (LQ), 1 (SQ) or 2 (MSHR) */
#define TKY_REG_PART(thread, part) (TKY_REG_T0_LQ_PART + 0x10u * (thread) + 4u * (part))

/* CTRL, bit 0 is the same bit as IRQ_ENABLE bit 0 */
#define TKY_CTRL_IRQ_STORE        (1u << 0)

/* STATUS */
#define TKY_STATUS_MSHR_PENDING(thread) (1u << (thread))

/* SSBD, one bit per thread and privilege (U = 0, S = 1, M = 3) */
#define TKY_SSBD_BIT(thread, priv) (1u << (4u * (thread) + (priv)))

/* CTX_FLUSH, one bit per thread and context slot, write 1 to flush */
#define TKY_CTX_FLUSH_BIT(thread, slot) (1u << (4u * (thread) + (slot)))

/* ERR_STATUS, bit 0 is cleared by writing 1, bit 1 holds the thread of the captured error */
#define TKY_ERR_STORE             (1u << 0)
#define TKY_ERR_THREAD            (1u << 1)

/* IRQ_ENABLE */
#define TKY_IRQ_STORE             (1u << 0)

/* Partition fields */
#define TKY_PART_FLOOR_SHIFT      0
#define TKY_PART_CAP_SHIFT        16
#define TKY_PART_FIELD_MASK       0x7Fu
#define TKY_PART(floor, cap) \
    ((((uint32_t)(floor) & TKY_PART_FIELD_MASK) << TKY_PART_FLOOR_SHIFT) | \
     (((uint32_t)(cap) & TKY_PART_FIELD_MASK) << TKY_PART_CAP_SHIFT))
#define TKY_PART_FLOOR(value)     (((value) >> TKY_PART_FLOOR_SHIFT) & TKY_PART_FIELD_MASK)
#define TKY_PART_CAP(value)       (((value) >> TKY_PART_CAP_SHIFT) & TKY_PART_FIELD_MASK)

/* Event counters, 64 bits each, low word at the lower address */
#define TKY_EVT_LOAD_DONE         0u
#define TKY_EVT_STORE_CMT         1u
#define TKY_EVT_LOAD_MISS         2u
#define TKY_EVT_STORE_MISS        3u
#define TKY_EVT_RPL_ORDER         4u
#define TKY_EVT_RPL_LDLD          5u
#define TKY_EVT_FWD               6u
#define TKY_EVT_DTLB_MISS         7u
#define TKY_EVT_RPL_ADDR          8u
#define TKY_EVT_RPL_RECLAIM       9u
#define TKY_EVT_LOAD_EARLY        10u
#define TKY_EVT_LOAD_HELD         11u
#define TKY_EVT_PRED_LAUNCH       12u
#define TKY_EVT_ADDR_MISPRED      13u
#define TKY_EVT_SNOOP             14u
#define TKY_EVT_AMO               15u
#define TKY_EVT_SC_FAIL           16u
#define TKY_EVT_RECLAIM_REQ       17u
#define TKY_EVT_LQ_NO_CREDIT      18u
#define TKY_EVT_SQ_NO_CREDIT      19u
#define TKY_CNT_EVENTS            20u

#define TKY_REG_CNT_LO(thread, event) \
    (TKY_REG_CNT_BASE + TKY_REG_CNT_THREAD_STRIDE * (thread) + 8u * (event))
#define TKY_REG_CNT_HI(thread, event) (TKY_REG_CNT_LO(thread, event) + 4u)

/* Read a 64-bit counter; the low-word read latches the high word, so read it first */
static inline uint64_t tky_read_counter(volatile const uint32_t *base, unsigned thread,
                                        unsigned event)
{
    uint32_t low = base[TKY_REG_CNT_LO(thread, event) / 4u];
    uint32_t high = base[TKY_REG_CNT_HI(thread, event) / 4u];

    return ((uint64_t)high << 32) | low;
}

/* Physical address of the first failed store's line */
static inline uint64_t tky_read_err_addr(volatile const uint32_t *base)
{
    return ((uint64_t)base[TKY_REG_ERR_ADDR_HI / 4u] << 32) | base[TKY_REG_ERR_ADDR_LO / 4u];
}

#endif
