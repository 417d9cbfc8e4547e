/* ========================================================================== */
/* alm_pusch_regs.h : register, descriptor and record layout                 */
/* ========================================================================== */

#ifndef ALM_PUSCH_REGS_H
#define ALM_PUSCH_REGS_H

#include <stdint.h>

/* -------------------------------------------------------------------------- */
/* Register offsets                                                           */
/* -------------------------------------------------------------------------- */

#define ALM_REG_ID               0x000u
#define ALM_REG_CTRL             0x004u
#define ALM_REG_STATUS           0x008u
#define ALM_REG_IRQ_STATUS       0x00Cu
#define ALM_REG_IRQ_ENABLE       0x010u
#define ALM_REG_RING_BASE_LO     0x014u
#define ALM_REG_RING_BASE_HI     0x018u
#define ALM_REG_RING_SIZE        0x01Cu
#define ALM_REG_RING_TAIL        0x020u
#define ALM_REG_RING_HEAD        0x024u
#define ALM_REG_COMPLETED_COUNT  0x028u
#define ALM_REG_ABORT            0x02Cu
#define ALM_REG_LLR_CLIP         0x030u
#define ALM_REG_MS_OFFSET        0x034u
#define ALM_REG_CONFIG           0x038u

#define ALM_ID_VALUE             0x414C4D02u

/* -------------------------------------------------------------------------- */
/* Register fields                                                            */
/* -------------------------------------------------------------------------- */

#define ALM_CTRL_ENABLE          (1u << 0)
#define ALM_CTRL_RESUME          (1u << 1)
#define ALM_CTRL_SKIP            (1u << 2)

#define ALM_STATUS_BUSY          (1u << 0)
#define ALM_STATUS_HALTED        (1u << 1)
#define ALM_STATUS_DESC_ERR      (1u << 2)
#define ALM_STATUS_RECORD_ERR    (1u << 3)
#define ALM_STATUS_JOBS_SHIFT    8u
#define ALM_STATUS_JOBS_MASK     (0xFu << ALM_STATUS_JOBS_SHIFT)

#define ALM_IRQ_DONE             (1u << 0)
#define ALM_IRQ_DESC_ERR         (1u << 1)
#define ALM_IRQ_RECORD_ERR       (1u << 2)

#define ALM_RING_BASE_LO_MASK    0xFFFFFF80u

#define ALM_ABORT_INDEX_MASK     0xFFFFu
#define ALM_ABORT_ALL            (1u << 31)

#define ALM_LLR_CLIP_MASK        0x7Fu
#define ALM_MS_OFFSET_MASK       0xFu

#define ALM_CONFIG_P(v)          ((v) & 0x3FFu)
#define ALM_CONFIG_JOB_SLOTS(v)  (((v) >> 12) & 0xFu)
#define ALM_CONFIG_HARQ_CTX(v)   (((v) >> 16) & 0xFFu)
#define ALM_CONFIG_DEC_CORES(v)  (((v) >> 24) & 0xFu)

/* -------------------------------------------------------------------------- */
/* Descriptor, 128 bytes, 128-byte aligned ring                               */
/* -------------------------------------------------------------------------- */

#define ALM_DESC_BYTES           128u
#define ALM_CB_MAX               160u

#define ALM_MOD_PI2_BPSK         0u  /* Qm = 1, transform precoding only    */
#define ALM_MOD_QPSK             1u
#define ALM_MOD_QAM16            2u
#define ALM_MOD_QAM64            3u
#define ALM_MOD_QAM256           4u

typedef struct {
  uint32_t tbs;           /* [23:0] TBS                                      */
  uint32_t format;        /* see ALM_DESC_* below                            */
  uint32_t lifting;       /* [8:0] ZC, [21:16] HARQ_CTX, [25:24] SB_FMT,     */
                          /* [27:26] SB_SHIFT                                */
  uint32_t tbs_lbrm;      /* [23:0] TBS_LBRM, 0 for none                     */
  uint32_t scrambling;    /* [15:0] RNTI, [25:16] N_ID                       */
  uint32_t softbuf_lo;    /* 512-byte aligned                                */
  uint32_t softbuf_hi;
  uint32_t out_lo;        /* 32-byte aligned                                 */
  uint32_t out_hi;
  uint32_t record_lo;     /* bits 7:0 ignored                                */
  uint32_t record_hi;
  uint32_t user_tag;
  uint32_t scr_offset;    /* [23:0] first scrambling-sequence bit            */
  uint32_t transform;     /* [8:0] TP_MRB, [16] TP_EN                        */
  uint32_t reserved0[2];
  uint32_t uci;           /* see ALM_UCI_* below, 0 for a job without UCI    */
  uint32_t uci_ack;       /* [15:0] Q_ACK, [31:16] Q_RVD                     */
  uint32_t uci_csi;       /* [15:0] Q_CSI1, [31:16] Q_CSI2                   */
  uint32_t uci_lo;        /* 32-byte aligned                                 */
  uint32_t uci_hi;
  uint32_t symbol[7];     /* two SYMBOL entries per word, see ALM_UCI_SYMBOL */
  uint32_t reserved1[4];
} alm_desc_t;

/* Every reserved descriptor bit must be written as zero */

#define ALM_DESC_N_RE(v)         ((uint32_t)(v) & 0xFFFFu)
#define ALM_DESC_BG2             (1u << 16)
#define ALM_DESC_LAYERS(nl)      (((((uint32_t)(nl) - 1u) & 0x1u) << 17) | \
                                  ((((uint32_t)(nl) - 1u) & 0x2u) << 22))
#define ALM_DESC_TWO_LAYERS      ALM_DESC_LAYERS(2u)
#define ALM_DESC_RV(v)           (((uint32_t)(v) & 0x3u) << 18)
#define ALM_DESC_NDI             (1u << 20)
#define ALM_DESC_ET_EN           (1u << 21)
#define ALM_DESC_NEW_CTX         (1u << 22)
#define ALM_DESC_MOD(v)          (((uint32_t)(v) & 0x7u) << 24)
#define ALM_DESC_ITER_MAX(v)     (((uint32_t)(v) & 0x1Fu) << 27)

#define ALM_DESC_ZC(v)           ((uint32_t)(v) & 0x1FFu)
#define ALM_DESC_HARQ_CTX(v)     (((uint32_t)(v) & 0x3Fu) << 16)
#define ALM_DESC_SB_FMT(v)       (((uint32_t)(v) & 0x3u) << 24)
#define ALM_DESC_SB_SHIFT(v)     (((uint32_t)(v) & 0x3u) << 26)

#define ALM_SB_FMT_8             0u  /* 8 bits a stored LLR                 */
#define ALM_SB_FMT_6             1u  /* 6 bits, scaled by SB_SHIFT          */
#define ALM_SB_FMT_4             2u  /* 4 bits, scaled by SB_SHIFT          */

#define ALM_DESC_RNTI(v)         ((uint32_t)(v) & 0xFFFFu)
#define ALM_DESC_N_ID(v)         (((uint32_t)(v) & 0x3FFu) << 16)
#define ALM_DESC_SCR_OFFSET(v)   ((uint32_t)(v) & 0xFFFFFFu)

/* With TP_EN, NL = 1 and N_RE a multiple of M_sc = 12 * TP_MRB */
#define ALM_DESC_TP_MRB(v)       ((uint32_t)(v) & 0x1FFu)
#define ALM_DESC_TP_EN           (1u << 16)
#define ALM_TP_MRB_MAX           270u

/* -------------------------------------------------------------------------- */
/* Descriptor UCI section, words 16 to 31                                     */
/* -------------------------------------------------------------------------- */

#define ALM_UCI_WORD             16u
#define ALM_UCI_SYMBOLS          14u
#define ALM_UCI_ADDR_ALIGN       32u

#define ALM_UCI_EN               (1u << 0)
#define ALM_UCI_FH               (1u << 1)
#define ALM_UCI_N_SYMB(v)        (((uint32_t)(v) & 0xFu) << 4)
#define ALM_UCI_ACK_MODE(v)      (((uint32_t)(v) & 0x3u) << 8)
#define ALM_UCI_ACK_KIND(v)      (((uint32_t)(v) & 0x3u) << 10)
#define ALM_UCI_CSI1_KIND(v)     (((uint32_t)(v) & 0x3u) << 12)
#define ALM_UCI_CSI2_KIND(v)     (((uint32_t)(v) & 0x3u) << 14)

#define ALM_ACK_MODE_NONE        0u
#define ALM_ACK_MODE_RESERVED    1u  /* at most two bits on reserved REs    */
#define ALM_ACK_MODE_FULL        2u  /* more than two bits                  */

#define ALM_UCI_KIND_NONE        0u  /* coded without placeholders          */
#define ALM_UCI_KIND_ONE         1u  /* one-bit payload                     */
#define ALM_UCI_KIND_TWO         2u  /* two-bit payload                     */

#define ALM_UCI_Q_ACK(v)         ((uint32_t)(v) & 0xFFFFu)
#define ALM_UCI_Q_RVD(v)         (((uint32_t)(v) & 0xFFFFu) << 16)
#define ALM_UCI_Q_CSI1(v)        ((uint32_t)(v) & 0xFFFFu)
#define ALM_UCI_Q_CSI2(v)        (((uint32_t)(v) & 0xFFFFu) << 16)

/* SYMBOL[l] sits in symbol[l / 2] at bit ALM_UCI_SYMBOL_SHIFT(l) */
#define ALM_UCI_SYMBOL_RES_MASK  0xFFFu
#define ALM_UCI_SYMBOL_DMRS      (1u << 15)
#define ALM_UCI_SYMBOL_SHIFT(l)  (16u * ((uint32_t)(l) & 1u))
#define ALM_UCI_SYMBOL(res, dmrs) \
  ((((uint32_t)(res) & ALM_UCI_SYMBOL_RES_MASK) | ((dmrs) ? ALM_UCI_SYMBOL_DMRS : 0u)))

/* -------------------------------------------------------------------------- */
/* Completion record                                                          */
/* -------------------------------------------------------------------------- */

typedef struct {
  uint16_t status;
  uint16_t desc_index;
  uint8_t  cbs;
  uint8_t  cbs_crc_ok;
  uint8_t  cbs_skipped;
  uint8_t  reserved0;
  uint32_t user_tag;
  uint32_t tbs;
  uint32_t reserved1[4];
  uint8_t  cb[];          /* one byte per CB, up to ALM_CB_MAX               */
} alm_record_t;

#define ALM_REC_ALIGN            256u
#define ALM_REC_BYTES(c)         ((32u + (uint32_t)(c) + 31u) & ~31u)

#define ALM_REC_TB_CRC_OK        (1u << 0)
#define ALM_REC_PARAM_ERR        (1u << 1)
#define ALM_REC_INPUT_SHORT      (1u << 2)
#define ALM_REC_INPUT_LONG       (1u << 3)
#define ALM_REC_HARQ_RD_ERR      (1u << 4)
#define ALM_REC_HARQ_WR_ERR      (1u << 5)
#define ALM_REC_HARQ_LOST        (1u << 6)
#define ALM_REC_OUT_WR_ERR       (1u << 7)
#define ALM_REC_ABORTED          (1u << 8)
#define ALM_REC_NEW_DATA         (1u << 9)
#define ALM_REC_UCI_WR_ERR       (1u << 10)
#define ALM_REC_TP_SAT           (1u << 11)

#define ALM_REC_CB_ITERATIONS(b) ((b) & 0x1Fu)
#define ALM_REC_CB_SKIPPED       (1u << 6)
#define ALM_REC_CB_CRC_OK        (1u << 7)

#endif
