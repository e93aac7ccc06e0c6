/* Register map of the Dunhuang-MIMO detector */
#ifndef DH_REGS_H
#define DH_REGS_H

/* Addresses (byte offsets of 32-bit registers) */
#define DH_REG_ID            0x000u
#define DH_REG_VERSION       0x004u
#define DH_REG_BUILD         0x008u
#define DH_REG_MODULATION    0x010u
#define DH_REG_K             0x014u
#define DH_REG_GAIN_LOW      0x018u
#define DH_REG_GAIN_HIGH     0x01Cu
#define DH_REG_EDGE          0x020u
#define DH_REG_CLIP          0x024u
#define DH_REG_STATUS        0x030u
#define DH_REG_IRQ_ENABLE    0x034u
#define DH_REG_BANK_STATE    0x038u
#define DH_REG_VEC_IN        0x040u
#define DH_REG_VEC_OUT       0x044u
#define DH_REG_VEC_ERR       0x048u
#define DH_REG_SETS          0x04Cu
#define DH_REG_TONES_DROPPED 0x050u

/* Read-only and reset values */
#define DH_ID_VALUE          0x44484D31u
/* Release 1.0: VERSION holds the major number in [31:16] and the minor number in [15:0] */
#define DH_VERSION_VALUE     0x00010000u
#define DH_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define DH_VERSION_MINOR(v)  ((v) & 0xFFFFu)
#define DH_GAIN_LOW_RESET    3277u
#define DH_GAIN_HIGH_RESET   4915u
#define DH_EDGE_RESET        1872u
#define DH_CLIP_RESET        31u
#define DH_BANK_STATE_RESET  0x1u

/* BUILD fields */
#define DH_BUILD_N_ANT(v)       ((v) & 0xFFu)
#define DH_BUILD_K_MAX(v)       (((v) >> 8) & 0xFFu)
#define DH_BUILD_N_CAND(v)      (((v) >> 16) & 0xFFu)
#define DH_BUILD_LOG2_TONES(v)  (((v) >> 24) & 0xFFu)

/* MODULATION: one 4-bit field per stream */
#define DH_MOD_FIELD_W       4u
#define DH_MOD_QPSK          0u
#define DH_MOD_16QAM         1u
#define DH_MOD_64QAM         2u
#define DH_MOD_256QAM        3u
#define DH_MOD_SHIFT(s)      ((s) * DH_MOD_FIELD_W)
#define DH_MOD_MASK(s)       (0xFu << DH_MOD_SHIFT(s))

/* Field masks */
#define DH_K_MASK            0x1Fu
#define DH_GAIN_MASK         0xFFFFu
#define DH_EDGE_MASK         0xFFFFu
#define DH_CLIP_MASK         0x1Fu
#define DH_CLIP_MIN          1u
#define DH_CLIP_MAX          31u

/* STATUS and IRQ_ENABLE bits */
#define DH_ST_VEC_NO_SET     (1u << 0)
#define DH_ST_VEC_TONE       (1u << 1)
#define DH_ST_VEC_UNWRITTEN  (1u << 2)
#define DH_ST_CHAN_ALIGN     (1u << 3)
#define DH_ST_CHAN_ORDER     (1u << 4)
#define DH_ST_CHAN_TONE      (1u << 5)
#define DH_ST_CHAN_TLAST     (1u << 6)
#define DH_ST_SET_COMMIT     (1u << 7)
#define DH_STATUS_MASK       0xFFu

/* BANK_STATE bits */
#define DH_BANK_ACTIVE_BANK    (1u << 0)
#define DH_BANK_ACTIVE_VALID   (1u << 1)
#define DH_BANK_LOADING        (1u << 2)
#define DH_BANK_COMMIT_PENDING (1u << 3)

#endif
