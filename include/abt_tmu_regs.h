/* Abbeyleix-TMU register interface */
#ifndef ABT_TMU_REGS_H
#define ABT_TMU_REGS_H

#include <stdint.h>

/* Register offsets */
#define ABT_TMU_ID                   0x000u
#define ABT_TMU_CTRL                 0x004u
#define ABT_TMU_STATUS               0x008u
#define ABT_TMU_DESC_BASE_LO         0x010u
#define ABT_TMU_DESC_BASE_HI         0x014u
#define ABT_TMU_DESC_COUNT           0x018u
#define ABT_TMU_SAMP_BASE_LO         0x020u
#define ABT_TMU_SAMP_BASE_HI         0x024u
#define ABT_TMU_SAMP_COUNT           0x028u
#define ABT_TMU_INVALIDATE           0x030u
#define ABT_TMU_IRQ_STATUS           0x040u
#define ABT_TMU_IRQ_ENABLE           0x044u
#define ABT_TMU_IRQ_CLEAR            0x048u
#define ABT_TMU_FAULTQ_STATUS        0x050u
#define ABT_TMU_FAULTQ_POP           0x054u
#define ABT_TMU_FAULTQ_HEAD0         0x058u
#define ABT_TMU_FAULTQ_HEAD1         0x05Cu
#define ABT_TMU_FAULTQ_HEAD2         0x060u
#define ABT_TMU_PARK_CMD             0x080u
#define ABT_TMU_PARK_VALID           0x084u
#define ABT_TMU_PARK_INFO(k)         (0x100u + 0x10u * (uint32_t)(k))
#define ABT_TMU_PARK_ADDR_LO(k)      (0x104u + 0x10u * (uint32_t)(k))
#define ABT_TMU_PARK_ADDR_HI(k)      (0x108u + 0x10u * (uint32_t)(k))
#define ABT_TMU_ERR_COUNT(n)         (0x200u + 0x4u * (uint32_t)(n))
#define ABT_TMU_COUNTER_IRQ_ENABLE   0x280u
#define ABT_TMU_PERF_CYCLES          0x300u
#define ABT_TMU_PERF_QUADS           0x304u
#define ABT_TMU_PERF_HITS            0x308u
#define ABT_TMU_PERF_MISSES          0x30Cu
#define ABT_TMU_PERF_RBEATS          0x310u

#define ABT_TMU_ID_VALUE             0x41425401u
#define ABT_TMU_PARK_SLOTS           16u
#define ABT_TMU_FAULTQ_DEPTH         64u

/* CTRL */
#define ABT_TMU_CTRL_ENABLE          (1u << 0)

/* STATUS */
#define ABT_TMU_STATUS_IDLE             (1u << 0)
#define ABT_TMU_STATUS_FAULTQ_NONEMPTY  (1u << 1)
#define ABT_TMU_STATUS_FAULTQ_OVERFLOW  (1u << 2)
#define ABT_TMU_STATUS_INV_BUSY         (1u << 3)

/* Table bases and counts */
#define ABT_TMU_BASE_LO_MASK         0xFFFFFFC0u
#define ABT_TMU_BASE_HI_MASK         0x000000FFu
#define ABT_TMU_DESC_COUNT_MASK      0x0001FFFFu
#define ABT_TMU_SAMP_COUNT_MASK      0x00001FFFu

/* INVALIDATE */
#define ABT_TMU_INVALIDATE_TEXEL_CACHE  (1u << 0)
#define ABT_TMU_INVALIDATE_DESC_CACHE   (1u << 1)
#define ABT_TMU_INVALIDATE_TLB          (1u << 2)

/* IRQ_STATUS, IRQ_ENABLE and IRQ_CLEAR */
#define ABT_TMU_IRQ_FAULTQ_NONEMPTY     (1u << 0)
#define ABT_TMU_IRQ_COUNTER_CHANGED     (1u << 1)

/* FAULTQ_STATUS */
#define ABT_TMU_FAULTQ_COUNT_SHIFT      0
#define ABT_TMU_FAULTQ_COUNT_MASK       0x0000007Fu
#define ABT_TMU_FAULTQ_OVERFLOW         (1u << 8)

/* FAULTQ_POP */
#define ABT_TMU_FAULTQ_POP_HEAD         (1u << 0)
#define ABT_TMU_FAULTQ_CLEAR_OVERFLOW   (1u << 1)

/* FAULTQ_HEAD0 */
#define ABT_TMU_HEAD0_TYPE_SHIFT        0
#define ABT_TMU_HEAD0_TYPE_MASK         0x00000007u
#define ABT_TMU_HEAD0_WARP_SLOT_SHIFT   3
#define ABT_TMU_HEAD0_WARP_SLOT_MASK    0x000000F8u
#define ABT_TMU_HEAD0_BEAT_SHIFT        8
#define ABT_TMU_HEAD0_BEAT_MASK         0x00000700u
#define ABT_TMU_HEAD0_WARP_ID_SHIFT     11
#define ABT_TMU_HEAD0_WARP_ID_MASK      0x0001F800u
#define ABT_TMU_HEAD0_STATUS_SHIFT      17
#define ABT_TMU_HEAD0_STATUS_MASK       0x000E0000u
#define ABT_TMU_HEAD0_PARK_SLOT_SHIFT   20
#define ABT_TMU_HEAD0_PARK_SLOT_MASK    0x00F00000u
#define ABT_TMU_HEAD0_PARKED            (1u << 24)
#define ABT_TMU_HEAD0_VALID             (1u << 31)

/* FAULTQ_HEAD2 */
#define ABT_TMU_HEAD2_ADDR_HI_SHIFT     0
#define ABT_TMU_HEAD2_ADDR_HI_MASK      0x0000FFFFu
#define ABT_TMU_HEAD2_DESC_INDEX_SHIFT  16
#define ABT_TMU_HEAD2_DESC_INDEX_MASK   0xFFFF0000u

/* Fault types */
#define ABT_TMU_FAULT_DESC_INDEX        0u
#define ABT_TMU_FAULT_DESC_INVALID      1u
#define ABT_TMU_FAULT_DESC_BUS          2u
#define ABT_TMU_FAULT_SAMP_INDEX        3u
#define ABT_TMU_FAULT_SAMP_INVALID      4u
#define ABT_TMU_FAULT_LINE_BUS          5u
#define ABT_TMU_FAULT_XLATE             6u
#define ABT_TMU_FAULT_DATA              7u

/* Result status codes */
#define ABT_TMU_RESULT_OK               0u
#define ABT_TMU_RESULT_DESC_ERROR       1u
#define ABT_TMU_RESULT_BUS_ERROR        2u
#define ABT_TMU_RESULT_XLATE_FAULT      3u
#define ABT_TMU_RESULT_DATA_ERROR       4u

/* PARK_CMD */
#define ABT_TMU_PARK_CMD_SLOT_SHIFT     0
#define ABT_TMU_PARK_CMD_SLOT_MASK      0x0000000Fu
#define ABT_TMU_PARK_CMD_SHIFT          4
#define ABT_TMU_PARK_CMD_MASK           0x00000030u
#define ABT_TMU_PARK_CMD_REPLAY         1u
#define ABT_TMU_PARK_CMD_CANCEL         2u
#define ABT_TMU_PARK_CMD_WORD(slot, cmd) \
  ((((uint32_t)(slot) << ABT_TMU_PARK_CMD_SLOT_SHIFT) & ABT_TMU_PARK_CMD_SLOT_MASK) | \
   (((uint32_t)(cmd) << ABT_TMU_PARK_CMD_SHIFT) & ABT_TMU_PARK_CMD_MASK))

/* PARK_VALID */
#define ABT_TMU_PARK_VALID_MASK         0x0000FFFFu

/* PARK_INFO */
#define ABT_TMU_PARK_INFO_WARP_SLOT_SHIFT    0
#define ABT_TMU_PARK_INFO_WARP_SLOT_MASK     0x0000001Fu
#define ABT_TMU_PARK_INFO_WARP_ID_SHIFT      5
#define ABT_TMU_PARK_INFO_WARP_ID_MASK       0x000007E0u
#define ABT_TMU_PARK_INFO_RESUME_BEAT_SHIFT  11
#define ABT_TMU_PARK_INFO_RESUME_BEAT_MASK   0x00003800u
#define ABT_TMU_PARK_INFO_VALID              (1u << 31)

/* PARK_ADDR_HI */
#define ABT_TMU_PARK_ADDR_HI_MASK       0x0000FFFFu

/* Error counters */
#define ABT_TMU_CNT_DATA_SBE            0u
#define ABT_TMU_CNT_DATA_DBE            1u
#define ABT_TMU_CNT_TAG_PARITY          2u
#define ABT_TMU_CNT_STATE_PARITY        3u
#define ABT_TMU_CNT_TLB_PARITY          4u
#define ABT_TMU_CNT_DESC_PARITY         5u
#define ABT_TMU_CNT_FIFO_DBE            6u
#define ABT_TMU_CNT_REQ_DBE             7u
#define ABT_TMU_CNT_BUS_ERROR           8u
#define ABT_TMU_CNT_XLATE_FAULT         9u
#define ABT_TMU_CNT_DESC_ERROR          10u
#define ABT_TMU_CNT_FAULTQ_OVERFLOW     11u
#define ABT_TMU_CNT_REFETCH             12u
#define ABT_TMU_CNT_META_ERROR          13u
#define ABT_TMU_ERR_COUNTERS            14u
#define ABT_TMU_COUNTER_IRQ_ENABLE_MASK 0x00003FFFu

#endif
