// =============================================================================
// usk_regs.h : Ustka-CCL register map and record layout
// =============================================================================

#ifndef USK_REGS_H
#define USK_REGS_H

#include <stdint.h>

// =============================================================================
// Global registers
// =============================================================================
#define USK_ID                        0x000u
#define USK_BUILD                     0x004u
#define USK_CTRL                      0x008u
#define USK_STATUS                    0x00Cu
#define USK_ERR_IRQ                   0x010u
#define USK_ERR_IRQ_EN                0x014u
#define USK_ERRLOG_COUNT              0x020u
#define USK_ERRLOG_HEAD0              0x024u
#define USK_ERRLOG_HEAD1              0x028u
#define USK_ERRLOG_POP                0x02Cu
#define USK_ECC_CORR                  0x030u
#define USK_ECC_UNCORR                0x034u
#define USK_INJECT                    0x038u
#define USK_INJECT_BITS               0x03Cu
#define USK_LUT_ADDR                  0x040u
#define USK_LUT_DATA                  0x044u

#define USK_ID_VALUE                  0x55530101u

// ID
#define USK_ID_MINOR_SHIFT            0
#define USK_ID_MINOR_MASK             (0xFFu << USK_ID_MINOR_SHIFT)
#define USK_ID_MAJOR_SHIFT            8
#define USK_ID_MAJOR_MASK             (0xFFu << USK_ID_MAJOR_SHIFT)
#define USK_ID_BLOCK_SHIFT            16
#define USK_ID_BLOCK_MASK             (0xFFFFu << USK_ID_BLOCK_SHIFT)
#define USK_ID_BLOCK                  0x5553u

// BUILD
#define USK_BUILD_GRAY_STAGE          (1u << 0)
#define USK_BUILD_MORPH               (1u << 1)
#define USK_BUILD_GRAY_STATS          (1u << 2)
#define USK_BUILD_LABEL_IMAGE         (1u << 3)
#define USK_BUILD_RELABEL             (1u << 4)
#define USK_BUILD_LOG2_LABELS_SHIFT   8
#define USK_BUILD_LOG2_LABELS_MASK    (0xFFu << USK_BUILD_LOG2_LABELS_SHIFT)
#define USK_BUILD_LOG2_WIDTH_SHIFT    16
#define USK_BUILD_LOG2_WIDTH_MASK     (0xFFu << USK_BUILD_LOG2_WIDTH_SHIFT)
#define USK_BUILD_LOG2_HEIGHT_SHIFT   24
#define USK_BUILD_LOG2_HEIGHT_MASK    (0xFFu << USK_BUILD_LOG2_HEIGHT_SHIFT)

// CTRL
#define USK_CTRL_ENABLE               (1u << 0)

// STATUS
#define USK_STATUS_SLOTS_SHIFT        0
#define USK_STATUS_SLOTS_MASK         (0xFu << USK_STATUS_SLOTS_SHIFT)
#define USK_STATUS_RELABEL_JOBS_SHIFT 4
#define USK_STATUS_RELABEL_JOBS_MASK  (0x7u << USK_STATUS_RELABEL_JOBS_SHIFT)

// ERR_IRQ and ERR_IRQ_EN
#define USK_ERR_IRQ_ENTRY             (1u << 0)
#define USK_ERR_IRQ_OVERFLOW          (1u << 1)

// ERRLOG_COUNT
#define USK_ERRLOG_HELD_SHIFT         0
#define USK_ERRLOG_HELD_MASK          (0xFFu << USK_ERRLOG_HELD_SHIFT)
#define USK_ERRLOG_LOST_SHIFT         16
#define USK_ERRLOG_LOST_MASK          (0xFFFFu << USK_ERRLOG_LOST_SHIFT)

// ERRLOG_HEAD0
#define USK_ERRLOG_CODE_SHIFT         0
#define USK_ERRLOG_CODE_MASK          (0x1Fu << USK_ERRLOG_CODE_SHIFT)
#define USK_ERRLOG_CAMERA_SHIFT       8
#define USK_ERRLOG_CAMERA_MASK        (0x3u << USK_ERRLOG_CAMERA_SHIFT)
#define USK_ERRLOG_SEQ_SHIFT          16
#define USK_ERRLOG_SEQ_MASK           (0xFFFFu << USK_ERRLOG_SEQ_SHIFT)

// ERRLOG_HEAD1
#define USK_ERRLOG_DETAIL_SHIFT       0
#define USK_ERRLOG_DETAIL_MASK        (0xFFFFu << USK_ERRLOG_DETAIL_SHIFT)
#define USK_ERRLOG_VALID              (1u << 31)

// INJECT
#define USK_INJECT_ARM                (1u << 0)
#define USK_INJECT_MEM_SHIFT          1
#define USK_INJECT_MEM_MASK           (0x7u << USK_INJECT_MEM_SHIFT)
#define USK_INJECT_DOUBLE             (1u << 4)
#define USK_INJECT_REFUSED            (1u << 5)

// INJECT_BITS
#define USK_INJECT_FIRST_SHIFT        0
#define USK_INJECT_FIRST_MASK         (0x3FFu << USK_INJECT_FIRST_SHIFT)
#define USK_INJECT_SECOND_SHIFT       16
#define USK_INJECT_SECOND_MASK        (0x3FFu << USK_INJECT_SECOND_SHIFT)

// LUT_ADDR and LUT_DATA
#define USK_LUT_INDEX_SHIFT           0
#define USK_LUT_INDEX_MASK            (0xFFFu << USK_LUT_INDEX_SHIFT)
#define USK_LUT_PAGE                  (1u << 12)
#define USK_LUT_BIT                   (1u << 0)

// =============================================================================
// Protected memories and error codes
// =============================================================================
#define USK_MEM_EQUIV                 0u
#define USK_MEM_PARENT                1u
#define USK_MEM_MERGE_LOG             2u
#define USK_MEM_FEATURE               3u
#define USK_MEM_FREE_LIST             4u
#define USK_MEM_RUN_MARKS             5u

#define USK_ERR_SHORT_LINE            1u
#define USK_ERR_LONG_LINE             2u
#define USK_ERR_NO_SOF                3u
#define USK_ERR_EARLY_SOF             4u
#define USK_ERR_EXTRA_LINE            5u
#define USK_ERR_TIMEOUT               6u
#define USK_ERR_ECC_DOUBLE            7u
#define USK_ERR_EXHAUSTED             8u
#define USK_ERR_RING_FULL             9u
#define USK_ERR_SLVERR                10u
#define USK_ERR_DECERR                11u
#define USK_ERR_STRAY_RESP            12u
#define USK_ERR_WATCH_FULL            13u
#define USK_ERR_LIMG_FULL             14u
#define USK_ERR_RESTART_DROP          15u
#define USK_ERR_RELABEL_DROP          16u
#define USK_ERR_RELABEL_ABORT         17u
#define USK_ERR_RELABEL_READ          18u
#define USK_ERR_RELABEL_WRITE         19u

// =============================================================================
// Camera registers
// =============================================================================
#define USK_CAMERAS                   4u
#define USK_CAM_BASE(c)               (0x100u + 0x80u * (uint32_t)(c))

#define USK_CAM_CTRL                  0x00u
#define USK_CAM_SELECT                0x04u
#define USK_CAM_RING_BASE_LO          0x08u
#define USK_CAM_RING_BASE_HI          0x0Cu
#define USK_CAM_RING_SIZE             0x10u
#define USK_CAM_RING_HEAD             0x14u
#define USK_CAM_RING_TAIL             0x18u
#define USK_CAM_STATUS                0x1Cu
#define USK_CAM_IRQ                   0x20u
#define USK_CAM_IRQ_EN                0x24u
#define USK_CAM_FRAMES                0x28u
#define USK_CAM_DROPS                 0x2Cu
#define USK_CAM_TRUNCS                0x30u
#define USK_CAM_LIMG_BASE_LO          0x34u
#define USK_CAM_LIMG_BASE_HI          0x38u
#define USK_CAM_LIMG_STRIDE           0x3Cu
#define USK_CAM_REMAP_BASE_LO         0x40u
#define USK_CAM_REMAP_BASE_HI         0x44u
#define USK_CAM_SEQ                   0x48u
#define USK_CAM_FINAL_BASE_LO         0x4Cu
#define USK_CAM_FINAL_BASE_HI         0x50u
#define USK_CAM_FINAL_STRIDE          0x54u
#define USK_CAM_RELABEL_STATUS        0x58u
#define USK_CAM_RELABEL_DROPS         0x5Cu

#define USK_CAM_REG(c, offset)        (USK_CAM_BASE(c) + (offset))

// CAM_CTRL
#define USK_CAM_CTRL_ENABLE           (1u << 0)
#define USK_CAM_CTRL_RESTART          (1u << 1)

// CAM_SELECT
#define USK_CAM_SELECT_SET_MASK       0x7u

// RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_HEAD, RING_TAIL
#define USK_RING_BASE_LO_MASK         0xFFFFFFC0u
#define USK_RING_BASE_HI_MASK         0xFFu
#define USK_RING_INDEX_MASK           0x00FFFFFFu
#define USK_RING_SLOT_BYTES           64u

// LIMG_BASE_LO, LIMG_BASE_HI, LIMG_STRIDE, REMAP_BASE_LO, REMAP_BASE_HI
#define USK_LIMG_BASE_LO_MASK         0xFFFFFFC0u
#define USK_LIMG_BASE_HI_MASK         0xFFu
#define USK_LIMG_STRIDE_MASK          0x00FFFFC0u
#define USK_REMAP_BASE_LO_MASK        0xFFFFFFC0u
#define USK_REMAP_BASE_HI_MASK        0xFFu

// Label image pixels and remap table entries are 16-bit little-endian
// halfwords. The table is written in 64-byte blocks.
#define USK_LIMG_PIXEL_BYTES          2u
#define USK_LIMG_NONE                 0xFFFFu
#define USK_LIMG_MAX_IDS              65534u
#define USK_REMAP_BLOCK_BYTES         64u

// FINAL_BASE_LO, FINAL_BASE_HI, FINAL_STRIDE
#define USK_FINAL_BASE_LO_MASK        0xFFFFFFC0u
#define USK_FINAL_BASE_HI_MASK        0xFFu
#define USK_FINAL_STRIDE_MASK         0x00FFFFC0u

// Final image pixels: the record's ring index within the frame, or one of
// the two codes below
#define USK_FINAL_BACKGROUND          0xFFFFu
#define USK_FINAL_DROPPED             0xFFFEu

// RELABEL_STATUS
#define USK_RELABEL_SEQ_SHIFT         0
#define USK_RELABEL_SEQ_MASK          (0xFFFFu << USK_RELABEL_SEQ_SHIFT)
#define USK_RELABEL_OUTCOME_SHIFT     16
#define USK_RELABEL_OUTCOME_MASK      (0x7u << USK_RELABEL_OUTCOME_SHIFT)
#define USK_RELABEL_NONE              0u
#define USK_RELABEL_DONE              1u
#define USK_RELABEL_DROPPED           2u
#define USK_RELABEL_ABORTED           3u
#define USK_RELABEL_INVALID           4u
#define USK_RELABEL_READ_ERROR        5u
#define USK_RELABEL_WRITE_ERROR       6u

// Relabel reads and final-image writes use this AXI ID
#define USK_RELABEL_AXI_ID            4u

// CAM_STATUS
#define USK_CAM_STATUS_HALTED         (1u << 0)

// CAM_IRQ and CAM_IRQ_EN
#define USK_CAM_IRQ_FRAME             (1u << 0)
#define USK_CAM_IRQ_DROP              (1u << 1)
#define USK_CAM_IRQ_HALT              (1u << 2)
#define USK_CAM_IRQ_TRUNC             (1u << 3)
#define USK_CAM_IRQ_RELABEL           (1u << 4)

// CAM_SEQ
#define USK_CAM_SEQ_MASK              0xFFFFu

// =============================================================================
// Context sets
// =============================================================================
#define USK_SETS                      8u
#define USK_SET_BASE(c, s)            (0x1000u + 0x400u * (uint32_t)(c) + 0x80u * (uint32_t)(s))

#define USK_SET_FRAME_SIZE            0x00u
#define USK_SET_TIMEOUT               0x04u
#define USK_SET_THRESH                0x08u
#define USK_SET_CLASSIFY              0x0Cu
#define USK_SET_ROI_ENABLE            0x10u
#define USK_SET_MORPH                 0x14u
#define USK_SET_AREA_MIN              0x18u
#define USK_SET_AREA_MAX              0x1Cu
#define USK_SET_OPTIONS               0x20u
#define USK_SET_ROI_X(r)              (0x40u + 8u * (uint32_t)(r))
#define USK_SET_ROI_Y(r)              (0x44u + 8u * (uint32_t)(r))
#define USK_ROIS                      8u

#define USK_SET_REG(c, s, offset)     (USK_SET_BASE(c, s) + (offset))

// SET_FRAME_SIZE
#define USK_FRAME_WIDTH_SHIFT         0
#define USK_FRAME_WIDTH_MASK          (0x3FFFu << USK_FRAME_WIDTH_SHIFT)
#define USK_FRAME_HEIGHT_SHIFT        16
#define USK_FRAME_HEIGHT_MASK         (0x3FFFu << USK_FRAME_HEIGHT_SHIFT)

// SET_TIMEOUT
#define USK_TIMEOUT_MASK              0x00FFFFFFu

// SET_THRESH
#define USK_THRESH_LOW_SHIFT          0
#define USK_THRESH_LOW_MASK           (0xFFFu << USK_THRESH_LOW_SHIFT)
#define USK_THRESH_HIGH_SHIFT         16
#define USK_THRESH_HIGH_MASK          (0xFFFu << USK_THRESH_HIGH_SHIFT)

// SET_CLASSIFY
#define USK_CLASSIFY_THR_SRC_SHIFT    0
#define USK_CLASSIFY_THR_SRC_MASK     (0x7u << USK_CLASSIFY_THR_SRC_SHIFT)
#define USK_CLASSIFY_LUT_A_SHIFT      4
#define USK_CLASSIFY_LUT_A_MASK       (0x7u << USK_CLASSIFY_LUT_A_SHIFT)
#define USK_CLASSIFY_LUT_B_SHIFT      8
#define USK_CLASSIFY_LUT_B_MASK       (0x7u << USK_CLASSIFY_LUT_B_SHIFT)
#define USK_CLASSIFY_LUT_PAIR         (1u << 12)
#define USK_CLASSIFY_LUT_PAGE         (1u << 13)
#define USK_CLASSIFY_COMBINE_SHIFT    16
#define USK_CLASSIFY_COMBINE_MASK     (0x7u << USK_CLASSIFY_COMBINE_SHIFT)
#define USK_CLASSIFY_INVERT           (1u << 20)
#define USK_CLASSIFY_SOBEL_SHIFT      24
#define USK_CLASSIFY_SOBEL_MASK       (0x3u << USK_CLASSIFY_SOBEL_SHIFT)

#define USK_SRC_RAW                   0u
#define USK_SRC_SMOOTH                1u
#define USK_SRC_SOBEL                 2u
#define USK_SRC_MAX                   3u
#define USK_SRC_MIN                   4u

#define USK_COMBINE_THRESH            0u
#define USK_COMBINE_LUT               1u
#define USK_COMBINE_AND               2u
#define USK_COMBINE_OR                3u
#define USK_COMBINE_XOR               4u

// SET_ROI_ENABLE
#define USK_ROI_ENABLE_MASK           0xFFu

// SET_MORPH
#define USK_MORPH0_MASK_SHIFT         0
#define USK_MORPH0_MASK_MASK          (0x1FFu << USK_MORPH0_MASK_SHIFT)
#define USK_MORPH0_MODE_SHIFT         9
#define USK_MORPH0_MODE_MASK          (0x3u << USK_MORPH0_MODE_SHIFT)
#define USK_MORPH1_MASK_SHIFT         16
#define USK_MORPH1_MASK_MASK          (0x1FFu << USK_MORPH1_MASK_SHIFT)
#define USK_MORPH1_MODE_SHIFT         25
#define USK_MORPH1_MODE_MASK          (0x3u << USK_MORPH1_MODE_SHIFT)

#define USK_MORPH_PASS                0u
#define USK_MORPH_ERODE               1u
#define USK_MORPH_DILATE              2u

// SET_AREA_MIN and SET_AREA_MAX
#define USK_AREA_MASK                 0x07FFFFFFu

// SET_OPTIONS
#define USK_OPTIONS_BORDER_REMOVE     (1u << 0)
#define USK_OPTIONS_LABEL_IMAGE       (1u << 1)
#define USK_OPTIONS_RELABEL           (1u << 2)

// SET_ROI_X and SET_ROI_Y
#define USK_ROI_LOW_SHIFT             0
#define USK_ROI_LOW_MASK              (0x1FFFu << USK_ROI_LOW_SHIFT)
#define USK_ROI_HIGH_SHIFT            16
#define USK_ROI_HIGH_MASK             (0x1FFFu << USK_ROI_HIGH_SHIFT)

// =============================================================================
// Records
// =============================================================================
// Bit positions within the 512-bit record. Bit 0 is bit 0 of the first byte
// of the ring slot, so a field is read from the slot as little-endian words.
#define USK_REC_BYTES                 64u

#define USK_REC_FLAGS_LSB             0u
#define USK_REC_FLAGS_WIDTH           8u
#define USK_REC_KIND_MASK             0x3u
#define USK_REC_KIND_COMPONENT        0u
#define USK_REC_KIND_FRAME_END        1u
#define USK_REC_FLAG_BORDER           (1u << 2)
#define USK_REC_FLAG_INCOMPLETE       (1u << 3)
#define USK_REC_FLAG_POISONED         (1u << 4)
#define USK_REC_FLAG_OVERFLOWED       (1u << 5)

// Component record
#define USK_REC_AREA_LSB              8u
#define USK_REC_AREA_WIDTH            27u
#define USK_REC_X_MIN_LSB             35u
#define USK_REC_X_MIN_WIDTH           13u
#define USK_REC_X_MAX_LSB             48u
#define USK_REC_X_MAX_WIDTH           13u
#define USK_REC_Y_MIN_LSB             61u
#define USK_REC_Y_MIN_WIDTH           13u
#define USK_REC_Y_MAX_LSB             74u
#define USK_REC_Y_MAX_WIDTH           13u
#define USK_REC_GRAY_MIN_LSB          87u
#define USK_REC_GRAY_MIN_WIDTH        12u
#define USK_REC_GRAY_MAX_LSB          99u
#define USK_REC_GRAY_MAX_WIDTH        12u
#define USK_REC_GRAY_SUM_LSB          111u
#define USK_REC_GRAY_SUM_WIDTH        38u
#define USK_REC_SUM_X_LSB             149u
#define USK_REC_SUM_X_WIDTH           38u
#define USK_REC_SUM_Y_LSB             187u
#define USK_REC_SUM_Y_WIDTH           38u
#define USK_REC_SUM_X2_LSB            225u
#define USK_REC_SUM_X2_WIDTH          51u
#define USK_REC_SUM_Y2_LSB            276u
#define USK_REC_SUM_Y2_WIDTH          51u
#define USK_REC_SUM_XY_LSB            327u
#define USK_REC_SUM_XY_WIDTH          50u
#define USK_REC_SPAN_XPY_LSB          377u
#define USK_REC_SPAN_XPY_WIDTH        14u
#define USK_REC_SPAN_XMY_LSB          391u
#define USK_REC_SPAN_XMY_WIDTH        14u
#define USK_REC_QUAD_CORNER_LSB       405u
#define USK_REC_QUAD_CORNER_WIDTH     27u
#define USK_REC_QUAD_EDGE_LSB         432u
#define USK_REC_QUAD_EDGE_WIDTH       27u
#define USK_REC_QUAD_DIAG_LSB         459u
#define USK_REC_QUAD_DIAG_WIDTH       27u
#define USK_REC_EULER_LSB             486u
#define USK_REC_EULER_WIDTH           26u

// Frame-end record
#define USK_END_RECORDS_LSB           16u
#define USK_END_RECORDS_WIDTH         24u
#define USK_END_CAMERA_LSB            40u
#define USK_END_CAMERA_WIDTH          8u
#define USK_END_SET_LSB               48u
#define USK_END_SET_WIDTH             8u
#define USK_END_SEQ_LSB               56u
#define USK_END_SEQ_WIDTH             16u
#define USK_END_STATUS_LSB            72u
#define USK_END_STATUS_WIDTH          16u
#define USK_END_WIDTH_LSB             88u
#define USK_END_WIDTH_WIDTH           14u
#define USK_END_HEIGHT_LSB            102u
#define USK_END_HEIGHT_WIDTH          14u
#define USK_END_LAST_ROW_LSB          116u
#define USK_END_LAST_ROW_WIDTH        13u
#define USK_END_COMPONENTS_LSB        129u
#define USK_END_COMPONENTS_WIDTH      27u
#define USK_END_FILTERED_LSB          156u
#define USK_END_FILTERED_WIDTH        27u
#define USK_END_FG_PIXELS_LSB         183u
#define USK_END_FG_PIXELS_WIDTH       27u
#define USK_END_UNLABELED_LSB         210u
#define USK_END_UNLABELED_WIDTH       27u
#define USK_END_ECC_CORR_LSB          237u
#define USK_END_ECC_CORR_WIDTH        16u
#define USK_END_ECC_UNCORR_LSB        253u
#define USK_END_ECC_UNCORR_WIDTH      16u
#define USK_END_IDS_LSB               269u
#define USK_END_IDS_WIDTH             17u

// Frame-end status bits
#define USK_END_TRUNCATED             (1u << 0)
#define USK_END_OVERFLOWED            (1u << 1)
#define USK_END_SHORT_LINE            (1u << 2)
#define USK_END_LONG_LINE             (1u << 3)
#define USK_END_EARLY_SOF             (1u << 4)
#define USK_END_TIMEOUT               (1u << 5)
#define USK_END_HISTOGRAM             (1u << 6)
#define USK_END_LABEL_IMAGE_VALID     (1u << 7)
#define USK_END_DROPPED_BEFORE        (1u << 8)

// Reads a field of up to 64 bits from a record held as eight 64-bit words
static inline uint64_t usk_rec_field(const uint64_t record[8], unsigned lsb, unsigned width)
{
    unsigned word = lsb / 64u;
    unsigned shift = lsb % 64u;
    uint64_t value = record[word] >> shift;
    if (shift + width > 64u && word < 7u) {
        value |= record[word + 1u] << (64u - shift);
    }
    return (width < 64u) ? (value & ((UINT64_C(1) << width) - 1u)) : value;
}

#endif
