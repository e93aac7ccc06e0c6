/* Register map of the Dunhuang-MIMO channel estimator */
#ifndef DH_EST_REGS_H
#define DH_EST_REGS_H

/* Addresses (byte offsets of 32-bit registers) */
#define DH_EST_REG_ID             0x000u
#define DH_EST_REG_VERSION        0x004u
#define DH_EST_REG_BUILD          0x008u
#define DH_EST_REG_CTRL           0x00Cu
#define DH_EST_REG_CMD            0x010u
#define DH_EST_REG_TAPS           0x014u
#define DH_EST_REG_NOISE_VAR      0x018u
#define DH_EST_REG_PILOT_SIGNS    0x01Cu
#define DH_EST_REG_PILOT_CFG      0x020u
#define DH_EST_REG_LOOP_GAIN      0x024u
#define DH_EST_REG_COMMIT_TIMEOUT 0x028u
#define DH_EST_REG_TMAP_INDEX     0x02Cu
#define DH_EST_REG_TMAP_DATA      0x030u
#define DH_EST_REG_TMAP_COUNT     0x034u
#define DH_EST_REG_STATUS         0x038u
#define DH_EST_REG_IRQ_ENABLE     0x03Cu
#define DH_EST_REG_SETS           0x040u
#define DH_EST_REG_SYMBOLS        0x044u
#define DH_EST_REG_DROPPED        0x048u
#define DH_EST_REG_BAD_PACKETS    0x04Cu
#define DH_EST_REG_TIMEOUTS       0x050u
#define DH_EST_REG_NO_TRAINED     0x054u
#define DH_EST_REG_SATURATION     0x058u
#define DH_EST_REG_NO_PILOT       0x05Cu
#define DH_EST_REG_LAST_NOISE     0x060u
#define DH_EST_REG_LAST_PHASE     0x064u
#define DH_EST_REG_LAST_SLOPE     0x068u

/* Read-only and reset values */
#define DH_EST_ID_VALUE             0x44484531u
#define DH_EST_VERSION_VALUE        0x00000001u
#define DH_EST_VERSION_MAJOR(v)     (((v) >> 16) & 0xFFFFu)
#define DH_EST_VERSION_MINOR(v)     ((v) & 0xFFFFu)
#define DH_EST_CTRL_RESET           0x1Du
#define DH_EST_TAPS_RESET           0x01020304u
#define DH_EST_NOISE_VAR_RESET      0x0100u
#define DH_EST_PILOT_SIGNS_RESET    0x0u
/* PILOT_CFG resets to offset 4 with w the first column of P, which depends on the build */
#define DH_EST_PILOT_CFG_RESET_2X2  0x00000004u
#define DH_EST_PILOT_CFG_RESET_4X4  0x00080004u
#define DH_EST_PILOT_CFG_RESET_8X8  0x00880004u
#define DH_EST_LOOP_GAIN_RESET      0x0202u
#define DH_EST_COMMIT_TIMEOUT_RESET 256u

/* BUILD fields */
#define DH_EST_BUILD_N_ANT(v)   ((v) & 0xFu)
#define DH_EST_BUILD_N_SLOTS(v) (((v) >> 8) & 0xFFu)
#define DH_EST_BUILD_N_TONES(v) (((v) >> 16) & 0xFFFFu)

/* CTRL bits */
#define DH_EST_CTRL_SMOOTH       (1u << 0)
#define DH_EST_CTRL_NOISE_REG    (1u << 1)
#define DH_EST_CTRL_SLOPE        (1u << 2)
#define DH_EST_CTRL_PILOT_ROTATE (1u << 3)
#define DH_EST_CTRL_POLARITY     (1u << 4)
#define DH_EST_CTRL_MASK         0x1Fu

/* CMD bits, write only */
#define DH_EST_CMD_CLOSE (1u << 0)

/* TAPS: unsigned c0 to c3, one byte each; all four zero is refused */
#define DH_EST_TAPS(c0, c1, c2, c3) \
  (((c0) & 0xFFu) | (((c1) & 0xFFu) << 8) | (((c2) & 0xFFu) << 16) | (((c3) & 0xFFu) << 24))
#define DH_EST_TAP(v, i) (((v) >> (8u * (i))) & 0xFFu)

#define DH_EST_NOISE_VAR_MASK   0xFFFFu
#define DH_EST_PILOT_SIGNS_MASK 0xFFFFu

/* PILOT_CFG: polarity offset z (127 is refused) and per-stream signs w */
#define DH_EST_PILOT_OFFSET_MASK      0x7Fu
#define DH_EST_PILOT_OFFSET_MAX       126u
#define DH_EST_PILOT_STREAM_SHIFT     16u
#define DH_EST_PILOT_STREAM_MASK      (0xFFu << DH_EST_PILOT_STREAM_SHIFT)
#define DH_EST_PILOT_CFG(z, w) \
  (((z) & DH_EST_PILOT_OFFSET_MASK) | (((w) & 0xFFu) << DH_EST_PILOT_STREAM_SHIFT))

/* LOOP_GAIN: phase and slope rate shifts, each 0 to 23 */
#define DH_EST_LOOP_PHASE_MASK  0x1Fu
#define DH_EST_LOOP_SLOPE_SHIFT 8u
#define DH_EST_LOOP_SLOPE_MASK  (0x1Fu << DH_EST_LOOP_SLOPE_SHIFT)
#define DH_EST_LOOP_SHIFT_MAX   23u
#define DH_EST_LOOP_GAIN(phase, slope) \
  (((phase) & 0x1Fu) | (((slope) & 0x1Fu) << DH_EST_LOOP_SLOPE_SHIFT))

#define DH_EST_COMMIT_TIMEOUT_MASK 0xFFFFu

/* TMAP_DATA entry: KIND, TRAIN and NOISE; KIND 3 and TRAIN 3 are refused */
#define DH_EST_KIND_NULL      0u
#define DH_EST_KIND_DATA      1u
#define DH_EST_KIND_PILOT     2u
#define DH_EST_TRAIN_NONE     0u
#define DH_EST_TRAIN_PLUS     1u
#define DH_EST_TRAIN_MINUS    2u
#define DH_EST_TMAP_KIND_MASK 0x3u
#define DH_EST_TMAP_TRAIN_SHIFT 2u
#define DH_EST_TMAP_TRAIN_MASK  (0x3u << DH_EST_TMAP_TRAIN_SHIFT)
#define DH_EST_TMAP_NOISE       (1u << 4)
#define DH_EST_TMAP_ENTRY(kind, train, noise) \
  (((kind) & 0x3u) | (((train) & 0x3u) << DH_EST_TMAP_TRAIN_SHIFT) | ((noise) ? DH_EST_TMAP_NOISE : 0u))
#define DH_EST_MAX_PILOTS 16u

/* TMAP_COUNT fields */
#define DH_EST_TMAP_COUNT_DATA(v)  ((v) & 0x7FFu)
#define DH_EST_TMAP_COUNT_PILOT(v) (((v) >> 16) & 0x1Fu)

/* STATUS and IRQ_ENABLE bits */
#define DH_EST_ST_TONE_ORDER     (1u << 0)
#define DH_EST_ST_TLAST          (1u << 1)
#define DH_EST_ST_BAD_PACKET     (1u << 2)
#define DH_EST_ST_NO_PACKET      (1u << 3)
#define DH_EST_ST_NO_TRAINED     (1u << 4)
#define DH_EST_ST_SATURATION     (1u << 5)
#define DH_EST_ST_NO_PILOT       (1u << 6)
#define DH_EST_ST_COMMIT_TIMEOUT (1u << 7)
#define DH_EST_ST_SET_SENT       (1u << 8)
#define DH_EST_STATUS_MASK       0x1FFu

/* LAST_NOISE, LAST_PHASE and LAST_SLOPE (angles in turns times 2^24) */
#define DH_EST_LAST_NOISE_MASK 0xFFFFu
#define DH_EST_ANGLE_MASK      0xFFFFFFu

#endif
