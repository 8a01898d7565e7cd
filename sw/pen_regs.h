/* ============================================================================
 * pen_regs.h : Peniche-FEC registers and memory formats
 * ============================================================================ */

#ifndef PEN_REGS_H
#define PEN_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ============================================================================ */

#define PEN_ID                  0x000u
#define PEN_VERSION             0x004u
#define PEN_CTRL                0x008u
#define PEN_STATUS              0x00Cu
#define PEN_IRQ_STATUS          0x010u
#define PEN_IRQ_ENABLE          0x014u
#define PEN_SQ_BASE_LO          0x020u
#define PEN_SQ_BASE_HI          0x024u
#define PEN_SQ_SIZE             0x028u
#define PEN_SQ_TAIL             0x02Cu
#define PEN_SQ_HEAD             0x030u
#define PEN_CQ_BASE_LO          0x040u
#define PEN_CQ_BASE_HI          0x044u
#define PEN_CQ_SIZE             0x048u
#define PEN_CQ_HEAD             0x04Cu
#define PEN_CQ_TAIL             0x050u
#define PEN_SCRUB_INTERVAL      0x060u
#define PEN_JOB_STATUS          0x070u
#define PEN_STAT_JOBS           0x080u
#define PEN_STAT_FAILED         0x084u
#define PEN_STAT_RECOVERED      0x088u
#define PEN_STAT_UNRECOV        0x08Cu
#define PEN_STAT_CRC_FAIL       0x090u
#define PEN_STAT_BUS_ERR        0x094u
#define PEN_STAT_ECC_CE         0x098u
#define PEN_STAT_ECC_UE         0x09Cu
#define PEN_STAT_OUT_COMPLETE           0x0A0u
#define PEN_STAT_OUT_PARTIAL            0x0A4u
#define PEN_STAT_OUT_CRC_ERROR          0x0A8u
#define PEN_STAT_OUT_BUS_ERROR          0x0ACu
#define PEN_STAT_OUT_ECC_ERROR          0x0B0u
#define PEN_STAT_OUT_ABORTED            0x0B4u
#define PEN_STAT_OUT_BAD_DESC           0x0B8u
#define PEN_STAT_OUT_PROFILE_INVALID    0x0BCu
#define PEN_STAT_OUT_SCRATCH_SMALL      0x0C0u
#define PEN_STAT_OUT_POOL_CONFLICT      0x0C4u
#define PEN_STAT_OUT_NOT_FOUND          0x0C8u
#define PEN_STAT_OUT_ERRORS_DETECTED    0x0CCu
#define PEN_STAT_OUT_BAD_STATE          0x0D0u
#define PEN_STAT_RECOV_SRC              0x0E0u
#define PEN_STAT_RESTORED               0x0E4u
#define PEN_STAT_RETRIES                0x0E8u
#define PEN_STAT_LOCATED                0x0ECu
#define PEN_STAT_RESUME                 0x0F0u
#define PEN_STAT_KEPT                   0x0F4u
#define PEN_STAT_CE_AXI                 0x100u
#define PEN_STAT_UE_AXI                 0x104u
#define PEN_STAT_CE_CODEMEM             0x108u
#define PEN_STAT_UE_CODEMEM             0x10Cu
#define PEN_STAT_CE_PEEL                0x110u
#define PEN_STAT_UE_PEEL                0x114u
#define PEN_STAT_CE_XENG                0x118u
#define PEN_STAT_UE_XENG                0x11Cu
#define PEN_STAT_CE_INACT               0x120u
#define PEN_STAT_UE_INACT               0x124u
#define PEN_STAT_CE_GFINV               0x128u
#define PEN_STAT_UE_GFINV               0x12Cu
#define PEN_STAT_CE_SCRUB               0x130u
#define PEN_STAT_UE_SCRUB               0x134u

/* Counter of a record outcome code, and of a SEC-DED source */
#define PEN_STAT_OUTCOME(code)          (0x0A0u + 4u * (code))
#define PEN_STAT_CE_OF(source)          (0x100u + 8u * (source))
#define PEN_STAT_UE_OF(source)          (0x104u + 8u * (source))

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define PEN_ID_VALUE            0x50454E46u
#define PEN_VERSION_VALUE       0x00010100u
#define PEN_STATUS_RESET        0x00000002u
#define PEN_SQ_SIZE_RESET       0x00000004u
#define PEN_CQ_SIZE_RESET       0x00000004u
#define PEN_CQ_HEAD_RESET       0x00010000u

/* ============================================================================
 * Register fields
 * ============================================================================ */

#define PEN_CTRL_ENABLE                 (1u << 0)

#define PEN_STATUS_BUSY                 (1u << 0)
#define PEN_STATUS_IDLE                 (1u << 1)
#define PEN_STATUS_RING_ERROR           (1u << 2)
#define PEN_STATUS_PROFILE_VALID_SHIFT  4
#define PEN_STATUS_PROFILE_VALID_MASK   (0xFu << PEN_STATUS_PROFILE_VALID_SHIFT)
#define PEN_STATUS_CONTEXTS_SHIFT       8
#define PEN_STATUS_CONTEXTS_MASK        (0xFu << PEN_STATUS_CONTEXTS_SHIFT)

#define PEN_IRQ_DONE                    (1u << 0)
#define PEN_IRQ_RING_ERROR              (1u << 1)
#define PEN_IRQ_ECC_UNCORRECTED         (1u << 2)
#define PEN_IRQ_ECC_CORRECTED           (1u << 3)
#define PEN_IRQ_ALL                     0xFu

#define PEN_BASE_LO_MASK                0xFFFFFFF0u
#define PEN_BASE_HI_MASK                0x000000FFu
#define PEN_RING_SIZE_MASK              0x0000000Fu
#define PEN_RING_LOG2_MIN               4u
#define PEN_RING_LOG2_MAX               12u
#define PEN_RING_INDEX_MASK             0x00000FFFu
#define PEN_CQ_HEAD_PHASE               (1u << 16)
#define PEN_SCRUB_INTERVAL_MASK         0x00FFFFFFu

#define PEN_JOB_STATUS_SEQ_SHIFT        0
#define PEN_JOB_STATUS_SEQ_MASK         0x0000FFFFu
#define PEN_JOB_STATUS_PHASE_SHIFT      16
#define PEN_JOB_STATUS_PHASE_MASK       0x000F0000u
#define PEN_JOB_STATUS_ATTEMPT_SHIFT    20
#define PEN_JOB_STATUS_ATTEMPT_MASK     0x00F00000u
#define PEN_JOB_STATUS_VALID            (1u << 31)

/* ============================================================================
 * Submission descriptor (64 bytes, little-endian)
 * ============================================================================ */

#define PEN_DESC_BYTES                  64u

#define PEN_DESC_OPCODE_OFS             0x00u
#define PEN_DESC_OPCODE_SHIFT           0
#define PEN_DESC_OPCODE_MASK            0x000000FFu
#define PEN_DESC_PROFILE_SHIFT          8
#define PEN_DESC_PROFILE_MASK           0x00000300u
#define PEN_DESC_TAG_SHIFT              16
#define PEN_DESC_TAG_MASK               0xFFFF0000u

#define PEN_DESC_FLAGS_OFS              0x04u
#define PEN_DESC_TRAILERS               (1u << 0)
#define PEN_DESC_RESTORE_PARITY         (1u << 1)
#define PEN_DESC_IRQ                    (1u << 2)
#define PEN_DESC_CHECK                  (1u << 3)
#define PEN_DESC_KEEP                   (1u << 4)
#define PEN_DESC_RETRY_SHIFT            8
#define PEN_DESC_RETRY_MASK             0x00000F00u

#define PEN_DESC_SEG_SIZE_OFS           0x08u
#define PEN_DESC_SEG_SIZE_MASK          0x0001FFFFu
#define PEN_DESC_EDGE_BASE_OFS          0x08u
#define PEN_DESC_EDGE_BASE_MASK         0x0000FFFFu
#define PEN_DESC_STRIDE_OFS             0x0Cu
#define PEN_DESC_STRIDE_MASK            0x00FFFFFFu
#define PEN_DESC_PTR_BASE_OFS           0x0Cu
#define PEN_DESC_PTR_BASE_MASK          0x00007FFFu

/* 40-bit addresses: low word at the offset, bits 39:32 in the next byte */
#define PEN_DESC_BLOCK_BASE_OFS         0x10u
#define PEN_DESC_IMAGE_ADDR_OFS         0x10u
#define PEN_DESC_ERASURE_ADDR_OFS       0x18u
#define PEN_DESC_ARRIVAL_ADDR_OFS       0x18u
#define PEN_DESC_UNREC_ADDR_OFS         0x20u
#define PEN_DESC_SCRATCH_BASE_OFS       0x28u
#define PEN_ADDR_HI_MASK                0x000000FFull

#define PEN_DESC_SCRATCH_SLOTS_OFS      0x30u
#define PEN_DESC_SCRATCH_SLOTS_MASK     0x0000FFFFu
#define PEN_DESC_TARGET_OFS             0x34u
#define PEN_DESC_TARGET_MASK            0x0000FFFFu

/* State addresses: bits 39:32 of both in the word at 0x34, bits 31:0 apart */
#define PEN_DESC_STATE_HI_OFS           0x34u
#define PEN_DESC_STATE_IN_HI_SHIFT      16
#define PEN_DESC_STATE_IN_HI_MASK       0x00FF0000u
#define PEN_DESC_STATE_OUT_HI_SHIFT     24
#define PEN_DESC_STATE_OUT_HI_MASK      0xFF000000u
#define PEN_DESC_STATE_IN_LO_OFS        0x38u
#define PEN_DESC_STATE_OUT_LO_OFS       0x3Cu

#define PEN_SEG_SIZE_MAX                65536u
#define PEN_ALIGN                       16u
#define PEN_TRAILER_BYTES               16u
#define PEN_RETRY_MAX                   15u

/* ============================================================================
 * Completion record (32 bytes, little-endian)
 * ============================================================================ */

#define PEN_REC_BYTES                   32u

#define PEN_REC_SEQ_OFS                 0x00u
#define PEN_REC_SEQ_SHIFT               0
#define PEN_REC_SEQ_MASK                0x0000FFFFu
#define PEN_REC_TAG_SHIFT               16
#define PEN_REC_TAG_MASK                0xFFFF0000u

#define PEN_REC_STATUS_OFS              0x04u
#define PEN_REC_OPCODE_SHIFT            0
#define PEN_REC_OPCODE_MASK             0x000000FFu
#define PEN_REC_OUTCOME_SHIFT           8
#define PEN_REC_OUTCOME_MASK            0x0000FF00u
#define PEN_REC_CAP_ERASURES            (1u << 16)
#define PEN_REC_CAP_INACT               (1u << 17)
#define PEN_REC_ATTEMPTS_SHIFT          24
#define PEN_REC_ATTEMPTS_MASK           0xFF000000u

#define PEN_REC_COUNTS_OFS              0x08u
#define PEN_REC_RECOVERED_SHIFT         0
#define PEN_REC_RECOVERED_MASK          0x0000FFFFu
#define PEN_REC_RESTORED_SHIFT          16
#define PEN_REC_RESTORED_MASK           0xFFFF0000u

#define PEN_REC_UNREC_OFS               0x0Cu
#define PEN_REC_UNRECOVERED_SHIFT       0
#define PEN_REC_UNRECOVERED_MASK        0x0000FFFFu
#define PEN_REC_CRC_FAILURES_SHIFT      16
#define PEN_REC_CRC_FAILURES_MASK       0xFFFF0000u

#define PEN_REC_ELIM_OFS                0x10u
#define PEN_REC_INACTIVATIONS_SHIFT     0
#define PEN_REC_INACTIVATIONS_MASK      0x000000FFu
#define PEN_REC_RANK_SHIFT              8
#define PEN_REC_RANK_MASK               0x0000FF00u
#define PEN_REC_LOCATED_SHIFT           16
#define PEN_REC_LOCATED_MASK            0x00FF0000u
#define PEN_REC_NEW_PIVOTS_SHIFT        24
#define PEN_REC_NEW_PIVOTS_MASK         0xFF000000u

#define PEN_REC_CYCLES_OFS              0x14u

#define PEN_REC_CHECK_OFS               0x18u
#define PEN_REC_RESIDUAL_SHIFT          0
#define PEN_REC_RESIDUAL_MASK           0x0000FFFFu
#define PEN_REC_LAST_LOCATED_SHIFT      16
#define PEN_REC_LAST_LOCATED_MASK       0xFFFF0000u

#define PEN_REC_PHASE_OFS               0x1Cu
#define PEN_REC_PHASE                   (1u << 31)

#define PEN_REC_RESUME_OFS              0x1Cu
#define PEN_REC_ARRIVALS_USED_SHIFT     0
#define PEN_REC_ARRIVALS_USED_MASK      0x00007FFFu
#define PEN_REC_NEWLY_DET_SHIFT         15
#define PEN_REC_NEWLY_DET_MASK          0x3FFF8000u
#define PEN_REC_KEPT                    (1u << 30)

/* ============================================================================
 * Codes
 * ============================================================================ */

#define PEN_OPC_LOAD_PROFILE            0x01u
#define PEN_OPC_DECODE                  0x02u
#define PEN_OPC_ENCODE                  0x03u
#define PEN_OPC_ABORT                   0x04u
#define PEN_OPC_RESUME                  0x05u

#define PEN_OUT_COMPLETE                0x00u
#define PEN_OUT_PARTIAL                 0x01u
#define PEN_OUT_CRC_ERROR               0x02u
#define PEN_OUT_BUS_ERROR               0x03u
#define PEN_OUT_ECC_ERROR               0x04u
#define PEN_OUT_ABORTED                 0x05u
#define PEN_OUT_BAD_DESCRIPTOR          0x06u
#define PEN_OUT_PROFILE_INVALID         0x07u
#define PEN_OUT_SCRATCH_TOO_SMALL       0x08u
#define PEN_OUT_POOL_CONFLICT           0x09u
#define PEN_OUT_NOT_FOUND               0x0Au
#define PEN_OUT_ERRORS_DETECTED         0x0Bu
#define PEN_OUT_BAD_STATE               0x0Cu

#define PEN_PHASE_NONE                  0x0u
#define PEN_PHASE_STRUCTURE             0x1u
#define PEN_PHASE_INVERSION             0x2u
#define PEN_PHASE_SCRATCH               0x3u
#define PEN_PHASE_DATA                  0x4u
#define PEN_PHASE_LOCATION              0x5u
#define PEN_PHASE_MARK                  0x6u
#define PEN_PHASE_COMMIT                0x7u
#define PEN_PHASE_BITMAP_CHECK          0x8u
#define PEN_PHASE_BITMAP                0x9u
#define PEN_PHASE_RECORD                0xAu
#define PEN_PHASE_STATE_CLEAR           0xBu
#define PEN_PHASE_STATE_LOAD            0xCu
#define PEN_PHASE_STATE_SAVE            0xDu

#define PEN_ECC_SRC_AXI                 0u
#define PEN_ECC_SRC_CODEMEM             1u
#define PEN_ECC_SRC_PEEL                2u
#define PEN_ECC_SRC_XENG                3u
#define PEN_ECC_SRC_INACT               4u
#define PEN_ECC_SRC_GFINV               5u
#define PEN_ECC_SRC_SCRUB               6u
#define PEN_ECC_SRCS                    7u

/* ============================================================================
 * Profile image header (32 bytes of 32-bit words)
 * ============================================================================ */

#define PEN_IMG_HEADER_BYTES            32u
#define PEN_IMG_KIND_OFS                0x00u
#define PEN_IMG_KIND_MASK               0x000000FFu
#define PEN_IMG_N_K_OFS                 0x04u
#define PEN_IMG_N_MASK                  0x0000FFFFu
#define PEN_IMG_K_SHIFT                 16
#define PEN_IMG_K_MASK                  0xFFFF0000u
#define PEN_IMG_M_OFS                   0x08u
#define PEN_IMG_M_MASK                  0x0000FFFFu
#define PEN_IMG_EDGES_OFS               0x0Cu
#define PEN_IMG_EDGES_MASK              0x0001FFFFu

#define PEN_KIND_BINARY                 0x01u
#define PEN_KIND_RS                     0x02u

/* ============================================================================
 * State image (16-byte beats, little-endian header of four beats)
 * ============================================================================ */

#define PEN_STATE_HEADER_BYTES          64u
#define PEN_STATE_MAGIC                 0x50454E53u
#define PEN_STATE_VERSION               1u
#define PEN_STATE_ELIM                  0x01u
#define PEN_STATE_ERASURES              0x02u

#define PEN_STATE_MAGIC_OFS             0x00u
#define PEN_STATE_INFO_OFS              0x04u
#define PEN_STATE_VERSION_MASK          0x000000FFu
#define PEN_STATE_KIND_SHIFT            8
#define PEN_STATE_KIND_MASK             0x0000FF00u
#define PEN_STATE_PROFILE_SHIFT         16
#define PEN_STATE_PROFILE_MASK          0x00030000u
#define PEN_STATE_TRAILERS              (1u << 24)
#define PEN_STATE_RESTORE_PARITY        (1u << 25)
#define PEN_STATE_GENERATION_OFS        0x08u
#define PEN_STATE_IDENTITY_OFS          0x0Cu
#define PEN_STATE_N_K_OFS               0x10u
#define PEN_STATE_N_MASK                0x0000FFFFu
#define PEN_STATE_K_SHIFT               16
#define PEN_STATE_K_MASK                0xFFFF0000u
#define PEN_STATE_SEG_SIZE_OFS          0x14u
#define PEN_STATE_SEG_SIZE_MASK         0x0001FFFFu
#define PEN_STATE_STRIDE_OFS            0x18u
#define PEN_STATE_STRIDE_MASK           0x00FFFFFFu
#define PEN_STATE_BLOCK_BASE_OFS        0x20u
#define PEN_STATE_SCRATCH_BASE_OFS      0x28u
#define PEN_STATE_SETS_OFS              0x30u
#define PEN_STATE_ERASED_MASK           0x0000FFFFu
#define PEN_STATE_OPEN_SHIFT            16
#define PEN_STATE_OPEN_MASK             0xFFFF0000u
#define PEN_STATE_ELIM_OFS              0x34u
#define PEN_STATE_INVALID_MASK          0x0000FFFFu
#define PEN_STATE_INACT_SHIFT           16
#define PEN_STATE_INACT_MASK            0x00FF0000u
#define PEN_STATE_FREE_SHIFT            24
#define PEN_STATE_FREE_MASK             0xFF000000u
#define PEN_STATE_BODY_BEATS_OFS        0x38u
#define PEN_STATE_BODY_BEATS_MASK       0x0000FFFFu
#define PEN_STATE_CRC_OFS               0x3Cu

/* Invalid bitmap at 0x40, open bitmap after it, body after both */
#define PEN_STATE_BITMAP_OFS            0x40u
#define PEN_STATE_BITMAP_BEATS(n)       (((n) + 127u) / 128u)
#define PEN_STATE_ELIM_BODY_BEATS(open) (1u + (open) + ((open) + 3u) / 4u)
#define PEN_STATE_BODY_BEATS_MAX        5121u
#define PEN_STATE_BEATS_MAX             5381u
#define PEN_STATE_AREA_BYTES            86096u

/* Generation word: first beat of scratch slot 0 of a kept state */
#define PEN_GEN_GENERATION_OFS          0x00u
#define PEN_GEN_CRC_OFS                 0x04u
#define PEN_GEN_BYTES                   16u
#define PEN_GEN_NONE                    0u   /* cleared word, no image live */

#endif /* PEN_REGS_H */
