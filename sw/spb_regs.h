/* =============================================================================
 * spb_regs.h : Sprayberry-NBLDPC registers and memory formats
 * =============================================================================
 *
 * Register offsets are byte offsets from the block's APB base. A one-bit field
 * is given as its mask. A wider field is given as _SHIFT and _MASK, with the
 * mask in place. Interrupt causes are bit numbers of IRQ_STATUS and
 * IRQ_ENABLE.
 */
#ifndef SPB_REGS_H
#define SPB_REGS_H

#include <stdint.h>

#define SPB_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define SPB_SET(field, x)     ((((uint32_t)(x)) << field##_SHIFT) & field##_MASK)

/* -----------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define SPB_ID                          0x000u
#define SPB_VERSION                     0x004u
#define SPB_CTRL                        0x008u
#define SPB_STATUS                      0x00Cu
#define SPB_IRQ_STATUS                  0x010u
#define SPB_IRQ_ENABLE                  0x014u
#define SPB_SHADOW_FREE                 0x018u
#define SPB_VALIDATE_DONE               0x01Cu
#define SPB_ABORT                       0x020u
#define SPB_ACCEPTED                    0x024u
#define SPB_COMPLETED                   0x028u
#define SPB_ERROR_INFO                  0x02Cu

#define SPB_ID_VALUE                    0x53504231u

#define SPB_VERSION_VALUE               0x00000100u
#define SPB_VERSION_NUMBER_SHIFT        0
#define SPB_VERSION_NUMBER_MASK         0x0000FFFFu
#define SPB_VERSION_OFFLOAD_SHIFT       16
#define SPB_VERSION_OFFLOAD             0x00010000u

#define SPB_CTRL_ENABLE_SHIFT           0
#define SPB_CTRL_ENABLE                 0x00000001u

#define SPB_STATUS_IDLE_SHIFT           0
#define SPB_STATUS_IDLE                 0x00000001u
#define SPB_STATUS_IN_FLIGHT_SHIFT      8
#define SPB_STATUS_IN_FLIGHT_MASK       0x0000FF00u

#define SPB_SLOT_MASK_ALL               0x000000FFu   /* SHADOW_FREE, VALIDATE_DONE */

#define SPB_ABORT_TAG_SHIFT             0
#define SPB_ABORT_TAG_MASK              0x0000FFFFu
#define SPB_ABORT_RING_SHIFT            16
#define SPB_ABORT_RING_MASK             0x00030000u
#define SPB_ABORT_GO_SHIFT              31
#define SPB_ABORT_GO                    0x80000000u

#define SPB_ERROR_INFO_RING_SHIFT       0
#define SPB_ERROR_INFO_RING_MASK        0x00000003u
#define SPB_ERROR_INFO_WRITE_SHIFT      2
#define SPB_ERROR_INFO_WRITE            0x00000004u
#define SPB_ERROR_INFO_DESC_SHIFT       3
#define SPB_ERROR_INFO_DESC             0x00000008u
#define SPB_ERROR_INFO_CPL_SHIFT        4
#define SPB_ERROR_INFO_CPL              0x00000010u

/* -----------------------------------------------------------------------------
 * Interrupt causes (bit numbers)
 * -------------------------------------------------------------------------- */
#define SPB_IRQ_COMPLETION              0
#define SPB_IRQ_SHADOW_FREE             1
#define SPB_IRQ_VALIDATE_DONE           2
#define SPB_IRQ_DESC_ERROR              3
#define SPB_IRQ_CPL_ERROR               4
#define SPB_IRQ_BURST_ERROR             5
#define SPB_IRQ_DATA_ERROR              6
#define SPB_IRQ_COUNT                   7
#define SPB_IRQ_MASK_ALL                0x0000007Fu

/* -----------------------------------------------------------------------------
 * Slot registers
 * -------------------------------------------------------------------------- */
#define SPB_SLOT_COUNT                  8
#define SPB_SLOT_BASE                   0x100u
#define SPB_SLOT_STRIDE                 0x040u
#define SPB_SLOT_ADDR(slot, offset)     (SPB_SLOT_BASE + SPB_SLOT_STRIDE * (uint32_t)(slot) + (offset))

#define SPB_SLOT_CMD                    0x00u
#define SPB_SLOT_STATUS                 0x04u
#define SPB_SLOT_REFCNT                 0x08u
#define SPB_SLOT_FIELD                  0x0Cu
#define SPB_SLOT_SIZE                   0x10u
#define SPB_SLOT_DECODE                 0x14u
#define SPB_SLOT_PUNCT01                0x18u
#define SPB_SLOT_PUNCT23                0x1Cu
#define SPB_SLOT_EDGES                  0x20u
#define SPB_SLOT_EDGE_PTR               0x24u
#define SPB_SLOT_EDGE_DATA              0x28u
#define SPB_SLOT_LAYERS                 0x2Cu

#define SPB_SLOT_CMD_SHIFT              0
#define SPB_SLOT_CMD_MASK               0x00000003u
#define SPB_SLOT_CMD_VALIDATE           1u
#define SPB_SLOT_CMD_COMMIT             2u

#define SPB_SLOT_STATUS_ACTIVE_GEN_SHIFT        0
#define SPB_SLOT_STATUS_ACTIVE_GEN_MASK         0x000000FFu
#define SPB_SLOT_STATUS_ACTIVE_COMMITTED_SHIFT  8
#define SPB_SLOT_STATUS_ACTIVE_COMMITTED        0x00000100u
#define SPB_SLOT_STATUS_ACTIVE_BAD_SHIFT        9
#define SPB_SLOT_STATUS_ACTIVE_BAD              0x00000200u
#define SPB_SLOT_STATUS_ACTIVE_CAUSE_SHIFT      10
#define SPB_SLOT_STATUS_ACTIVE_CAUSE_MASK       0x00003C00u
#define SPB_SLOT_STATUS_SHADOW_WRITABLE_SHIFT   14
#define SPB_SLOT_STATUS_SHADOW_WRITABLE         0x00004000u
#define SPB_SLOT_STATUS_SHADOW_STATE_SHIFT      16
#define SPB_SLOT_STATUS_SHADOW_STATE_MASK       0x00030000u
#define SPB_SLOT_STATUS_SHADOW_CAUSE_SHIFT      18
#define SPB_SLOT_STATUS_SHADOW_CAUSE_MASK       0x003C0000u
#define SPB_SLOT_STATUS_ACTIVE_COPY_SHIFT       22
#define SPB_SLOT_STATUS_ACTIVE_COPY             0x00400000u

#define SPB_SHADOW_DIRTY                0u
#define SPB_SHADOW_VALIDATING           1u
#define SPB_SHADOW_GOOD                 2u
#define SPB_SHADOW_BAD                  3u

#define SPB_SLOT_REFCNT_ACTIVE_SHIFT    0
#define SPB_SLOT_REFCNT_ACTIVE_MASK     0x000000FFu
#define SPB_SLOT_REFCNT_SHADOW_SHIFT    8
#define SPB_SLOT_REFCNT_SHADOW_MASK     0x0000FF00u

#define SPB_SLOT_FIELD_M_SHIFT          0
#define SPB_SLOT_FIELD_M_MASK           0x0000000Fu
#define SPB_SLOT_FIELD_POLY_SHIFT       16
#define SPB_SLOT_FIELD_POLY_MASK        0x01FF0000u

#define SPB_SLOT_SIZE_N_SHIFT           0
#define SPB_SLOT_SIZE_N_MASK            0x000003FFu
#define SPB_SLOT_SIZE_M_SHIFT           16
#define SPB_SLOT_SIZE_M_MASK            0x03FF0000u

#define SPB_SLOT_DECODE_NM_SHIFT        0
#define SPB_SLOT_DECODE_NM_MASK         0x0000003Fu
#define SPB_SLOT_DECODE_BUDGET_SHIFT    8
#define SPB_SLOT_DECODE_BUDGET_MASK     0x00007F00u
#define SPB_SLOT_DECODE_OFFSET_SHIFT    16
#define SPB_SLOT_DECODE_OFFSET_MASK     0x007F0000u
#define SPB_SLOT_DECODE_ITERS_SHIFT     24
#define SPB_SLOT_DECODE_ITERS_MASK      0x3F000000u

#define SPB_SLOT_PUNCT_LO_SHIFT         0             /* P(0) in PUNCT01, P(2) in PUNCT23 */
#define SPB_SLOT_PUNCT_LO_MASK          0x000003FFu
#define SPB_SLOT_PUNCT_HI_SHIFT         16            /* P(1) in PUNCT01, P(3) in PUNCT23 */
#define SPB_SLOT_PUNCT_HI_MASK          0x03FF0000u

#define SPB_SLOT_EDGES_COUNT_SHIFT      0
#define SPB_SLOT_EDGES_COUNT_MASK       0x00000FFFu
#define SPB_SLOT_EDGES_ENCODABLE_SHIFT  16
#define SPB_SLOT_EDGES_ENCODABLE        0x00010000u

#define SPB_SLOT_EDGE_PTR_SHIFT         0
#define SPB_SLOT_EDGE_PTR_MASK          0x00000FFFu

#define SPB_SLOT_LAYERS_SHIFT           0
#define SPB_SLOT_LAYERS_MASK            0x000003FFu

/* -----------------------------------------------------------------------------
 * Edge table entry (EDGE_DATA)
 * -------------------------------------------------------------------------- */
#define SPB_EDGE_COL_SHIFT              0
#define SPB_EDGE_COL_MASK               0x000003FFu
#define SPB_EDGE_COEF_SHIFT             10
#define SPB_EDGE_COEF_MASK              0x0003FC00u
#define SPB_EDGE_ROW_LAST_SHIFT         18
#define SPB_EDGE_ROW_LAST               0x00040000u
#define SPB_EDGE_LAYER_LAST_SHIFT       19
#define SPB_EDGE_LAYER_LAST             0x00080000u
#define SPB_EDGE_LINK_SHIFT             20
#define SPB_EDGE_LINK_MASK              0xFFF00000u
#define SPB_EDGE_SW_MASK                0x000FFFFFu   /* bits software writes */

/* -----------------------------------------------------------------------------
 * Profile limits
 * -------------------------------------------------------------------------- */
#define SPB_N_MAX                       682
#define SPB_CODE_BITS_MAX               4096
#define SPB_M_MAX                       512
#define SPB_L_MAX                       512
#define SPB_E_MAX                       2728
#define SPB_ROW_DEG_MIN                 2
#define SPB_ROW_DEG_MAX                 12
#define SPB_COL_DEG_MAX                 4
#define SPB_ROWS_PER_LAYER_MAX          8
#define SPB_NM_MIN                      8
#define SPB_NM_MAX                      32
#define SPB_ITER_LIMIT_MAX              63

/* -----------------------------------------------------------------------------
 * Ring registers (Offload)
 * -------------------------------------------------------------------------- */
#define SPB_RING_COUNT                  4
#define SPB_RING_BASE                   0x400u
#define SPB_RING_STRIDE                 0x040u
#define SPB_RING_ADDR(ring, offset)     (SPB_RING_BASE + SPB_RING_STRIDE * (uint32_t)(ring) + (offset))

#define SPB_RING_SQ_BASE_LO             0x00u
#define SPB_RING_SQ_BASE_HI             0x04u
#define SPB_RING_SQ_SIZE                0x08u
#define SPB_RING_SQ_TAIL                0x0Cu
#define SPB_RING_SQ_HEAD                0x10u
#define SPB_RING_CQ_BASE_LO             0x14u
#define SPB_RING_CQ_BASE_HI             0x18u
#define SPB_RING_CQ_SIZE                0x1Cu
#define SPB_RING_CQ_HEAD                0x20u
#define SPB_RING_CQ_TAIL                0x24u
#define SPB_RING_CTRL                   0x28u
#define SPB_RING_STATUS                 0x2Cu

#define SPB_RING_SQ_BASE_LO_SHIFT       5
#define SPB_RING_SQ_BASE_LO_MASK        0xFFFFFFE0u
#define SPB_RING_CQ_BASE_LO_SHIFT       4
#define SPB_RING_CQ_BASE_LO_MASK        0xFFFFFFF0u
#define SPB_RING_BASE_HI_SHIFT          0
#define SPB_RING_BASE_HI_MASK           0x000000FFu
#define SPB_RING_SIZE_SHIFT             0             /* log2 of entries, 1 to 12 */
#define SPB_RING_SIZE_MASK              0x0000000Fu
#define SPB_RING_SIZE_LOG2_MIN          1
#define SPB_RING_SIZE_LOG2_MAX          12
#define SPB_RING_INDEX_SHIFT            0
#define SPB_RING_INDEX_MASK             0x00000FFFu

#define SPB_RING_CTRL_ENABLE_SHIFT      0
#define SPB_RING_CTRL_ENABLE            0x00000001u
#define SPB_RING_CTRL_PRIORITY_SHIFT    1
#define SPB_RING_CTRL_PRIORITY_MASK     0x00000006u

#define SPB_RING_STATUS_DESC_ERROR_SHIFT 0
#define SPB_RING_STATUS_DESC_ERROR      0x00000001u
#define SPB_RING_STATUS_CPL_ERROR_SHIFT 1
#define SPB_RING_STATUS_CPL_ERROR       0x00000002u
#define SPB_RING_STATUS_STOPPED_SHIFT   2
#define SPB_RING_STATUS_STOPPED         0x00000004u
#define SPB_RING_STATUS_HELD_SHIFT      8
#define SPB_RING_STATUS_HELD_MASK       0x0000FF00u

#define SPB_RING_JOBS_MAX               16            /* jobs one ring holds */

/* -----------------------------------------------------------------------------
 * Descriptor (32 bytes, eight little-endian words)
 * -------------------------------------------------------------------------- */
#define SPB_DESC_BYTES                  32
#define SPB_DESC_WORDS                  8

#define SPB_DESC_W_CTRL                 0
#define SPB_DESC_W_IN_ADDR_LO           1
#define SPB_DESC_W_IN_ADDR_HI           2
#define SPB_DESC_W_LENGTH               3
#define SPB_DESC_W_OUT_ADDR_LO          4
#define SPB_DESC_W_OUT_ADDR_HI          5
#define SPB_DESC_W_HARQ_ADDR_LO         6
#define SPB_DESC_W_HARQ_ADDR_HI         7

#define SPB_DESC_OP_SHIFT               0
#define SPB_DESC_OP_ENCODE              0x00000001u
#define SPB_DESC_SLOT_SHIFT             1
#define SPB_DESC_SLOT_MASK              0x0000000Eu
#define SPB_DESC_RV_SHIFT               4
#define SPB_DESC_RV_MASK                0x00000030u
#define SPB_DESC_HARQ_SHIFT             6
#define SPB_DESC_HARQ_MASK              0x000003C0u
#define SPB_DESC_NEW_DATA_SHIFT         10
#define SPB_DESC_NEW_DATA               0x00000400u
#define SPB_DESC_TAG_SHIFT              16
#define SPB_DESC_TAG_MASK               0xFFFF0000u
#define SPB_DESC_ADDR_HI_SHIFT          0             /* words 2, 5 and 7 */
#define SPB_DESC_ADDR_HI_MASK           0x000000FFu
#define SPB_DESC_LENGTH_SHIFT           0
#define SPB_DESC_LENGTH_MASK            0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Completion record (16 bytes, four little-endian words)
 * -------------------------------------------------------------------------- */
#define SPB_CPL_BYTES                   16
#define SPB_CPL_WORDS                   4

#define SPB_CPL_W_RESULT                0
#define SPB_CPL_W_JOB                   1
#define SPB_CPL_W_SEQ                   2
#define SPB_CPL_W_PHASE                 3

#define SPB_CPL_TAG_SHIFT               0             /* word 0 */
#define SPB_CPL_TAG_MASK                0x0000FFFFu
#define SPB_CPL_STATUS_SHIFT            16
#define SPB_CPL_STATUS_MASK             0x00030000u
#define SPB_CPL_ITERS_SHIFT             18
#define SPB_CPL_ITERS_MASK              0x00FC0000u
#define SPB_CPL_GEN_SHIFT               24
#define SPB_CPL_GEN_MASK                0xFF000000u
#define SPB_CPL_CAUSE_SHIFT             0             /* word 1 */
#define SPB_CPL_CAUSE_MASK              0x0000000Fu
#define SPB_CPL_HARQ_ERASED_SHIFT       4
#define SPB_CPL_HARQ_ERASED             0x00000010u
#define SPB_CPL_OP_SHIFT                5
#define SPB_CPL_OP_ENCODE               0x00000020u
#define SPB_CPL_SLOT_SHIFT              6
#define SPB_CPL_SLOT_MASK               0x000001C0u
#define SPB_CPL_SEQ_SHIFT               0             /* word 2 */
#define SPB_CPL_SEQ_MASK                0x0000FFFFu
#define SPB_CPL_PHASE_SHIFT             0             /* word 3 */
#define SPB_CPL_PHASE                   0x00000001u

/* -----------------------------------------------------------------------------
 * Inline burst header (axis_in_tuser, 48 bits)
 * -------------------------------------------------------------------------- */
#define SPB_BURST_TAG_SHIFT             0
#define SPB_BURST_TAG_MASK              0x00000000FFFFull
#define SPB_BURST_SLOT_SHIFT            16
#define SPB_BURST_SLOT_MASK             0x000000070000ull
#define SPB_BURST_RV_SHIFT              19
#define SPB_BURST_RV_MASK               0x000000180000ull
#define SPB_BURST_HARQ_SHIFT            21
#define SPB_BURST_HARQ_MASK             0x000001E00000ull
#define SPB_BURST_NEW_DATA_SHIFT        25
#define SPB_BURST_NEW_DATA              0x000002000000ull
#define SPB_BURST_LLR_COUNT_SHIFT       26
#define SPB_BURST_LLR_COUNT_MASK        0x007FFC000000ull
#define SPB_BURST_LLRS_PER_BEAT         8

/* -----------------------------------------------------------------------------
 * Inline output packet header (beat 0, 64 bits)
 * -------------------------------------------------------------------------- */
#define SPB_OUT_TAG_SHIFT               0
#define SPB_OUT_TAG_MASK                0x000000000000FFFFull
#define SPB_OUT_STATUS_SHIFT            16
#define SPB_OUT_STATUS_MASK             0x0000000000030000ull
#define SPB_OUT_ITERS_SHIFT             18
#define SPB_OUT_ITERS_MASK              0x0000000000FC0000ull
#define SPB_OUT_GEN_SHIFT               24
#define SPB_OUT_GEN_MASK                0x00000000FF000000ull
#define SPB_OUT_CAUSE_SHIFT             32
#define SPB_OUT_CAUSE_MASK              0x0000000F00000000ull
#define SPB_OUT_HARQ_ERASED_SHIFT       36
#define SPB_OUT_HARQ_ERASED             0x0000001000000000ull
#define SPB_OUT_SLOT_SHIFT              37
#define SPB_OUT_SLOT_MASK               0x000000E000000000ull
#define SPB_OUT_INFO_BITS_SHIFT         40
#define SPB_OUT_INFO_BITS_MASK          0x001FFF0000000000ull
#define SPB_OUT_BITS_PER_BEAT           64

/* -----------------------------------------------------------------------------
 * Job statuses, job causes and profile causes
 * -------------------------------------------------------------------------- */
#define SPB_ST_CONVERGED                0u
#define SPB_ST_FAILED                   1u
#define SPB_ST_ABORTED                  2u
#define SPB_ST_BAD_PROFILE              3u

#define SPB_CAUSE_NONE                  0u
#define SPB_CAUSE_PROFILE_BAD           1u
#define SPB_CAUSE_NOT_COMMITTED         2u
#define SPB_CAUSE_LENGTH                3u
#define SPB_CAUSE_SW_ABORT              4u
#define SPB_CAUSE_AXI_READ              5u
#define SPB_CAUSE_AXI_WRITE             6u
#define SPB_CAUSE_NOT_ENCODABLE         7u

#define SPB_PROF_OK                     0u
#define SPB_PROF_FIELD                  1u
#define SPB_PROF_POLY                   2u
#define SPB_PROF_LENGTH                 3u
#define SPB_PROF_HEADER                 4u
#define SPB_PROF_EDGE_COUNT             5u
#define SPB_PROF_COL_INDEX              6u
#define SPB_PROF_COEF                   7u
#define SPB_PROF_ROW_WEIGHT             8u
#define SPB_PROF_ROW_COUNT              9u
#define SPB_PROF_LAYER                  10u
#define SPB_PROF_SHARED_COL             11u
#define SPB_PROF_COL_WEIGHT             12u
#define SPB_PROF_PIVOT                  13u

#define SPB_OP_DECODE                   0u
#define SPB_OP_ENCODE                   1u

#endif /* SPB_REGS_H */
