/* Cagayan-FEC register map, byte offsets from the block base */
#ifndef CGF_REGS_H
#define CGF_REGS_H

#define CGF_REG_ID 0x000u
#define CGF_REG_SCRATCH 0x004u
#define CGF_REG_FEC_CTRL 0x008u
#define CGF_REG_FEC_CMD 0x00Cu
#define CGF_REG_LOOP_CTRL 0x010u
#define CGF_REG_INJ_CTRL 0x014u
#define CGF_REG_INJ_THR 0x018u
#define CGF_REG_INJ_COUNT 0x01Cu
#define CGF_REG_SD_THR 0x020u
#define CGF_REG_SF_THR 0x024u
#define CGF_REG_INJ_MASK(n) (0x040u + 4u * (n))
#define CGF_REG_STATUS 0x080u
#define CGF_REG_TX_DISCARD 0x084u
#define CGF_REG_RS_CORR 0x088u
#define CGF_REG_RS_UNCORR 0x08Cu
#define CGF_REG_INT_STATUS 0x090u
#define CGF_REG_INT_ENABLE 0x094u
#define CGF_REG_PM_ONES 0x100u
#define CGF_REG_PM_ZEROS 0x104u
#define CGF_REG_PM_BLOCKS 0x108u
#define CGF_REG_PM_UNCORR 0x10Cu
#define CGF_REG_PM_RS_SYMBOLS 0x110u
#define CGF_REG_PM_RS_CORR 0x114u
#define CGF_REG_PM_RS_UNCORR 0x118u
#define CGF_REG_PM_RS_ROWS 0x11Cu

#define CGF_INJ_MASK_REGS 16u
#define CGF_ID_VALUE 0x43474601u

/* SD_THR and SF_THR: a BER of T / 2^32 */
#define CGF_SD_THR_RESET 0x00418937u
#define CGF_SF_THR_RESET 0x00C49BA5u

/* FEC_CTRL */
#define CGF_FEC_CTRL_MODE (1u << 0)
#define CGF_FEC_CTRL_LEAD_SHIFT 8u
#define CGF_FEC_CTRL_LEAD_MASK (0x3Fu << CGF_FEC_CTRL_LEAD_SHIFT)
#define CGF_FEC_CTRL_BYPASS (1u << 16)
#define CGF_FEC_MODE_SFEC 0u
#define CGF_FEC_MODE_RS 1u
#define CGF_FEC_LEAD_MIN 32u
#define CGF_FEC_LEAD_MAX 62u

/* FEC_CMD */
#define CGF_FEC_CMD_COMMIT (1u << 0)

/* LOOP_CTRL */
#define CGF_LOOP_LINE (1u << 0)
#define CGF_LOOP_CLIENT (1u << 1)

/* INJ_CTRL */
#define CGF_INJ_RAND_EN (1u << 0)
#define CGF_INJ_MASK_EN (1u << 1)
#define CGF_INJ_MASK_MFAS_SHIFT 16u
#define CGF_INJ_MASK_MFAS_MASK (0xFFu << CGF_INJ_MASK_MFAS_SHIFT)
#define CGF_INJ_MASK_WORD_SHIFT 24u
#define CGF_INJ_MASK_WORD_MASK (0xFFu << CGF_INJ_MASK_WORD_SHIFT)

/* INJ_THR */
#define CGF_INJ_THR_MASK 0xFFFFu

/* STATUS */
#define CGF_STATUS_OOF (1u << 0)
#define CGF_STATUS_LOF (1u << 1)
#define CGF_STATUS_OOM (1u << 2)
#define CGF_STATUS_SD (1u << 3)
#define CGF_STATUS_SF (1u << 4)
#define CGF_STATUS_TX_UNDERRUN (1u << 5)
#define CGF_STATUS_FLIP_OOB (1u << 6)
#define CGF_STATUS_MODE_TX (1u << 8)
#define CGF_STATUS_MODE_RX (1u << 9)
#define CGF_STATUS_PENDING (1u << 10)

/* TX_DISCARD */
#define CGF_TX_DISCARD_MASK 0xFFFFu

/* INT_STATUS and INT_ENABLE */
#define CGF_INT_OOF (1u << 0)
#define CGF_INT_LOF (1u << 1)
#define CGF_INT_OOM (1u << 2)
#define CGF_INT_UNCORR (1u << 3)
#define CGF_INT_SD (1u << 4)
#define CGF_INT_SF (1u << 5)
#define CGF_INT_TX_UNDERRUN (1u << 6)
#define CGF_INT_TX_DISCARD (1u << 7)
#define CGF_INT_FLIP_OOB (1u << 8)
#define CGF_INT_MODE_TX (1u << 9)
#define CGF_INT_MODE_RX (1u << 10)
#define CGF_INT_RS_UNCORR (1u << 11)
#define CGF_INT_PM_TICK (1u << 12)
#define CGF_INT_ALL 0x1FFFu

#endif
