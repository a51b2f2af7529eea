/* Pyrolusite-RX register map, byte offsets from the block's base address. */
#ifndef PYR_REGS_H
#define PYR_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define PYR_ID                   0x0000u
#define PYR_ID_VALUE             0x50595258u
#define PYR_BUILD                0x0004u
#define PYR_BUILD_ANTENNAS(v)    ((v) & 0xFu)
#define PYR_BUILD_COMBINER       (1u << 4)
#define PYR_BUILD_DMA            (1u << 5)
#define PYR_BUILD_CARRIERS(v)    (((v) >> 8) & 0xFFu)

#define PYR_CTRL                 0x0008u
#define PYR_CTRL_ENABLE          (1u << 0)
#define PYR_CTRL_SOFT_RESET      (1u << 1)
#define PYR_CTRL_TABLE_BANK      (1u << 4)

#define PYR_STATUS               0x000Cu
#define PYR_STATUS_BANK0_IDLE    (1u << 0)
#define PYR_STATUS_BANK1_IDLE    (1u << 1)
#define PYR_STATUS_SOFT_RESET    (1u << 2)
#define PYR_STATUS_ACTIVE_BANK   (1u << 3)
#define PYR_STATUS_STALLED       (1u << 4)
#define PYR_STATUS_ANT_FULL(a)   (1u << (8 + (a))) /* input FIFO of antenna a full */

#define PYR_IRQ_STATUS           0x0010u /* write one to clear */
#define PYR_IRQ_ENABLE           0x0014u
#define PYR_IRQ_DROP             (1u << 0)
#define PYR_IRQ_LATE             (1u << 1)
#define PYR_IRQ_CLIP             (1u << 2)
#define PYR_IRQ_SUPPRESS         (1u << 3)
#define PYR_IRQ_RING_FULL        (1u << 4)
#define PYR_IRQ_DMA_ERROR        (1u << 5)
#define PYR_IRQ_RECORD           (1u << 6)
#define PYR_IRQ_STALL            (1u << 7)

/* Counters saturate and are cleared by a write of any value. */
#define PYR_DROP_COUNT           0x0018u
#define PYR_LATE_COUNT           0x001Cu
#define PYR_CLIP_COUNT           0x0020u
#define PYR_SUPPRESS_COUNT       0x0024u
#define PYR_RECORD_COUNT         0x0028u
#define PYR_STALL_COUNT          0x002Cu

#define PYR_AGC                  0x0040u
#define PYR_AGC_TARGET(x)        ((uint32_t)(x) & 0xFFu)         /* 0.5 dB below full scale */
#define PYR_AGC_STEP(x)          (((uint32_t)(x) & 0xFu) << 8)   /* gain codes per frame */
#define PYR_AGC_ENABLE           (1u << 12)
#define PYR_AGC_FIXED_GAIN(x)    (((uint32_t)(x) & 0x7Fu) << 16)

#define PYR_WINDOW               0x0044u
#define PYR_WINDOW_PRE(x)        ((uint32_t)(x) & 0x1Fu)         /* symbols */
#define PYR_WINDOW_LENGTH(x)     (((uint32_t)(x) & 0xFFu) << 8)  /* symbols, at most 188 */

#define PYR_GUARD                0x0048u                          /* quarter symbols */

#define PYR_SYNC                 0x004Cu
#define PYR_SYNC_NOBURST(x)      ((uint32_t)(x) & 0xFFu)          /* reset 11 */
#define PYR_SYNC_AMBIGUITY(x)    (((uint32_t)(x) & 0xFFu) << 8)   /* far excess / M*, 1/512, reset 112 */
#define PYR_SYNC_LOOP_QUALITY(x) (((uint32_t)(x) & 0xFFu) << 16)  /* 0.25 dB */

#define PYR_TIMING_LOOP          0x0050u
#define PYR_TIMING_GAIN_SHIFT(x) ((uint32_t)(x) & 0xFu)
#define PYR_TIMING_RAMP_MAX(x)   (((uint32_t)(x) & 0xFFu) << 8)  /* 1/256 sample */

#define PYR_COMBINER             0x0054u                          /* lambda Q0.16, 0 is 1.0 */
#define PYR_COMBINER_LAMBDA_MIN  0xE000u                          /* codes 1 to 0xDFFF act as this */
#define PYR_SOFT                 0x0058u                          /* soft-bit scale K */

/* DMA RINGS (MON4) */
#define PYR_RING(r)              (0x0080u + 0x20u * (uint32_t)(r))
#define PYR_RING_BASE_LO         0x00u
#define PYR_RING_BASE_HI         0x04u
#define PYR_RING_CFG             0x08u
#define PYR_RING_CFG_LOG2(x)     ((uint32_t)(x) & 0x1Fu)
#define PYR_RING_CFG_ENABLE      (1u << 31)
#define PYR_RING_HEAD            0x0Cu
#define PYR_RING_TAIL            0x10u
#define PYR_RING_STATUS          0x14u
#define PYR_RING_STATUS_STOPPED  (1u << 0)                        /* write one to clear */
#define PYR_RING_STATUS_FULL     (1u << 1)
#define PYR_RING_DROPS           0x18u
#define PYR_RING_SLOT_BYTES      512u
#define PYR_RING_RECORD_OFFSET   16u

/* PER-CARRIER REGISTERS */
#define PYR_CARRIERS             35u
#define PYR_CARRIER(c)           (0x1000u + 0x40u * (uint32_t)(c))
#define PYR_SET_CTRL             0x00u
#define PYR_SET_CTRL_ENABLE      (1u << 0)
#define PYR_SET_CTRL_ACQ_COUNT(x) (((uint32_t)(x) & 0x7Fu) << 1)  /* estimates */
#define PYR_SET_CTRL_BIN(x)      (((uint32_t)(x) & 0x3Fu) << 8)
#define PYR_SET_CTRL_RING(x)     (((uint32_t)(x) & 0x3u) << 16)
#define PYR_SET_CTRL_KP(x)       (((uint32_t)(x) & 0xFu) << 20)
#define PYR_SET_CTRL_KI(x)       (((uint32_t)(x) & 0xFu) << 24)
#define PYR_SET_CTRL_ACQ_KP(x)   (((uint32_t)(x) & 0xFu) << 28)
#define PYR_SET_NCO              0x04u
#define PYR_SET_FRAME            0x08u
#define PYR_SET_FRAME_OFFSET(x)  ((uint32_t)(x) & 0x1FFFu)       /* quarter symbols */
#define PYR_SET_FRAME_SLOTS(x)   (((uint32_t)(x) & 0xFFu) << 16)
#define PYR_SET_FN               0x0Cu
#define PYR_SET_FN_NUMBER(x)     ((uint32_t)(x) & 0x3FFFFFu)
#define PYR_SET_FN_LOAD          (1u << 31)
#define PYR_COMMIT               0x10u
#define PYR_ACT_CTRL             0x20u
#define PYR_ACT_NCO              0x24u
#define PYR_ACT_FRAME            0x28u
#define PYR_FRAME_NOW            0x2Cu
#define PYR_NCO_NOW              0x30u

/* PROTOTYPE FILTER */
#define PYR_PROTO(k)             (0x2000u + 4u * (uint32_t)(k))   /* k < 768, signed 18 bits */

/* BURST TABLE BANKS */
#define PYR_BANK(b)              (0x8000u + 0x4000u * (uint32_t)(b))
#define PYR_MIDAMBLE(t)          (0x0000u + 4u * (uint32_t)(t))   /* bit k: symbol 1 - 2v */
#define PYR_LAYOUT(f)            (0x0040u + 4u * (uint32_t)(f))
#define PYR_LAYOUT_LEFT_START    0u
#define PYR_LAYOUT_LEFT_LENGTH   1u
#define PYR_LAYOUT_TRAIN_START   2u
#define PYR_LAYOUT_RIGHT_START   3u
#define PYR_LAYOUT_RIGHT_LENGTH  4u
#define PYR_LAYOUT_BURST_LENGTH  5u
#define PYR_LABEL(p)             (0x0080u + 4u * (uint32_t)(p))
#define PYR_NUM_TAPS             0x00C0u
#define PYR_PINV(t, k, n)        (0x2000u + 4u * ((8u * (uint32_t)(t) + (uint32_t)(k)) * 32u + (uint32_t)(n)))

/* RECORD HEADER, 64 BYTES, LITTLE ENDIAN */
struct pyr_record_header {
  uint16_t length;
  uint8_t  version;
  uint8_t  carrier;
  uint32_t frame;
  uint8_t  slot;
  uint8_t  num_taps;
  uint8_t  tsc_modulation;  /* [2:0] TSC, [4] 8PSK, [6:5] ring */
  uint8_t  flags;
  uint8_t  gain;
  uint8_t  training_errors;
  uint16_t clip_count;
  uint32_t sequence;
  uint64_t timestamp;
  uint32_t nco_freq;
  int32_t  freq_error;
  int16_t  timing;          /* 1/256 sample at 2 samples per symbol */
  int16_t  snr;             /* 1/64 dB */
  int16_t  cir;
  int16_t  evm;
  int16_t  power;
  int16_t  noise;
  uint16_t soft_bits;
  uint8_t  reserved[14];
} __attribute__((packed));

#define PYR_FLAG_NO_BURST        (1u << 0)
#define PYR_FLAG_AMBIGUOUS       (1u << 1)
#define PYR_FLAG_CLIPPED         (1u << 2)
#define PYR_FLAG_SETTINGS_CHANGED (1u << 3)
#define PYR_FLAG_LOOPS_UPDATED   (1u << 4)
#define PYR_FLAG_LOW_QUALITY     (1u << 5)
#define PYR_FLAG_STALL           (1u << 6)

/* DMA DESCRIPTOR, FIRST 16 BYTES OF A RING SLOT */
struct pyr_ring_descriptor {
  uint32_t sequence;
  uint16_t length;
  uint16_t flags;
  uint32_t overruns;
  uint32_t reserved;
} __attribute__((packed));

#endif
