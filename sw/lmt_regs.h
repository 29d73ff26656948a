/* Lumut-SCL register map, offsets from the AXI4-Lite base of lmt_dl or lmt_ul */
#ifndef LMT_REGS_H
#define LMT_REGS_H

/* common */
#define LMT_ID                    0x000u
#define LMT_VERSION               0x004u
#define LMT_CAPS                  0x008u
#define LMT_STATUS                0x00Cu
#define LMT_ERR                   0x010u
#define LMT_IRQ_STATUS            0x014u
#define LMT_IRQ_ENABLE            0x018u

#define LMT_ID_DL                 0x4C4D5444u
#define LMT_ID_UL                 0x4C4D5455u
#define LMT_VERSION_MAJOR_SHIFT   16
#define LMT_VERSION_MAJOR_MASK    0xFFFF0000u
#define LMT_VERSION_MINOR_MASK    0x0000FFFFu
#define LMT_VERSION_VALUE         0x00010002u
#define LMT_CAPS_DL               0x00008489u
#define LMT_CAPS_DL_ONE_CORE      0x00008289u
#define LMT_CAPS_UL               0x0000838Au
#define LMT_CAPS_NMAX_MASK        0x0000000Fu
#define LMT_CAPS_LMAX_SHIFT       4
#define LMT_CAPS_LMAX_MASK        0x000000F0u
#define LMT_CAPS_VARIANT_UL       0x00000100u
#define LMT_CAPS_CORES_SHIFT      9
#define LMT_CAPS_CORES_MASK       0x00000E00u
#define LMT_CAPS_FLIPS_SHIFT      12
#define LMT_CAPS_FLIPS_MASK       0x0000F000u
#define LMT_FLIPS_MAX             8u

/* lmt_dl */
#define LMT_DL_CFG                0x01Cu
#define LMT_DL_PKT_TIMEOUT        0x020u
#define LMT_DL_DROP_COUNT         0x024u
#define LMT_DL_RES_WORD(n)        (0x040u + 4u * (n))
#define LMT_DL_RES_WORDS          8
#define LMT_DL_RES_POP            0x060u
#define LMT_DL_SD_ID              0x080u
#define LMT_DL_SD_CODE            0x084u
#define LMT_DL_SD_SUBMIT          0x088u
#define LMT_DL_SD_CAND(c)         (0x100u + 4u * (c))
#define LMT_DL_CAND_MAX           64

#define LMT_DL_STATUS_JOBQ_MASK   0x00000003u
#define LMT_DL_STATUS_BUSY        0x00000004u
#define LMT_DL_STATUS_RESQ_SHIFT  8
#define LMT_DL_STATUS_RESQ_MASK   0x00001F00u
#define LMT_DL_STATUS_PKT_ACTIVE  0x00010000u

#define LMT_DL_ERR_SUBMIT_FULL    0x00000001u
#define LMT_DL_ERR_UNMAPPED       0x00000002u
#define LMT_DL_ERR_ORPHAN         0x00000004u
#define LMT_DL_ERR_OVERFLOW       0x00000008u
#define LMT_DL_ERR_MISSING        0x00000010u

#define LMT_DL_IRQ_HIT            0x00000001u
#define LMT_DL_IRQ_SUMMARY        0x00000002u
#define LMT_DL_IRQ_ERROR          0x00000004u

#define LMT_DL_CFG_LIST_LOG2_MASK 0x00000003u
#define LMT_DL_CFG_EARLY_STOP     0x00000010u
#define LMT_DL_CFG_FLIPS_SHIFT    8
#define LMT_DL_CFG_FLIPS_MASK     0x00000F00u
#define LMT_DL_CFG_GAP_SHIFT      16
#define LMT_DL_CFG_GAP_MASK       0x03FF0000u
#define LMT_DL_PKT_TIMEOUT_MASK   0x0000FFFFu
#define LMT_DL_PKT_TIMEOUT_RESET  0x000000FFu
#define LMT_DL_DROP_COUNT_MASK    0x0000FFFFu

#define LMT_DL_SD_ID_TAG_MASK     0x000000FFu
#define LMT_DL_SD_ID_RNTI_SHIFT   16
#define LMT_DL_SD_ID_RNTI_MASK    0xFFFF0000u
#define LMT_DL_SD_CODE_K_MASK     0x000003FFu
#define LMT_DL_SD_CODE_CRC_SHIFT  16
#define LMT_DL_SD_CODE_CRC_MASK   0x001F0000u
#define LMT_DL_SD_CODE_NCAND_SHIFT 24
#define LMT_DL_SD_CODE_NCAND_MASK 0x7F000000u
#define LMT_DL_SD_CAND_E_MASK     0x00003FFFu
#define LMT_DL_SD_CAND_OFF_SHIFT  16
#define LMT_DL_SD_CAND_OFF_MASK   0x1FFF0000u

/* result record word 0 */
#define LMT_DL_REC_VALID          0x80000000u
#define LMT_DL_REC_SUMMARY        0x40000000u
#define LMT_DL_REC_DUP            0x20000000u
#define LMT_DL_REC_DUP_UNCHECKED  0x10000000u
#define LMT_DL_REC_TAG_SHIFT      16
#define LMT_DL_REC_TAG_MASK       0x00FF0000u
#define LMT_DL_REC_DUP_OF_SHIFT   8
#define LMT_DL_REC_DUP_OF_MASK    0x00003F00u
#define LMT_DL_REC_CAND_MASK      0x0000003Fu
#define LMT_DL_REC_MISSING        0x00000008u
#define LMT_DL_REC_OVERFLOW       0x00000004u
#define LMT_DL_REC_HEADER_INVALID 0x00000002u
/* hit record word 1 */
#define LMT_DL_HIT_K_MASK         0x000003FFu
#define LMT_DL_HIT_GAP_SHIFT      16
#define LMT_DL_HIT_GAP_MASK       0x03FF0000u
#define LMT_DL_HIT_ATTEMPT_SHIFT  28
#define LMT_DL_HIT_ATTEMPT_MASK   0xF0000000u
#define LMT_DL_HIT_PAYLOAD_WORD   3
/* summary record word 1 */
#define LMT_DL_SUM_CANDS_MASK     0x0000007Fu
#define LMT_DL_SUM_HITS_MASK      0x00007F00u
#define LMT_DL_SUM_INVALID_MASK   0x007F0000u
#define LMT_DL_SUM_SPAN_ERR_MASK  0x7F000000u
/* summary record word 3, after the search cycle count in word 2 */
#define LMT_DL_SUM_DECODED_MASK   0x0000007Fu
#define LMT_DL_SUM_EARLY_MASK     0x00007F00u
#define LMT_DL_SUM_DUP_MASK       0x007F0000u

/* lmt_ul */
#define LMT_UL_CTRL               0x01Cu
#define LMT_UL_RING_BASE          0x020u
#define LMT_UL_RING_SIZE          0x024u
#define LMT_UL_PROD_IDX           0x028u
#define LMT_UL_CONS_IDX           0x02Cu

#define LMT_UL_CTRL_ENABLE        0x00000001u
#define LMT_UL_CTRL_RESTART       0x00000002u

#define LMT_UL_STATUS_ENABLED     0x00000001u
#define LMT_UL_STATUS_BUSY        0x00000002u
#define LMT_UL_STATUS_HALTED      0x00000004u
#define LMT_UL_STATUS_CAUSE_SHIFT 4
#define LMT_UL_STATUS_CAUSE_MASK  0x000000F0u
#define LMT_UL_STATUS_INDEX_SHIFT 16
#define LMT_UL_STATUS_INDEX_MASK  0xFFFF0000u

/* halt causes in STATUS */
#define LMT_UL_CAUSE_NONE         0u
#define LMT_UL_CAUSE_DESC_READ    1u
#define LMT_UL_CAUSE_RESULT_WRITE 2u
#define LMT_UL_CAUSE_STATUS_WRITE 3u

#define LMT_UL_RING_BASE_MASK     0xFFFFFFE0u
#define LMT_UL_IDX_MASK           0x0000FFFFu

#define LMT_UL_ERR_HALT           0x00000001u
#define LMT_UL_ERR_UNMAPPED       0x00000002u
#define LMT_UL_ERR_REG_BUSY       0x00000004u

#define LMT_UL_IRQ_DONE           0x00000001u
#define LMT_UL_IRQ_HALT           0x00000002u

#define LMT_UL_DESC_BYTES         32u

/* 64-bit memory words of the uplink: field shift and width */
/* descriptor word 0; words 1, 2 and 3 hold the LLR, result and status addresses */
#define LMT_UL_DESC_K_SHIFT       0
#define LMT_UL_DESC_K_WIDTH       11
#define LMT_UL_DESC_E_SHIFT       16
#define LMT_UL_DESC_E_WIDTH       14
#define LMT_UL_DESC_CRC_SHIFT     32
#define LMT_UL_DESC_CRC_WIDTH     4
#define LMT_UL_DESC_ILV_SHIFT     36
#define LMT_UL_DESC_LIST_SHIFT    40
#define LMT_UL_DESC_LIST_WIDTH    2
#define LMT_UL_DESC_FLIPS_SHIFT   44
#define LMT_UL_DESC_FLIPS_WIDTH   4
#define LMT_UL_DESC_TAG_SHIFT     48
#define LMT_UL_DESC_TAG_WIDTH     16
/* result record word 0; the payload follows from word 1 */
#define LMT_UL_RES_CODE_SHIFT     0
#define LMT_UL_RES_CODE_WIDTH     8
#define LMT_UL_RES_GAP_SHIFT      16
#define LMT_UL_RES_GAP_WIDTH      10
#define LMT_UL_RES_CYCLES_SHIFT   32
#define LMT_UL_RES_CYCLES_WIDTH   16
#define LMT_UL_RES_A_SHIFT        48
#define LMT_UL_RES_A_WIDTH        10
#define LMT_UL_RES_ATTEMPT_SHIFT  60
#define LMT_UL_RES_ATTEMPT_WIDTH  4
/* status word */
#define LMT_UL_STW_DONE_SHIFT     0
#define LMT_UL_STW_CODE_SHIFT     8
#define LMT_UL_STW_CODE_WIDTH     8
#define LMT_UL_STW_INDEX_SHIFT    16
#define LMT_UL_STW_INDEX_WIDTH    16
#define LMT_UL_STW_TAG_SHIFT      48
#define LMT_UL_STW_TAG_WIDTH      16

/* status codes of the uplink result record and status word */
#define LMT_UL_ST_CRC_OK          0x00u
#define LMT_UL_ST_CRC_FAIL        0x01u
#define LMT_UL_ST_INVALID         0x10u
#define LMT_UL_ST_SEGMENTED       0x11u
#define LMT_UL_ST_LLR_ERROR       0x20u

#endif
