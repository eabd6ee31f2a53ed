/* Veronica-AE register map, byte addresses on the APB port. */
#ifndef VAE_REGS_H
#define VAE_REGS_H

/* GLOBAL REGISTERS */
#define VAE_ID               0x000u
#define VAE_PARAMS           0x004u
#define VAE_CTRL             0x008u
#define VAE_SWAP_CMD         0x00Cu
#define VAE_SWAP_STATUS      0x010u
#define VAE_STATUS           0x014u
#define VAE_IRQ_STATUS       0x018u
#define VAE_IRQ_ENABLE       0x01Cu
#define VAE_WERR_INFO        0x020u
#define VAE_G_LATENCY        0x040u
#define VAE_G_BCR            0x044u
#define VAE_G_LINK           0x048u
#define VAE_A_LATENCY        0x060u
#define VAE_A_BCR            0x064u
#define VAE_A_LINK           0x068u
#define VAE_A_OUT_LATENCY    0x06Cu

#define VAE_ID_VALUE         0x56414501u

/* GLOBAL COUNTERS */
#define VAE_CNT_SEU          0x080u
#define VAE_CNT_WERR_CORR    0x084u
#define VAE_CNT_WERR_UNCORR  0x088u
#define VAE_CNT_SCRUB_FIX    0x08Cu
#define VAE_CNT_SCRUB_PASS   0x090u
#define VAE_CNT_WATCHDOG     0x094u
#define VAE_CNT_STROBE_ERR   0x098u
#define VAE_CNT_SWAP_REFUSED 0x09Cu
#define VAE_CNT_FIXED_DISCARD 0x0A0u

/* MODULE PAGES */
#define VAE_MOD_BASE(m)      (0x100u + 0x100u * (m))
#define VAE_MOD_MODE         0x00u
#define VAE_MOD_QUOTA        0x04u
#define VAE_MOD_CAL(w)       (0x40u + 4u * (w))
#define VAE_MOD_A_MODE       0x80u
#define VAE_MOD_A_QUOTA      0x84u
#define VAE_MOD_A_OUT_MODE   0x88u
#define VAE_MOD_A_CAL(w)     (0xC0u + 4u * (w))
#define VAE_MOD_CNT_LOCK_LOSS 0x8Cu
#define VAE_MOD_CNT_SEU      0xF0u
#define VAE_MOD_CNT_CRC_ERR  0xF4u
#define VAE_MOD_CNT_TRUNC    0xF8u
#define VAE_MOD_CNT_BX_MISMATCH 0xFCu

/* WEIGHT WINDOWS */
#define VAE_BANK_WORDS       163u
#define VAE_SHADOW_BANK(w)   (0x400u + 4u * (w))
#define VAE_ACTIVE_BANK(w)   (0x800u + 4u * (w))

/* FIELDS */
#define VAE_CTRL_REALIGN(m)  (1u << (m))
#define VAE_CTRL_CLEAR       (1u << 8)
#define VAE_SWAP_SETTINGS    (1u << 0)
#define VAE_SWAP_BANK        (1u << 1)
#define VAE_SWAP_PENDING     (1u << 0)
#define VAE_SWAP_BUSY        (1u << 1)
#define VAE_SWAP_ACTIVE_BANK (1u << 2)
#define VAE_SWAP_REFUSED     (1u << 3)
#define VAE_SWAP_REASON(v)   (((v) >> 4) & 0xFu)

#define VAE_MODE_DISABLED    0u
#define VAE_MODE_ENCODER     1u
#define VAE_MODE_TOPN        2u
#define VAE_MODE_THRESHOLD   3u
#define VAE_MODE_FIELD(mode, n, threshold, cal_shift, delay) \
  ((mode) | ((n) << 4) | ((threshold) << 8) | ((cal_shift) << 16) | ((delay) << 24))
#define VAE_QUOTA_FIELD(g, cap, q) ((g) | ((cap) << 4) | ((q) << 8))

#define VAE_IRQ_WATCHDOG     (1u << 0)
#define VAE_IRQ_STROBE       (1u << 1)
#define VAE_IRQ_WERR         (1u << 2)
#define VAE_IRQ_SWAP_REFUSED (1u << 3)
#define VAE_IRQ_SEU          (1u << 4)
#define VAE_IRQ_TRUNC(m)     (1u << (8 + (m)))
#define VAE_IRQ_LOCK_LOSS(m) (1u << (12 + (m)))
#define VAE_IRQ_CRC(m)       (1u << (16 + (m)))
#define VAE_IRQ_MISALIGNED(m) (1u << (20 + (m)))

#endif
