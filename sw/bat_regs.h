/* =============================================================================
 * bat_regs.h: Belfort-ATW register offsets and fields
 * =============================================================================
 */
#ifndef BAT_REGS_H
#define BAT_REGS_H

/* =============================================================================
 * Identification
 * =============================================================================
 */
#define BAT_ID_VALUE 0x42540100u

/* =============================================================================
 * Global registers
 * =============================================================================
 */
#define BAT_ID_OFFSET             0x000u
#define BAT_CTRL_OFFSET           0x004u
#define BAT_STATUS_OFFSET         0x008u
#define BAT_IRQ_STATUS_OFFSET     0x00Cu
#define BAT_IRQ_ENABLE_OFFSET     0x010u
#define BAT_TIME_LO_OFFSET        0x014u
#define BAT_TIME_HI_OFFSET        0x018u
#define BAT_COUNTER_CLEAR_OFFSET  0x01Cu
#define BAT_ACTIVE_WIDTH_OFFSET   0x020u
#define BAT_ACTIVE_HEIGHT_OFFSET  0x024u
#define BAT_FIRST_ACTIVE_OFFSET   0x028u
#define BAT_FRAME_LEAD_OFFSET     0x02Cu
#define BAT_SLICE_LINES_OFFSET    0x030u
#define BAT_LATCH_LEAD_OFFSET     0x034u
#define BAT_LATCH_LEAD0_OFFSET    0x038u
#define BAT_LINE_PERIOD_OFFSET    0x03Cu
#define BAT_PLANE_NX_OFFSET       0x040u
#define BAT_PLANE_NY_OFFSET       0x044u
#define BAT_PLANE_NZ_OFFSET       0x048u
#define BAT_PLANE_INV_DIST_OFFSET 0x04Cu

/* CTRL */
#define BAT_CTRL_ENABLE_SHIFT 0u
#define BAT_CTRL_ENABLE_MASK  0x00000001u

/* STATUS */
#define BAT_STATUS_ACTIVE_SHIFT             0u
#define BAT_STATUS_ACTIVE_MASK              0x00000001u
#define BAT_STATUS_BUFFER_VALID_SHIFT       1u
#define BAT_STATUS_BUFFER_VALID_MASK        0x00000002u
#define BAT_STATUS_SUB_PENDING_SHIFT        2u
#define BAT_STATUS_SUB_PENDING_MASK         0x0000001Cu
#define BAT_STATUS_POSE_ENTRIES_SHIFT       8u
#define BAT_STATUS_POSE_ENTRIES_MASK        0x00000F00u
#define BAT_STATUS_RETIRE_WAITING_SHIFT     12u
#define BAT_STATUS_RETIRE_WAITING_MASK      0x0000F000u
#define BAT_STATUS_MESH_SWAP_PENDING0_SHIFT 16u
#define BAT_STATUS_MESH_SWAP_PENDING0_MASK  0x00010000u
#define BAT_STATUS_MESH_SWAP_PENDING1_SHIFT 17u
#define BAT_STATUS_MESH_SWAP_PENDING1_MASK  0x00020000u
#define BAT_STATUS_MESH_VALID0_SHIFT        18u
#define BAT_STATUS_MESH_VALID0_MASK         0x00040000u
#define BAT_STATUS_MESH_VALID1_SHIFT        19u
#define BAT_STATUS_MESH_VALID1_MASK         0x00080000u

/* COUNTER_CLEAR */
#define BAT_COUNTER_CLEAR_CLEAR_SHIFT 0u
#define BAT_COUNTER_CLEAR_CLEAR_MASK  0x00000001u

/* Frame timing fields */
#define BAT_ACTIVE_WIDTH_PIXELS_SHIFT 0u
#define BAT_ACTIVE_WIDTH_PIXELS_MASK  0x00001FFFu
#define BAT_ACTIVE_HEIGHT_LINES_SHIFT 0u
#define BAT_ACTIVE_HEIGHT_LINES_MASK  0x00001FFFu
#define BAT_FIRST_ACTIVE_LINE_SHIFT   0u
#define BAT_FIRST_ACTIVE_LINE_MASK    0x0000FFFFu
#define BAT_SLICE_LINES_LINES_SHIFT   0u
#define BAT_SLICE_LINES_LINES_MASK    0x000000FFu

/* =============================================================================
 * Pose queue
 * =============================================================================
 */
#define BAT_POSE_QW_OFFSET      0x060u
#define BAT_POSE_QX_OFFSET      0x064u
#define BAT_POSE_QY_OFFSET      0x068u
#define BAT_POSE_QZ_OFFSET      0x06Cu
#define BAT_POSE_TX_OFFSET      0x070u
#define BAT_POSE_TY_OFFSET      0x074u
#define BAT_POSE_TZ_OFFSET      0x078u
#define BAT_POSE_TIME_LO_OFFSET 0x07Cu
#define BAT_POSE_TIME_HI_OFFSET 0x080u
#define BAT_POSE_PUSH_OFFSET    0x084u

#define BAT_POSE_QUEUE_DEPTH 8u

/* =============================================================================
 * Submission queue
 * =============================================================================
 */
#define BAT_SUB_ID_OFFSET       0x0A0u
#define BAT_SUB_FORMAT_OFFSET   0x0A4u
#define BAT_SUB_WIDTH_OFFSET    0x0A8u
#define BAT_SUB_HEIGHT_OFFSET   0x0ACu
#define BAT_SUB_PITCH_OFFSET    0x0B0u
#define BAT_SUB_BASE0_LO_OFFSET 0x0B4u
#define BAT_SUB_BASE0_HI_OFFSET 0x0B8u
#define BAT_SUB_BASE1_LO_OFFSET 0x0BCu
#define BAT_SUB_BASE1_HI_OFFSET 0x0C0u
#define BAT_SUB_QW_OFFSET       0x0C4u
#define BAT_SUB_QX_OFFSET       0x0C8u
#define BAT_SUB_QY_OFFSET       0x0CCu
#define BAT_SUB_QZ_OFFSET       0x0D0u
#define BAT_SUB_TX_OFFSET       0x0D4u
#define BAT_SUB_TY_OFFSET       0x0D8u
#define BAT_SUB_TZ_OFFSET       0x0DCu
#define BAT_SUB_SUBMIT_OFFSET   0x0E0u
#define BAT_RETIRE_ID_OFFSET    0x0E4u
#define BAT_CURRENT_ID_OFFSET   0x0E8u

#define BAT_SUB_QUEUE_DEPTH    4u
#define BAT_RETIRE_FIFO_DEPTH  8u

#define BAT_SUB_ID_ID_SHIFT         0u
#define BAT_SUB_ID_ID_MASK          0x0000FFFFu
#define BAT_SUB_FORMAT_FORMAT_SHIFT 0u
#define BAT_SUB_FORMAT_FORMAT_MASK  0x00000003u
#define BAT_SUB_FORMAT_RGBA8_UNORM  0u
#define BAT_SUB_FORMAT_RGBA8_SRGB   1u
#define BAT_SUB_FORMAT_RGB10A2      2u
#define BAT_SUB_FORMAT_RGBA16F      3u
#define BAT_SUB_WIDTH_TEXELS_SHIFT  0u
#define BAT_SUB_WIDTH_TEXELS_MASK   0x0000FFFFu
#define BAT_SUB_HEIGHT_TEXELS_SHIFT 0u
#define BAT_SUB_HEIGHT_TEXELS_MASK  0x0000FFFFu
#define BAT_SUB_PITCH_BYTES_SHIFT   0u
#define BAT_SUB_PITCH_BYTES_MASK    0x00FFFFFFu
#define BAT_SUB_BASE_HI_ADDR_SHIFT  0u
#define BAT_SUB_BASE_HI_ADDR_MASK   0x000000FFu

/* RETIRE_ID and CURRENT_ID */
#define BAT_RETIRE_ID_ID_SHIFT     0u
#define BAT_RETIRE_ID_ID_MASK      0x0000FFFFu
#define BAT_RETIRE_ID_VALID_SHIFT  31u
#define BAT_RETIRE_ID_VALID_MASK   0x80000000u
#define BAT_CURRENT_ID_ID_SHIFT    0u
#define BAT_CURRENT_ID_ID_MASK     0x0000FFFFu
#define BAT_CURRENT_ID_VALID_SHIFT 31u
#define BAT_CURRENT_ID_VALID_MASK  0x80000000u

/* =============================================================================
 * Per-eye registers
 * =============================================================================
 */
#define BAT_EYE0_BASE    0x100u
#define BAT_EYE1_BASE    0x180u
#define BAT_EYE_BASE(e)  (0x100u + 0x80u * (unsigned)(e))

#define BAT_EYE_SRC_FX_OFFSET       0x00u
#define BAT_EYE_SRC_FY_OFFSET       0x04u
#define BAT_EYE_SRC_CX_OFFSET       0x08u
#define BAT_EYE_SRC_CY_OFFSET       0x0Cu
#define BAT_EYE_EYE_OFS_X_OFFSET    0x10u
#define BAT_EYE_EYE_OFS_Y_OFFSET    0x14u
#define BAT_EYE_EYE_OFS_Z_OFFSET    0x18u
#define BAT_EYE_KMESH_00_OFFSET     0x1Cu
#define BAT_EYE_KMESH_01_OFFSET     0x20u
#define BAT_EYE_KMESH_02_OFFSET     0x24u
#define BAT_EYE_KMESH_10_OFFSET     0x28u
#define BAT_EYE_KMESH_11_OFFSET     0x2Cu
#define BAT_EYE_KMESH_12_OFFSET     0x30u
#define BAT_EYE_KMESH_20_OFFSET     0x34u
#define BAT_EYE_KMESH_21_OFFSET     0x38u
#define BAT_EYE_KMESH_22_OFFSET     0x3Cu
#define BAT_EYE_KMESH_OFFSET(r, c)  (0x1Cu + 4u * (3u * (unsigned)(r) + (unsigned)(c)))
#define BAT_EYE_MESH_BASE_LO_OFFSET 0x40u
#define BAT_EYE_MESH_BASE_HI_OFFSET 0x44u
#define BAT_EYE_MESH_STRIDE_OFFSET  0x48u
#define BAT_EYE_MESH_CELL_OFFSET    0x4Cu
#define BAT_EYE_MESH_SWAP_OFFSET    0x50u
#define BAT_EYE_BORDER_COLOR_OFFSET 0x54u
#define BAT_EYE_FADE_GAIN_OFFSET    0x58u

/* Absolute per-eye addresses */
#define BAT_EYE_REG(e, offset) (BAT_EYE_BASE(e) + (offset))

#define BAT_MESH_BASE_HI_ADDR_SHIFT  0u
#define BAT_MESH_BASE_HI_ADDR_MASK   0x000000FFu
#define BAT_MESH_STRIDE_BYTES_SHIFT  0u
#define BAT_MESH_STRIDE_BYTES_MASK   0x00FFFFFFu
#define BAT_MESH_CELL_SIZE_SHIFT     0u
#define BAT_MESH_CELL_SIZE_MASK      0x00000003u
#define BAT_MESH_CELL_16             0u
#define BAT_MESH_CELL_32             1u
#define BAT_MESH_CELL_64             2u
#define BAT_MESH_SWAP_REQUEST_SHIFT  0u
#define BAT_MESH_SWAP_REQUEST_MASK   0x00000001u
#define BAT_BORDER_COLOR_BLUE_SHIFT  0u
#define BAT_BORDER_COLOR_BLUE_MASK   0x000003FFu
#define BAT_BORDER_COLOR_GREEN_SHIFT 10u
#define BAT_BORDER_COLOR_GREEN_MASK  0x000FFC00u
#define BAT_BORDER_COLOR_RED_SHIFT   20u
#define BAT_BORDER_COLOR_RED_MASK    0x3FF00000u
#define BAT_FADE_GAIN_GAIN_SHIFT     0u
#define BAT_FADE_GAIN_GAIN_MASK      0x000FFFFFu

/* =============================================================================
 * Interrupts
 * =============================================================================
 */
#define BAT_IRQ_UNDERFLOW0_SHIFT   0u
#define BAT_IRQ_UNDERFLOW1_SHIFT   1u
#define BAT_IRQ_FILL_ERROR_SHIFT   2u
#define BAT_IRQ_MESH_ERROR_SHIFT   3u
#define BAT_IRQ_TIMING_ERROR_SHIFT 4u
#define BAT_IRQ_SUB_DROP_SHIFT     5u
#define BAT_IRQ_POSE_DROP_SHIFT    6u
#define BAT_IRQ_STALE_LATCH_SHIFT  7u
#define BAT_IRQ_FRAME_START_SHIFT  8u
#define BAT_IRQ_BAND_ABANDON_SHIFT 9u
#define BAT_IRQ_SUB_RETIRE_SHIFT   10u

#define BAT_IRQ_UNDERFLOW0   0x00000001u
#define BAT_IRQ_UNDERFLOW1   0x00000002u
#define BAT_IRQ_FILL_ERROR   0x00000004u
#define BAT_IRQ_MESH_ERROR   0x00000008u
#define BAT_IRQ_TIMING_ERROR 0x00000010u
#define BAT_IRQ_SUB_DROP     0x00000020u
#define BAT_IRQ_POSE_DROP    0x00000040u
#define BAT_IRQ_STALE_LATCH  0x00000080u
#define BAT_IRQ_FRAME_START  0x00000100u
#define BAT_IRQ_BAND_ABANDON 0x00000200u
#define BAT_IRQ_SUB_RETIRE   0x00000400u
#define BAT_IRQ_ALL          0x000007FFu

/* =============================================================================
 * Global counters
 * =============================================================================
 */
#define BAT_FRAMES_OFFSET            0x200u
#define BAT_POSE_DROPS_OFFSET        0x204u
#define BAT_SUB_DROPS_OFFSET         0x208u
#define BAT_STALE_LATCHES_OFFSET     0x20Cu
#define BAT_TIMING_ERRORS_OFFSET     0x210u
#define BAT_FRAME_RESTARTS_OFFSET    0x214u
#define BAT_LATCH_LAST_OFFSET        0x218u
#define BAT_LATCH_MAX_OFFSET         0x21Cu
#define BAT_MESH_BYTES_LO_OFFSET     0x220u
#define BAT_MESH_BYTES_HI_OFFSET     0x224u
#define BAT_FIRST_ERR_ADDR_LO_OFFSET 0x228u
#define BAT_FIRST_ERR_ADDR_HI_OFFSET 0x22Cu
#define BAT_MESH_ERRORS_OFFSET       0x230u
#define BAT_LATCHES_OFFSET           0x234u
#define BAT_RETIRE_LOST_OFFSET       0x238u

#define BAT_FIRST_ERR_ADDR_HI_VALID_SHIFT 31u
#define BAT_FIRST_ERR_ADDR_HI_VALID_MASK  0x80000000u
#define BAT_FIRST_ERR_ADDR_HI_ADDR_SHIFT  0u
#define BAT_FIRST_ERR_ADDR_HI_ADDR_MASK   0x000000FFu

/* =============================================================================
 * Per-eye counters
 * =============================================================================
 */
#define BAT_EYE_CNT0_BASE    0x300u
#define BAT_EYE_CNT1_BASE    0x340u
#define BAT_EYE_CNT_BASE(e)  (0x300u + 0x40u * (unsigned)(e))
#define BAT_EYE_CNT_REG(e, offset) (BAT_EYE_CNT_BASE(e) + (offset))

#define BAT_EYE_UNDERFLOW_LINES_OFFSET 0x00u
#define BAT_EYE_ABANDONED_BANDS_OFFSET 0x04u
#define BAT_EYE_STEP_STALLS_OFFSET     0x08u
#define BAT_EYE_TAG_STALLS_OFFSET      0x0Cu
#define BAT_EYE_WALK_IDLE_OFFSET       0x10u
#define BAT_EYE_FRAME_BYTES_LO_OFFSET  0x14u
#define BAT_EYE_FRAME_BYTES_HI_OFFSET  0x18u
#define BAT_EYE_FILL_ERRORS_OFFSET     0x1Cu
#define BAT_EYE_LINES_SENT_OFFSET      0x20u

#endif /* BAT_REGS_H */
