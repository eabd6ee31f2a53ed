/* Veronica-AE event buffer register map, byte addresses on the APB port. */
#ifndef VAE_EVB_REGS_H
#define VAE_EVB_REGS_H

/* GLOBAL REGISTERS */
#define VAE_EVB_ID               0x000u
#define VAE_EVB_PARAMS           0x004u
#define VAE_EVB_CTRL             0x008u
#define VAE_EVB_APPLY            0x00Cu
#define VAE_EVB_APPLY_STATUS     0x010u
#define VAE_EVB_STATUS           0x014u
#define VAE_EVB_IRQ_STATUS       0x018u
#define VAE_EVB_IRQ_ENABLE       0x01Cu
#define VAE_EVB_EVENT_COUNT      0x020u
#define VAE_EVB_G_L1_LATENCY     0x040u
#define VAE_EVB_G_BCR            0x044u
#define VAE_EVB_G_LINK           0x048u
#define VAE_EVB_G_BUSY           0x04Cu
#define VAE_EVB_A_L1_LATENCY     0x060u
#define VAE_EVB_A_BCR            0x064u
#define VAE_EVB_A_LINK           0x068u
#define VAE_EVB_A_BUSY           0x06Cu

#define VAE_EVB_ID_VALUE         0x56414502u

/* GLOBAL COUNTERS */
#define VAE_EVB_CNT_L1A          0x080u
#define VAE_EVB_CNT_MISS         0x084u
#define VAE_EVB_CNT_L1A_ERR      0x088u
#define VAE_EVB_CNT_RING_CORR    0x08Cu
#define VAE_EVB_CNT_RING_UNCORR  0x090u
#define VAE_EVB_CNT_STORE_CORR   0x094u
#define VAE_EVB_CNT_STORE_UNCORR 0x098u
#define VAE_EVB_CNT_SEU          0x09Cu
#define VAE_EVB_CNT_STROBE_ERR   0x0A0u
#define VAE_EVB_CNT_RELOCK_CUT   0x0A4u

/* MODULE PAGES */
#define VAE_EVB_MOD_BASE(m)      (0x100u + 0x100u * (m))
#define VAE_EVB_MOD_MODE         0x00u
#define VAE_EVB_MOD_THRESHOLD(w) (0x40u + 4u * (w))
#define VAE_EVB_MOD_A_MODE       0x80u
#define VAE_EVB_MOD_A_THRESHOLD(w) (0xC0u + 4u * (w))
#define VAE_EVB_MOD_CNT_SEU      0xF0u
#define VAE_EVB_MOD_CNT_CRC_ERR  0xF4u
#define VAE_EVB_MOD_CNT_BX_MISMATCH 0xF8u
#define VAE_EVB_MOD_CNT_LOCK_LOSS 0xFCu
#define VAE_EVB_THRESHOLD_WORDS  12u

/* FIELDS */
#define VAE_EVB_CTRL_REALIGN(m)  (1u << (m))
#define VAE_EVB_CTRL_CLEAR       (1u << 8)
#define VAE_EVB_APPLY_GO         (1u << 0)
#define VAE_EVB_APPLY_PENDING    (1u << 0)
#define VAE_EVB_PARAMS_MODULES(v) ((v) & 0xFu)
#define VAE_EVB_PARAMS_EVENTS(v) (((v) >> 8) & 0xFFu)
#define VAE_EVB_STATUS_LOCKED(m) (1u << (m))
#define VAE_EVB_STATUS_RUN       (1u << 12)
#define VAE_EVB_STATUS_BUSY      (1u << 13)
#define VAE_EVB_STATUS_OCCUPANCY(v) (((v) >> 16) & 0x3Fu)
#define VAE_EVB_EVENT_NUMBER(v)  ((v) & 0xFFFFFFu)

#define VAE_EVB_L1_LATENCY_MIN   8u
#define VAE_EVB_L1_LATENCY_MAX   500u
#define VAE_EVB_DELAY_MAX        6u
#define VAE_EVB_LINK_FIELD(lock, unlock) ((lock) | ((unlock) << 4))

#define VAE_EVB_MODE_OFF         0u
#define VAE_EVB_MODE_RAW         1u
#define VAE_EVB_MODE_ZS          2u
#define VAE_EVB_MODE_FIELD(mode, delay) ((mode) | ((delay) << 4))
#define VAE_EVB_THRESHOLD_SHIFT(cell) (8u * ((cell) % 4u))

#define VAE_EVB_IRQ_STROBE       (1u << 0)
#define VAE_EVB_IRQ_L1A_ERR      (1u << 1)
#define VAE_EVB_IRQ_MISS         (1u << 2)
#define VAE_EVB_IRQ_RING_UNCORR  (1u << 3)
#define VAE_EVB_IRQ_STORE_UNCORR (1u << 4)
#define VAE_EVB_IRQ_SEU          (1u << 5)
#define VAE_EVB_IRQ_LOCK_LOSS(m) (1u << (8 + (m)))
#define VAE_EVB_IRQ_CRC(m)       (1u << (12 + (m)))
#define VAE_EVB_IRQ_BX_MISMATCH(m) (1u << (16 + (m)))

#endif
