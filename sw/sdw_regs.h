/* Sundowner-AOA registers, bank image and result record */

#ifndef SDW_REGS_H
#define SDW_REGS_H

#include <stdint.h>

/* Register offsets */
#define SDW_REG_ID                0x000u
#define SDW_REG_VERSION           0x004u
#define SDW_REG_CTRL              0x008u
#define SDW_REG_ABORT             0x00Cu
#define SDW_REG_STATUS            0x010u
#define SDW_REG_EPOCH             0x014u
#define SDW_REG_IRQ_STATUS        0x018u
#define SDW_REG_IRQ_ENABLE        0x01Cu
#define SDW_REG_LOAD_ADDR_LO      0x020u
#define SDW_REG_LOAD_ADDR_HI      0x024u
#define SDW_REG_LOAD_CTRL         0x028u
#define SDW_REG_COMMIT            0x02Cu
#define SDW_REG_RING_BASE_LO      0x030u
#define SDW_REG_RING_BASE_HI      0x034u
#define SDW_REG_RING_SIZE         0x038u
#define SDW_REG_RING_HEAD         0x03Cu
#define SDW_REG_RING_TAIL         0x040u
#define SDW_REG_RING_WATERMARK    0x044u
#define SDW_REG_RING_FULL_EVENTS  0x048u
#define SDW_REG_RING_STALL_CYCLES 0x04Cu
#define SDW_REG_RING_DROPS        0x050u
#define SDW_REG_BANK_STATUS       0x054u
#define SDW_REG_FORGET_SHIFT      0x060u
#define SDW_REG_MIN_COUNT         0x064u
#define SDW_REG_AGE_LIMIT         0x068u
#define SDW_REG_THRESHOLD         0x06Cu
#define SDW_REG_POWER_MIN         0x070u
#define SDW_REG_OFFSET_MAX        0x074u
#define SDW_REG_COHERENCE_MIN     0x078u
#define SDW_REG_SPREAD_GAIN       0x07Cu
#define SDW_REG_PKT_COUNT         0x080u
#define SDW_REG_REC_COUNT         0x084u
#define SDW_REG_ERR_COUNT         0x088u
#define SDW_REG_TRACK_CTRL        0x090u
#define SDW_REG_TRACK_GATE        0x094u
#define SDW_REG_TRACK_MISSES      0x098u
#define SDW_REG_TRACK_TIMEOUT     0x09Cu
#define SDW_REG_TRACK_DT_MIN      0x0A0u
#define SDW_REG_TRACK_HORIZON     0x0A4u

#define SDW_ID_VALUE      0x53445741u
#define SDW_VERSION_VALUE 0x00010002u

/* CTRL */
#define SDW_CTRL_ENABLE      (1u << 0)
#define SDW_CTRL_DRAIN       (1u << 1)
#define SDW_CTRL_FORCE_ACC   (1u << 2)
#define SDW_CTRL_THRESH_MODE (1u << 3)
#define SDW_CTRL_DROP_MODE   (1u << 4)

/* ABORT */
#define SDW_ABORT_GO (1u << 0)

/* STATUS */
#define SDW_STATUS_ACCEPTING  (1u << 0)
#define SDW_STATUS_DRAINED    (1u << 1)
#define SDW_STATUS_PKT_OPEN   (1u << 2)
#define SDW_STATUS_JOBS_SHIFT 3
#define SDW_STATUS_JOBS_MASK  (7u << SDW_STATUS_JOBS_SHIFT)
#define SDW_STATUS_HOLD       (1u << 6)
#define SDW_STATUS_WRITE_ERR  (1u << 7)
#define SDW_STATUS_RING_FULL  (1u << 8)
#define SDW_STATUS_ABORT_BUSY (1u << 9)

/* IRQ_STATUS and IRQ_ENABLE */
#define SDW_IRQ_WATERMARK   (1u << 0)
#define SDW_IRQ_LOAD_DONE   (1u << 1)
#define SDW_IRQ_LOAD_ERR    (1u << 2)
#define SDW_IRQ_COMMIT_DONE (1u << 3)
#define SDW_IRQ_COMMIT_ERR  (1u << 4)
#define SDW_IRQ_DRAINED     (1u << 5)
#define SDW_IRQ_WRITE_ERR   (1u << 6)
#define SDW_IRQ_DROP        (1u << 7)

/* LOAD_CTRL and COMMIT */
#define SDW_LOAD_CTRL_BANK  (1u << 0)
#define SDW_LOAD_CTRL_START (1u << 1)
#define SDW_COMMIT_BANK     (1u << 0)
#define SDW_BANK_A 0u
#define SDW_BANK_B 1u

/* BANK_STATUS */
#define SDW_BANK_STATUS_STATE_A_SHIFT    0
#define SDW_BANK_STATUS_STATE_B_SHIFT    4
#define SDW_BANK_STATUS_STATE_MASK       7u
#define SDW_BANK_STATUS_ACTIVE_VALID     (1u << 8)
#define SDW_BANK_STATUS_ACTIVE_BANK      (1u << 9)
#define SDW_BANK_STATUS_COMMIT_PENDING   (1u << 10)
#define SDW_BANK_STATUS_COMMIT_BANK      (1u << 11)
#define SDW_BANK_STATUS_LOAD_BUSY        (1u << 12)
#define SDW_BANK_STATUS_LOAD_BANK        (1u << 13)
#define SDW_BANK_STATUS_LOAD_CAUSE_SHIFT 14
#define SDW_BANK_STATUS_LOAD_CAUSE_MASK  (3u << SDW_BANK_STATUS_LOAD_CAUSE_SHIFT)

/* TRACK_CTRL */
#define SDW_TRACK_CTRL_ENABLE      (1u << 0)
#define SDW_TRACK_CTRL_ALPHA_SHIFT 8
#define SDW_TRACK_CTRL_ALPHA_MASK  (0xFFu << SDW_TRACK_CTRL_ALPHA_SHIFT)
#define SDW_TRACK_CTRL_BETA_SHIFT  16
#define SDW_TRACK_CTRL_BETA_MASK   (0xFFu << SDW_TRACK_CTRL_BETA_SHIFT)

/* Other tracking registers */
#define SDW_TRACK_GATE_MASK    0xFFFFu
#define SDW_TRACK_MISSES_MASK  0xFu
#define SDW_TRACK_DT_MIN_MASK  0xFFFFFFu
#define SDW_TRACK_HORIZON_MASK 0xFFFFFFu

enum sdw_bank_state {
  SDW_BANK_FREE = 0,
  SDW_BANK_LOADING = 1,
  SDW_BANK_READY = 2,
  SDW_BANK_ACTIVE = 3,
  SDW_BANK_DRAINING = 4
};

enum sdw_load_cause {
  SDW_LOAD_CAUSE_NONE = 0,
  SDW_LOAD_CAUSE_REFUSED = 1,
  SDW_LOAD_CAUSE_BUS = 2,
  SDW_LOAD_CAUSE_FORMAT = 3
};

/* Register limits and reset values */
#define SDW_RING_LOG2_MAX        20u
#define SDW_FORGET_SHIFT_RESET   3u
#define SDW_MIN_COUNT_RESET      0x0100u
#define SDW_AGE_LIMIT_RESET      0x000F4240u
#define SDW_THRESHOLD_RESET      0x0352u
#define SDW_POWER_MIN_RESET      0x00000100u
#define SDW_OFFSET_MAX_RESET     0x2666u
#define SDW_COHERENCE_MIN_RESET  0x8000u
#define SDW_SPREAD_GAIN_RESET    0x01A0u
#define SDW_TRACK_CTRL_RESET     0x00104000u
#define SDW_TRACK_GATE_RESET     0x1000u
#define SDW_TRACK_MISSES_RESET   3u
#define SDW_TRACK_TIMEOUT_RESET  0x001E8480u
#define SDW_TRACK_DT_MIN_RESET   0x002710u
#define SDW_TRACK_HORIZON_RESET  0x0F4240u

/* Bank image byte offsets */
#define SDW_IMG_CTRL_OFS  0x000u
#define SDW_IMG_GEOM_OFS  0x008u
#define SDW_IMG_SUB_OFS   0x028u
#define SDW_IMG_SCALE_OFS 0x040u
#define SDW_IMG_MAP_OFS   0x0C0u
#define SDW_IMG_CAL_OFS   0x100u
#define SDW_IMG_BYTES     0x1100u

/* Dual image: the polarization 1 calibration table follows the single image */
#define SDW_IMG_CAL1_OFS      0x1100u
#define SDW_IMG_DUAL_BYTES    0x2100u
#define SDW_IMG_BEATS         (SDW_IMG_BYTES / 8u)
#define SDW_IMG_DUAL_BEATS    (SDW_IMG_DUAL_BYTES / 8u)

/* Image control word */
#define SDW_IMG_SWEEPS_SHIFT   0
#define SDW_IMG_SWEEPS_MASK    0xFu
#define SDW_IMG_EL_STEPS_SHIFT 8
#define SDW_IMG_EL_STEPS_MASK  0x1Fu
#define SDW_IMG_REF_ANT_SHIFT  16
#define SDW_IMG_REF_ANT_MASK   0x1Fu
#define SDW_IMG_SMOOTH         (1u << 24)
#define SDW_IMG_DUAL           (1u << 25)
#define SDW_IMG_MAP_VALID      0x80u
#define SDW_IMG_MAP_POL        0x10u
#define SDW_IMG_MAP_ELEM_MASK  0x0Fu

/* Calibration entry of a port: table of polarization pol, then 16 * channel + element */
#define SDW_CAL_ENTRY(pol, channel, elem) (1024u * (pol) + 16u * (channel) + (elem))

/* Bank image as laid out in memory, little-endian */
struct sdw_image {
  uint64_t control;
  struct {
    int16_t x;
    int16_t y;
  } geometry[8];
  struct {
    int16_t x;
    int16_t y;
  } sub_geometry[4];
  uint8_t reserved0[8];
  uint16_t scale[64];
  uint8_t map[32];
  uint8_t reserved1[32];
  struct {
    int16_t i;
    int16_t q;
  } calibration[64 * 16];
};

/* Dual image: the single image, then the polarization 1 table; DUAL set in control */
struct sdw_dual_image {
  struct sdw_image single;
  struct {
    int16_t i;
    int16_t q;
  } calibration1[64 * 16];
};

/* Record status codes */
enum sdw_status {
  SDW_ST_OK = 0x00,
  SDW_ST_NO_SOURCE = 0x01,
  SDW_ST_ACCUMULATED = 0x02,
  SDW_ST_ABORTED = 0x03,
  SDW_ST_ERR_HEADER = 0x10,
  SDW_ST_ERR_LENGTH = 0x11,
  SDW_ST_ERR_TRUNC = 0x12,
  SDW_ST_ERR_ANTENNA = 0x13,
  SDW_ST_ERR_SAT = 0x20,
  SDW_ST_ERR_POWER = 0x21,
  SDW_ST_ERR_OFFSET = 0x22,
  SDW_ST_ERR_COHERE = 0x23
};

/* Result record, eight 64-bit beats */
#define SDW_RECORD_BYTES 64u

#define SDW_REC_SEQ(w0)         ((uint16_t)((w0) & 0xFFFFu))
#define SDW_REC_STATUS(w0)      ((uint8_t)(((w0) >> 16) & 0xFFu))
#define SDW_REC_N_SRC(w0)       ((unsigned)(((w0) >> 24) & 0x3u))
#define SDW_REC_N_SNAP(w0)      ((unsigned)(((w0) >> 26) & 0x7u))
#define SDW_REC_CTX_RESTART(w0) ((unsigned)(((w0) >> 29) & 0x1u))
#define SDW_REC_CTX_WRITTEN(w0) ((unsigned)(((w0) >> 30) & 0x1u))
#define SDW_REC_BANK(w0)        ((unsigned)(((w0) >> 31) & 0x1u))
#define SDW_REC_EPOCH(w0)       ((uint16_t)(((w0) >> 32) & 0xFFFFu))
#define SDW_REC_CHANNEL(w0)     ((unsigned)(((w0) >> 48) & 0x3Fu))
#define SDW_REC_CTE_LEN(w0)     ((unsigned)(((w0) >> 54) & 0x1Fu))
#define SDW_REC_SLOT_2US(w0)    ((unsigned)(((w0) >> 59) & 0x1u))
#define SDW_REC_CTX_LOOKUP(w0)  ((unsigned)(((w0) >> 60) & 0x1u))
#define SDW_REC_DUAL(w0)        ((unsigned)(((w0) >> 61) & 0x1u))
#define SDW_REC_REF_OUTSIDE(w0) ((unsigned)(((w0) >> 62) & 0x1u))

#define SDW_REC_DEV_ADDR(w1)    ((w1) & 0xFFFFFFFFFFFFull)
#define SDW_REC_OFFSET_STEP(w1) ((int16_t)(((w1) >> 48) & 0xFFFFu))

#define SDW_REC_TIMESTAMP(w2)   ((uint32_t)((w2) & 0xFFFFFFFFu))
#define SDW_REC_COUNT(w2)       ((uint16_t)(((w2) >> 32) & 0xFFFFu))

#define SDW_REC_PEAK_AZ(wp)     ((unsigned)((wp) & 0xFFFu))
#define SDW_REC_PEAK_EL(wp)     ((unsigned)(((wp) >> 16) & 0x3FFu))
#define SDW_REC_PEAK_COST(wp)   ((uint32_t)((wp) >> 32))

#define SDW_REC_LOG2_LMAX(w6)   ((int16_t)((w6) & 0xFFFFu))
#define SDW_REC_LOG2_LNEXT(w6)  ((int16_t)(((w6) >> 16) & 0xFFFFu))
#define SDW_REC_LOG2_NOISE(w6)  ((int16_t)(((w6) >> 32) & 0xFFFFu))
#define SDW_REC_MDL_MARGIN(w6)  ((int16_t)(((w6) >> 48) & 0xFFFFu))

/* Beat 7: the track of the tag, zero in a record that takes no part in tracking */
#define SDW_REC_TRK_AZ(w7)       ((unsigned)((w7) & 0xFFFu))
#define SDW_REC_TRK_EL(w7)       ((unsigned)(((w7) >> 16) & 0x3FFu))
#define SDW_REC_TRK_STATE(w7)    ((unsigned)(((w7) >> 26) & 0x3u))
#define SDW_REC_TRK_PEAK(w7)     ((unsigned)(((w7) >> 28) & 0x3u))
#define SDW_REC_TRK_UPDATES(w7)  ((unsigned)(((w7) >> 32) & 0xFFu))
#define SDW_REC_TRK_RESIDUAL(w7) ((uint16_t)(((w7) >> 48) & 0xFFFFu))

enum sdw_track_state {
  SDW_TRK_NONE = 0,
  SDW_TRK_NEW = 1,
  SDW_TRK_UPDATED = 2,
  SDW_TRK_COASTED = 3
};

struct sdw_record {
  uint64_t word[8];
};

#define SDW_REC_PEAK_WORD(k) (3 + (k))

#endif /* SDW_REGS_H */
