/* Fathom-SCL register map and memory formats for software. */
#ifndef FTH_REGS_H
#define FTH_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define FTH_ID              0x000u
#define FTH_VERSION         0x004u
#define FTH_CTRL            0x008u
#define FTH_CMD             0x00Cu
#define FTH_STATUS          0x010u
#define FTH_ENGINE_EN       0x014u
#define FTH_ENGINE_STATE    0x018u
#define FTH_RESTART_CFG     0x01Cu
#define FTH_WDOG_CFG        0x020u
#define FTH_SDR_BASE_LO     0x040u
#define FTH_SDR_BASE_HI     0x044u
#define FTH_SDR_SIZE        0x048u
#define FTH_SDR_PROD        0x04Cu
#define FTH_SDR_CONS        0x050u
#define FTH_SRCH_SEQ        0x054u
#define FTH_SSR_BASE_LO     0x060u
#define FTH_SSR_BASE_HI     0x064u
#define FTH_SSR_SIZE        0x068u
#define FTH_SSR_PROD        0x06Cu
#define FTH_SSR_CONS        0x070u
#define FTH_EDR_BASE_LO     0x080u
#define FTH_EDR_BASE_HI     0x084u
#define FTH_EDR_SIZE        0x088u
#define FTH_EDR_PROD        0x08Cu
#define FTH_EDR_CONS        0x090u
#define FTH_ESR_BASE_LO     0x0A0u
#define FTH_ESR_BASE_HI     0x0A4u
#define FTH_ESR_SIZE        0x0A8u
#define FTH_ESR_PROD        0x0ACu
#define FTH_ESR_CONS        0x0B0u
#define FTH_THR_AL(code)    (0x0C0u + 4u * (uint32_t)(code))
#define FTH_IRQ_STATUS      0x0E0u
#define FTH_IRQ_ENABLE      0x0E4u
#define FTH_COAL_COUNT      0x0E8u
#define FTH_COAL_TIMER      0x0ECu
#define FTH_CNT_ECC_CORR    0x100u
#define FTH_CNT_ECC_UNCORR  0x104u
#define FTH_CNT_AXI_ERR     0x108u
#define FTH_CNT_WDOG        0x10Cu
#define FTH_CNT_LLR_DROP    0x110u
#define FTH_CNT_LLR_ERR     0x114u
#define FTH_CNT_RESTART     0x118u
#define FTH_CNT_LOG_DROP    0x11Cu
#define FTH_CNT_UNC_LLR     0x120u
#define FTH_CNT_UNC_STAGE   0x124u
#define FTH_CNT_UNC_BITS    0x128u
#define FTH_CNT_UNC_CRC     0x12Cu
#define FTH_CNT_UNC_PROG    0x130u
#define FTH_CNT_UNC_DMA     0x134u
#define FTH_CNT_UNC_ENC     0x138u
#define FTH_CNT_UNC_LOG     0x13Cu
#define FTH_ERRLOG_STAT     0x140u
#define FTH_ERRLOG_DATA(i)  (0x144u + 4u * (uint32_t)(i))
#define FTH_ERRLOG_POP      0x158u

/* REGISTER FIELDS */
#define FTH_ID_VALUE            0x46534C31u
#define FTH_VERSION_VALUE       0x00010000u
#define FTH_VERSION_MAJOR(v)    (((v) >> 16) & 0xFFFFu)
#define FTH_VERSION_MINOR(v)    ((v) & 0xFFFFu)
#define FTH_CTRL_SRCH_EN        (1u << 0)
#define FTH_CTRL_ENC_EN         (1u << 1)
#define FTH_CMD_SRCH_ABORT      (1u << 0)
#define FTH_CMD_ENC_ABORT       (1u << 1)
#define FTH_STATUS_SCRUB_BUSY   (1u << 0)
#define FTH_STATUS_SRCH_IDLE    (1u << 1)
#define FTH_STATUS_ENC_IDLE     (1u << 2)
#define FTH_STATUS_OPEN(v)      (((v) >> 4) & 0x3u)
#define FTH_IRQ_SRCH_DONE       (1u << 0)
#define FTH_IRQ_ENC_DONE        (1u << 1)
#define FTH_IRQ_ERROR           (1u << 2)
#define FTH_ERRLOG_COUNT(v)     ((v) & 0x1Fu)
#define FTH_ERRLOG_HELD         (1u << 8)
#define FTH_ENGINE_EN_MASK      0xFu
#define FTH_ENGINE_BUSY(v)      ((v) & 0xFu)
#define FTH_ENGINE_QUAR(v)      (((v) >> 8) & 0xFu)
#define FTH_RESTART_LIMIT(v)    ((v) & 0xFFu)
#define FTH_GOOD_CLEAR(v)       (((v) >> 16) & 0xFFu)
#define FTH_RESTART_CFG_VALUE(limit, good) \
  ((((uint32_t)(limit)) & 0xFFu) | ((((uint32_t)(good)) & 0xFFu) << 16))
#define FTH_WDOG_BASE(v)        ((v) & 0xFFFFu)
#define FTH_WDOG_SCALE(v)       (((v) >> 16) & 0xFFu)
#define FTH_WDOG_CFG_VALUE(base, scale) \
  ((((uint32_t)(base)) & 0xFFFFu) | ((((uint32_t)(scale)) & 0xFFu) << 16))
#define FTH_RING_BASE_LO_MASK   0xFFFFFFF0u
#define FTH_RING_BASE_HI_MASK   0xFFu
#define FTH_RING_SIZE_MASK      0xFu
#define FTH_RING_INDEX_MASK     0xFFu
#define FTH_SRCH_SEQ_MASK       0xFFFFu
#define FTH_THR_MASK            0xFFFu
#define FTH_COAL_COUNT_MASK     0xFFu
#define FTH_COAL_TIMER_MASK     0xFFFFu
#define FTH_ERRLOG_POP_BIT      (1u << 0)

/* RESET VALUES OTHER THAN ZERO */
#define FTH_STATUS_RESET        0x7u  /* SCRUB_BUSY clears when the scrub ends */
#define FTH_ENGINE_EN_RESET     0xFu
#define FTH_RESTART_CFG_RESET   0x00100004u
#define FTH_WDOG_CFG_RESET      0x00040100u
#define FTH_COAL_COUNT_RESET    1u
#define FTH_THR_SHIPPED         0xFFFu  /* reset value of every THR_AL register */

/* AGGREGATION LEVEL CODES */
enum fth_al { FTH_AL1 = 0, FTH_AL2 = 1, FTH_AL4 = 2, FTH_AL8 = 3, FTH_AL16 = 4 };

/* HYPOTHESIS OUTCOMES */
enum fth_hyp_code {
  FTH_HYP_DETECTED = 0,
  FTH_HYP_CRC_FAIL = 1,
  FTH_HYP_EARLY_STOP = 2,
  FTH_HYP_THRESHOLD = 3,
  FTH_HYP_SKIPPED = 4,
  FTH_HYP_ABORTED = 5,
  FTH_HYP_LLR_ERROR = 6,
  FTH_HYP_MEM_ERROR = 7,
  FTH_HYP_ENGINE_ERROR = 8,
  FTH_HYP_PROG_ERROR = 9
};

/* JOB CODES */
enum fth_job_code {
  FTH_JOB_OK = 0,
  FTH_JOB_HYP_ERRORS = 1,
  FTH_JOB_ILLEGAL = 2,
  FTH_JOB_AXI_ERROR = 3,
  FTH_JOB_ABORTED = 4,
  FTH_JOB_DEADLINE = 5,
  FTH_JOB_MEM_ERROR = 6
};

/* SEARCH BATCH DESCRIPTOR, 64 bytes at BASE + 64 * index */
struct fth_search_desc {
  uint8_t cand_count;      /* 6:0 count, 7 candidate early termination */
  uint8_t size_valid;      /* 3:0 */
  uint8_t rnti_valid;
  uint8_t reserved0;
  uint32_t deadline;
  uint8_t size_a[4];
  uint8_t size_rnti_mask[4];
  uint16_t rnti[8];
  uint64_t cand_addr;
  uint64_t result_addr;
  uint8_t reserved1[16];
};

#define FTH_CAND_ENTRY(al, cce, sizes) \
  ((uint16_t)(((al) & 0x7u) | (((cce) & 0x7Fu) << 3) | (((sizes) & 0xFu) << 10)))

/* ENCODE DESCRIPTOR, 32 bytes at BASE + 32 * index */
struct fth_encode_desc {
  uint16_t a;              /* 9:0 */
  uint8_t tag;
  uint8_t reserved0;
  uint16_t e;              /* 13:0 */
  uint16_t reserved1;
  uint64_t payload_addr;
  uint8_t reserved2[16];
};

/* STATUS ENTRY, 16 bytes, cycle count in word 2 */
#define FTH_STATUS_BYTES         16u
#define FTH_STATUS_INDEX(w0)     ((w0) & 0xFFu)
#define FTH_STATUS_PHASE(w0)     (((w0) >> 8) & 0x1u)
#define FTH_STATUS_TYPE(w0)      (((w0) >> 9) & 0x1u)
#define FTH_STATUS_CODE(w0)      (((w0) >> 10) & 0xFu)
#define FTH_STATUS_DETECT(w0)    (((w0) >> 16) & 0x7Fu)
#define FTH_STATUS_ERRORS(w0)    (((w0) >> 24) & 0x7Fu)
#define FTH_STATUS_SEQ(w1)       ((w1) & 0xFFFFu)
#define FTH_STATUS_TAG(w1)       ((w1) & 0xFFu)
#define FTH_JOB_SEARCH           0u
#define FTH_JOB_ENCODE           1u

/* RESULT RECORD, 32 bytes at result_addr + 32 * hypothesis */
#define FTH_RESULT_BYTES         32u
#define FTH_SUMMARY_OFFSET       2048u
#define FTH_RESULT_CODE(w0)      ((w0) & 0xFu)
#define FTH_RESULT_CORR(w0)      (((w0) >> 4) & 0x1u)
#define FTH_RESULT_HYP(w0)       (((w0) >> 8) & 0x3Fu)
#define FTH_RESULT_CAND(w0)      (((w0) >> 14) & 0x3Fu)
#define FTH_RESULT_SIZE(w0)      (((w0) >> 20) & 0x3u)
#define FTH_RESULT_AL(w0)        (((w0) >> 22) & 0x7u)
#define FTH_RESULT_RNTI(w0)      (((w0) >> 25) & 0x7u)
#define FTH_RESULT_A(w1)         ((w1) & 0xFFu)
#define FTH_RESULT_METRIC(w1)    (((w1) >> 8) & 0xFFFu)

/* RANKED SUMMARY at result_addr + 2048, entries from beat 1 */
#define FTH_SUMMARY_DETECT(w0)   ((w0) & 0x7Fu)
#define FTH_SUMMARY_HYPS(w0)     (((w0) >> 8) & 0x7Fu)
#define FTH_SUMMARY_SEQ(w0)      (((w0) >> 16) & 0xFFFFu)
#define FTH_SUMMARY_ENTRY_HYP(v)     ((v) & 0x3Fu)
#define FTH_SUMMARY_ENTRY_DUP(v)     (((v) >> 6) & 0x1u)
#define FTH_SUMMARY_ENTRY_METRIC(v)  (((v) >> 8) & 0xFFFu)
#define FTH_SUMMARY_ENTRY_RNTI(v)    (((v) >> 20) & 0x7u)

/* ERROR LOG, ERRLOG_DATA0 */
enum fth_log_kind {
  FTH_LOG_ECC = 1,
  FTH_LOG_WDOG = 2,
  FTH_LOG_AXI = 3,
  FTH_LOG_LLR = 4,
  FTH_LOG_STATUS = 5
};

#define FTH_LOG_KIND(d0)         ((d0) & 0xFu)
#define FTH_LOG_ENGINE(d0)       (((d0) >> 4) & 0x3u)
#define FTH_LOG_HYP(d0)          (((d0) >> 6) & 0x3Fu)
#define FTH_LOG_SLOT(d0)         (((d0) >> 12) & 0x1u)
#define FTH_LOG_SEQ(d0)          (((d0) >> 16) & 0xFFFFu)

#endif /* FTH_REGS_H */
