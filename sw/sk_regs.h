/* Samarkand-PAE register and memory structure definitions */

#ifndef SK_REGS_H
#define SK_REGS_H

#include <stdint.h>

/* Global registers */
#define SK_REG_ID             0x000u
#define SK_REG_PARAMS         0x004u
#define SK_REG_CTRL           0x008u
#define SK_REG_STATUS         0x00Cu
#define SK_REG_KV_BASE_LO     0x010u
#define SK_REG_KV_BASE_HI     0x014u
#define SK_REG_FRAME_SHIFT    0x018u
#define SK_REG_IRQ_STATUS     0x020u
#define SK_REG_IRQ_ENABLE     0x024u
#define SK_REG_ERR_INFO       0x028u
#define SK_REG_ERR_TAG        0x02Cu
#define SK_REG_ERR_SLOT       0x030u

#define SK_ID_VALUE           0x534B5041u
#define SK_CTRL_ENABLE        (1u << 0)
#define SK_STATUS_IDLE        (1u << 0)
#define SK_IRQ_COMPLETION     (1u << 0)
#define SK_IRQ_ERROR          (1u << 1)
#define SK_IRQ_DRAINED(q)     (1u << (4 + (q)))
#define SK_ERR_INFO_STATUS(v) ((v) & 0xFFu)
#define SK_ERR_INFO_QUEUE(v)  (((v) >> 8) & 0x3u)
#define SK_ERR_INFO_OWN(v)    (((v) >> 16) & 0xFFu)
#define SK_ERR_TAG_TAG(v)     ((v) & 0xFFFFu)
#define SK_ERR_TAG_INDEX(v)   ((v) >> 16)

/* Descriptor rings, q = 0..3 */
#define SK_RINGS              4u
#define SK_RING(q)            (0x100u + 0x20u * (q))
#define SK_RING_BASE_LO(q)    (SK_RING(q) + 0x00u)
#define SK_RING_BASE_HI(q)    (SK_RING(q) + 0x04u)
#define SK_RING_SIZE(q)       (SK_RING(q) + 0x08u)
#define SK_RING_HEAD(q)       (SK_RING(q) + 0x0Cu)
#define SK_RING_TAIL(q)       (SK_RING(q) + 0x10u)
#define SK_RING_WEIGHT(q)     (SK_RING(q) + 0x14u)
#define SK_RING_CTRL(q)       (SK_RING(q) + 0x18u)
#define SK_RING_STATUS(q)     (SK_RING(q) + 0x1Cu)

#define SK_RING_CTRL_PAUSE    (1u << 0)
#define SK_RING_CTRL_DRAIN    (1u << 1)
#define SK_RING_CTRL_ABORT    (1u << 2)
#define SK_RING_STATUS_PAUSED   (1u << 0)
#define SK_RING_STATUS_DRAINING (1u << 1)
#define SK_RING_STATUS_ABORTING (1u << 2)
#define SK_RING_STATUS_EMPTY    (1u << 3)

/* Completion ring */
#define SK_CRING_BASE_LO      0x200u
#define SK_CRING_BASE_HI      0x204u
#define SK_CRING_SIZE         0x208u
#define SK_CRING_HEAD         0x20Cu
#define SK_CRING_TAIL         0x210u

/* Counters */
#define SK_CNT_CYCLES         0x300u
#define SK_CNT_R0_BEATS       0x304u
#define SK_CNT_R1_BEATS       0x308u
#define SK_CNT_W_BEATS        0x30Cu
#define SK_CNT_JOBS_DONE      0x310u
#define SK_CNT_JOBS_FAILED    0x314u
#define SK_CNT_BTC_HITS       0x318u
#define SK_CNT_BTC_MISSES     0x31Cu
#define SK_CNT_FENCE_LAST     0x320u
#define SK_CNT_FENCE_MAX      0x324u
#define SK_CNT_RECORDS_LOST   0x328u
#define SK_CNT_CLEAR          0x33Cu

/* Configuration slots, s = 0..7 */
#define SK_SLOTS              8u
#define SK_SLOT(s)            (0x400u + 0x40u * (s))
#define SK_SLOT_CFG(s)        (SK_SLOT(s) + 0x00u)
#define SK_SLOT_WINDOW(s)     (SK_SLOT(s) + 0x04u)
#define SK_SLOT_SCORE_SCALE(s) (SK_SLOT(s) + 0x08u)
#define SK_SLOT_K_SCALE(s)    (SK_SLOT(s) + 0x0Cu)
#define SK_SLOT_V_SCALE(s)    (SK_SLOT(s) + 0x10u)
#define SK_SLOT_K_INV_SCALE(s) (SK_SLOT(s) + 0x14u)
#define SK_SLOT_V_INV_SCALE(s) (SK_SLOT(s) + 0x18u)
#define SK_SLOT_COMMIT(s)     (SK_SLOT(s) + 0x1Cu)
#define SK_SLOT_GENERATION(s) (SK_SLOT(s) + 0x20u)

#define SK_SLOT_CFG_HEAD_DIM(code) ((uint32_t)(code) & 0x3u)
#define SK_SLOT_CFG_GROUP(g)       ((((uint32_t)(g) - 1u) & 0xFu) << 4)
#define SK_SLOT_CFG_PAGE(code)     (((uint32_t)(code) & 0x3u) << 8)
#define SK_SLOT_CFG_FP8            (1u << 12)
#define SK_SLOT_CFG_CAUSAL         (1u << 16)
#define SK_HEAD_DIM_64        0u
#define SK_HEAD_DIM_128       1u
#define SK_HEAD_DIM_256       2u
#define SK_PAGE_16            0u
#define SK_PAGE_32            1u
#define SK_PAGE_64            2u

/* Opcodes */
#define SK_OP_ATTENTION       1u
#define SK_OP_COPY            2u
#define SK_OP_COMPRESS        3u
#define SK_OP_INVAL_SEQ       4u
#define SK_OP_INVAL_ALL       5u

/* Status codes */
#define SK_ST_SUCCESS         0u
#define SK_ST_ABORTED         1u
#define SK_ST_STALE_SLOT      2u
#define SK_ST_BAD_DESC        3u
#define SK_ST_INVALID_XLAT    4u
#define SK_ST_FORMAT          5u
#define SK_ST_DECODE          6u
#define SK_ST_BUS             7u
#define SK_ST_RECORD_LOST     8u

/* Page formats */
#define SK_FMT_BF16           0u
#define SK_FMT_FP8            1u
#define SK_FMT_COMPRESSED     2u

/* Attention descriptor (64 bytes) */
typedef struct {
  uint32_t op_slot_gen;   /* [7:0] opcode, [10:8] slot, [31:16] generation */
  uint32_t tag_seq;       /* [15:0] tag, [31:16] sequence */
  uint32_t shape;         /* [7:0] layer, [15:8] KV head, [20:16] qtok, [28:24] new rows */
  uint32_t start;
  uint32_t end;
  uint32_t qpos0;
  uint64_t q_addr;
  uint64_t out_addr;
  uint64_t lse_addr;
  uint64_t bt_addr;
  uint64_t new_addr;
} sk_attention_desc_t;

/* Copy, compress and invalidate descriptor (64 bytes) */
typedef struct {
  uint32_t op_slot_gen;
  uint32_t tag_seq;
  uint32_t reserved2;
  uint32_t src_page;
  uint32_t dst_page;
  uint32_t lines;         /* [11:0] K lines, [27:16] V lines */
  uint32_t reserved[10];
} sk_command_desc_t;

/* Completion record (32 bytes) */
typedef struct {
  uint32_t tag_status;    /* [15:0] tag, [23:16] status, [25:24] queue */
  uint32_t ring_index;    /* [15:0] */
  uint32_t cycles;
  uint32_t result;        /* [1:0] format, [15:4] K lines, [27:16] V lines */
  uint64_t masked_rows;
  uint64_t reserved;
} sk_record_t;

/* Block-table entry */
#define SK_BTE_VALID          (1ull << 0)
#define SK_BTE_FORMAT(f)      (((uint64_t)(f) & 0x3u) << 1)
#define SK_BTE_PAGE(p)        (((uint64_t)(p) & 0xFFFFFFFFull) << 8)
#define SK_BTE_K_LINES(n)     (((uint64_t)(n) & 0xFFFull) << 40)
#define SK_BTE_V_LINES(n)     (((uint64_t)(n) & 0xFFFull) << 52)

#endif
