/* Saraburi-TDMR register map */
#ifndef SBR_REGS_H
#define SBR_REGS_H

#include <stdint.h>

/* Register offsets from the block base */
#define SBR_CTRL            0x0000u
#define SBR_AXI_CFG         0x0004u
#define SBR_CAPTURE_ADDR_LO 0x0008u
#define SBR_CAPTURE_ADDR_HI 0x000Cu
#define SBR_CAPTURE_BEATS   0x0010u
#define SBR_READER_FAIL     0x0014u
#define SBR_BLOCK_STATUS    0x0018u
#define SBR_IRQ_STATUS      0x0020u
#define SBR_IRQ_ENABLE      0x0024u
#define SBR_IRQ_CLEAR       0x0028u
#define SBR_CAPTURE_CFG     0x0030u
#define SBR_CAPTURE_STATUS  0x0034u
#define SBR_CAPTURE_WRITTEN 0x0038u
#define SBR_CMD_WORD(n)     (0x0040u + 4u * (n))
#define SBR_CMD_PUSH        0x0050u
#define SBR_CMD_DROPPED     0x0054u
#define SBR_RETRY           0x0060u
#define SBR_STATUS_WORD(n)  (0x0080u + 4u * (n))
#define SBR_STATUS_POP      0x0098u
#define SBR_ERR_COUNT(e)    (0x00C0u + 4u * (e))
#define SBR_ZONE(z, w)      (0x2000u + 0x400u * (z) + 4u * (w))

#define SBR_CMD_WORDS    4u
#define SBR_STATUS_WORDS 6u
#define SBR_NUM_ZONES    8u
#define SBR_ZONE_WORDS   256u
#define SBR_ZONE_USED    160u
#define SBR_CMD_DEPTH    8u
#define SBR_STATUS_DEPTH 8u

/* Field helpers: value v placed at bit offset o with width w */
#define SBR_FIELD(v, o, w) ((((uint32_t)(v)) & ((1u << (w)) - 1u)) << (o))
#define SBR_GET(r, o, w)   ((((uint32_t)(r)) >> (o)) & ((1u << (w)) - 1u))

/* CTRL */
#define SBR_CTRL_ENABLE         (1u << 0)
#define SBR_CTRL_SOFT_RESET     (1u << 1)
#define SBR_CTRL_CAPTURE_ENABLE (1u << 2)

/* AXI_CFG */
#define SBR_AXI_CFG_CACHE(v)       SBR_FIELD(v, 0, 4)
#define SBR_AXI_CFG_PROT(v)        SBR_FIELD(v, 4, 3)
#define SBR_AXI_CFG_OUTSTANDING(v) SBR_FIELD(v, 8, 4)

/* CAPTURE_CFG, start is a signed step relative to data bit 0 */
#define SBR_CAPTURE_SRC_ADC 0u
#define SBR_CAPTURE_SRC_FE  1u
#define SBR_CAPTURE_SRC_EQ  2u
#define SBR_CAPTURE_CFG_SOURCE(v) SBR_FIELD(v, 0, 2)
#define SBR_CAPTURE_CFG_TRACK(v)  SBR_FIELD(v, 4, 2)
#define SBR_CAPTURE_CFG_START(v)  SBR_FIELD((uint32_t)(int32_t)(v), 16, 16)

/* CAPTURE_STATUS and CAPTURE_WRITTEN */
#define SBR_CAPTURE_STATUS_BUSY      (1u << 0)
#define SBR_CAPTURE_STATUS_DONE      (1u << 1)
#define SBR_CAPTURE_STATUS_OVERRUN   (1u << 2)
#define SBR_CAPTURE_STATUS_ABORTED   (1u << 3)
#define SBR_CAPTURE_STATUS_VALID     (1u << 4)
#define SBR_CAPTURE_STATUS_ERRORS(r) SBR_GET(r, 8, 8)
#define SBR_CAPTURE_STATUS_TAG(r)    SBR_GET(r, 16, 8)
#define SBR_CAPTURE_STATUS_EPOCH(r)  SBR_GET(r, 24, 2)
#define SBR_CAPTURE_WRITTEN_BEATS(r) SBR_GET(r, 0, 16)

/* BLOCK_STATUS */
#define SBR_BLOCK_STATUS_BUSY          (1u << 0)
#define SBR_BLOCK_STATUS_EPOCH(r)      SBR_GET(r, 2, 2)
#define SBR_BLOCK_STATUS_CMD_LEVEL(r)  SBR_GET(r, 4, 4)
#define SBR_BLOCK_STATUS_STAT_LEVEL(r) SBR_GET(r, 8, 4)
#define SBR_BLOCK_STATUS_PREPARED      (1u << 12)
#define SBR_BLOCK_STATUS_PREPARING     (1u << 13)
#define SBR_BLOCK_STATUS_RETRY_PENDING (1u << 14)

/* IRQ_STATUS, IRQ_ENABLE and IRQ_CLEAR */
#define SBR_IRQ_STATUS_AVAILABLE (1u << 0)
#define SBR_IRQ_EVENT(e)         (1u << (1 + (e)))
#define SBR_IRQ_RESET_DONE       (1u << 9)
#define SBR_IRQ_CMD_RANGE        (1u << 10)
#define SBR_IRQ_RETRY_RANGE      (1u << 11)

/* Event numbers, for SBR_IRQ_EVENT and SBR_ERR_COUNT */
#define SBR_EV_CMD_EMPTY    0u
#define SBR_EV_SYNC_FAIL    1u
#define SBR_EV_ABORT        2u
#define SBR_EV_OVERFLOW     3u
#define SBR_EV_NBR_ERROR    4u
#define SBR_EV_APR_DISCARD  5u
#define SBR_EV_RETRY_REJECT 6u
#define SBR_EV_READER_FAIL  7u
#define SBR_NUM_EVENTS      8u

/* Modes */
#define SBR_MODE_ONE   0u
#define SBR_MODE_TWO   1u
#define SBR_MODE_THREE 2u

/* CMD_WORD0 */
#define SBR_CMD0_TAG(v)        SBR_FIELD(v, 0, 8)
#define SBR_CMD0_ZONE(v)       SBR_FIELD(v, 8, 3)
#define SBR_CMD0_MODE(v)       SBR_FIELD(v, 12, 2)
#define SBR_CMD0_ITERATIONS(v) SBR_FIELD(v, 16, 2)
#define SBR_CMD0_HOLD          (1u << 20)
#define SBR_CMD0_NBR_ENABLE    (1u << 21)
#define SBR_CMD0_CAPTURE       (1u << 22)
#define SBR_CMD0_LLR_SCALE(v)  SBR_FIELD(v, 24, 4)

/* CMD_WORD1 to CMD_WORD3 */
#define SBR_CMD1_DATA_LEN(v)    SBR_FIELD(v, 0, 16)
#define SBR_CMD2_NBR_ADDR_LO(a) ((uint32_t)(a))
#define SBR_CMD3_NBR_ADDR_HI(a) SBR_FIELD((uint64_t)(a) >> 32, 0, 8)

/* Ranges that CMD_PUSH checks, nbr_addr only with SBR_CMD0_NBR_ENABLE */
#define SBR_DATA_LEN_MIN   16u
#define SBR_DATA_LEN_MAX   36864u
#define SBR_DATA_LEN_ALIGN 16u
#define SBR_NBR_ADDR_ALIGN 16u

/* RETRY */
#define SBR_RETRY_TAG(v)       SBR_FIELD(v, 0, 8)
#define SBR_RETRY_MODE(v)      SBR_FIELD(v, 8, 2)
#define SBR_RETRY_LLR_SCALE(v) SBR_FIELD(v, 12, 4)
#define SBR_RETRY_RELEASE_HOLD (1u << 16)
#define SBR_RETRY_APRIORI      (1u << 17)

/* Retry policy actions, for SBR_Z9_RETRY_ACTION */
#define SBR_RETRY_ACT_COMMANDED 0u
#define SBR_RETRY_ACT_THREE     1u
#define SBR_RETRY_ACT_SCALE     2u
#define SBR_RETRY_ACT_APRIORI   3u

/* STATUS_WORD0 */
#define SBR_ST0_TAG(r)             SBR_GET(r, 0, 8)
#define SBR_ST0_EPOCH(r)           SBR_GET(r, 8, 2)
#define SBR_ST0_PASS(r)            SBR_GET(r, 10, 2)
#define SBR_ST0_ITERATION(r)       SBR_GET(r, 12, 2)
#define SBR_ST0_SYNC_FAIL          (1u << 16)
#define SBR_ST0_ABORT_LOCK         (1u << 17)
#define SBR_ST0_ABORT_SERVO        (1u << 18)
#define SBR_ST0_ABORT_OVERFLOW     (1u << 19)
#define SBR_ST0_ABORT_READ_GATE    (1u << 20)
#define SBR_ST0_NBR_IN_TIME        (1u << 21)
#define SBR_ST0_CAPTURE_DONE       (1u << 22)
#define SBR_ST0_CAPTURE_ERROR      (1u << 23)
#define SBR_ST0_CAPTURE_OVERRUN    (1u << 27)
#define SBR_ST0_SYNC_MISS(r)       SBR_GET(r, 24, 3)
#define SBR_ST0_READER_FAILED(r)   SBR_GET(r, 28, 3)

/* STATUS_WORD1 to STATUS_WORD5 */
#define SBR_ST1_END_STEP(r)       SBR_GET(r, 0, 16)
#define SBR_ST1_SYNC_OFFSET(r)    SBR_GET(r, 16, 12)
#define SBR_ST2_ERASED_STEPS(r)   SBR_GET(r, 0, 16)
#define SBR_ST2_DEFECT_EVENTS(r)  SBR_GET(r, 16, 8)
#define SBR_ST2_SYNC_RETRIES(r)   SBR_GET(r, 24, 8)
#define SBR_ST3_NBR_ERROR_BITS(r) SBR_GET(r, 0, 16)
#define SBR_ST3_QUALITY(r)        SBR_GET(r, 16, 16)
#define SBR_ST4_MSE0(r)           SBR_GET(r, 0, 16)
#define SBR_ST4_MSE1(r)           SBR_GET(r, 16, 16)
#define SBR_ST5_MSE2(r)           SBR_GET(r, 0, 16)
#define SBR_ST5_CAPTURE_ERRORS(r) SBR_GET(r, 16, 8)

/* Zone table words */
#define SBR_ZW_PREAMBLE     0u  /* preamble_len 11:0, sync_threshold 27:16, sync_retry_limit 31:28 */
#define SBR_ZW_SYNC_PATTERN 1u
#define SBR_ZW_SYNC         2u  /* sync_len 5:0, sync_tolerance 11:8, sync_window 27:16 */
#define SBR_ZW_SHAPING      3u  /* postamble_len 7:0, dc_shift 11:8, agc_shift 15:12, agc_target 25:16 */
#define SBR_ZW_DELAY        4u  /* delay_int[r] 4r+3:4r, delay_frac[r] 4r+19:4r+16 */
#define SBR_ZW_LOOP_SHIFTS  5u  /* timing_kp 3:0, timing_ki 7:4, lms 11:8, var 15:12 */
#define SBR_ZW_LOCK         6u  /* lol_threshold 11:0, lol_count 23:16 */
#define SBR_ZW_DEFECT       7u  /* ta_threshold 11:0, dropout_threshold 25:16, ta_adc_threshold 31:26 */
#define SBR_ZW_ERASE        8u  /* dropout_len 7:0, erase_pre 15:8, erase_post 23:16 */
#define SBR_ZW_FAIL_LEN     9u  /* fail_len 15:0 */
/* Retry policy in zone words 8 and 9 */
#define SBR_Z8_RETRIES(v)         SBR_FIELD(v, 24, 2)
#define SBR_Z8_RETRY_KEEP         (1u << 26)
#define SBR_Z9_RETRY_ACTION(n, v) SBR_FIELD(v, 16 + 2u * (n), 2)
#define SBR_Z9_RETRY_SCALE(v)     SBR_FIELD(v, 24, 4)
#define SBR_ZW_TARGET_OWN(t) (10u + (t))  /* tap j in bits 8j+7:8j */
#define SBR_ZW_TARGET_ITI(t) (13u + (t))  /* tap j in bits 8j+7:8j, var_floor 31:24 */
#define SBR_ZITI_VAR_FLOOR(v) SBR_FIELD(v, 24, 8)
/* Seed coefficient k of set s, track t, reader r: word and bit offset */
#define SBR_ZW_SEED(s, t, r, k) (16u + 4u * (9u * (s) + 3u * (t) + (r)) + (k) / 2u)
#define SBR_ZB_SEED(k)          (16u * ((k) % 2u))

#endif
