#ifndef PMD_REGS_H
#define PMD_REGS_H

/* REGISTER OFFSETS (bytes from the APB base) */
#define PMD_REG_ID                  0x000u
#define PMD_REG_BUILD0              0x004u
#define PMD_REG_BUILD1              0x008u
#define PMD_REG_BUILD2              0x00Cu
#define PMD_REG_CTRL                0x010u
#define PMD_REG_STATUS              0x014u
#define PMD_REG_IRQ_STATUS          0x018u
#define PMD_REG_IRQ_ENABLE          0x01Cu
#define PMD_REG_PIXELS_PER_VIEW     0x020u
#define PMD_REG_ROW_PIXELS          0x024u
#define PMD_REG_VIEW_CLOSE_TIMEOUT  0x028u
#define PMD_REG_DEGREE              0x040u
#define PMD_REG_FLUX_REF            0x044u
#define PMD_REG_STARVE_MIN          0x048u
#define PMD_REG_SAT_LEVEL           0x04Cu
#define PMD_REG_RATE_SHIFT          0x050u
#define PMD_REG_X_MAX               0x054u
#define PMD_REG_MODES               0x058u
#define PMD_REG_DRIFT               0x05Cu
#define PMD_REG_OUT_SHIFT(m)        (0x060u + 4u * (unsigned)(m))
#define PMD_REG_ACTIVE_DEGREE       0x080u
#define PMD_REG_ACTIVE_MODES        0x084u
#define PMD_REG_EDGE_GAIN(b)        (0x0A0u + 4u * (unsigned)(b))
#define PMD_REG_CORNER_GAIN(b)      (0x0C0u + 4u * (unsigned)(b))
#define PMD_REG_DESC_BASE_LO        0x100u
#define PMD_REG_DESC_BASE_HI        0x104u
#define PMD_REG_DESC_COUNT          0x108u
#define PMD_REG_LOAD_CTRL           0x10Cu
#define PMD_REG_LOAD_STATUS         0x110u
#define PMD_REG_LOADED              0x114u
#define PMD_REG_VIEW_COUNT          0x200u
#define PMD_REG_ORPHAN_COUNT        0x204u
#define PMD_REG_CUT_COUNT           0x208u
#define PMD_REG_GAP_COUNT           0x20Cu
#define PMD_REG_TRUNC_COUNT         0x210u
#define PMD_REG_PIXEL_COUNT         0x214u
#define PMD_REG_STAT_VIEW           0x300u
#define PMD_REG_STAT_SUMMARY        0x304u
#define PMD_REG_STAT_FLAG_COUNT(f)  (0x310u + 4u * (unsigned)(f))
#define PMD_REG_STAT_MIN(m)         (0x340u + 4u * (unsigned)(m))
#define PMD_REG_STAT_MAX(m)         (0x360u + 4u * (unsigned)(m))
#define PMD_REG_DRIFT_OFFSET(b)     (0x380u + 4u * (unsigned)(b))
#define PMD_REG_DRIFT_ESTIMATE(b)   (0x3A0u + 4u * (unsigned)(b))
#define PMD_REG_COMPRESS_VIEW       0x3C0u
#define PMD_REG_COMPRESS_LENGTH     0x3C4u

/* Highest material count that the OUT_SHIFT, STAT_MIN and STAT_MAX windows hold */
#define PMD_MATERIALS_LIMIT         8u

/* ID */
#define PMD_ID_VALUE                0x504D4401u

/* BUILD0 */
#define PMD_BUILD0_BINS_SHIFT       0u
#define PMD_BUILD0_BINS_MASK        0x000000FFu
#define PMD_BUILD0_MATERIALS_SHIFT  8u
#define PMD_BUILD0_MATERIALS_MASK   0x0000FF00u
#define PMD_BUILD0_MAX_DEGREE_SHIFT 16u
#define PMD_BUILD0_MAX_DEGREE_MASK  0x00FF0000u
#define PMD_BUILD0_LANES_SHIFT      24u
#define PMD_BUILD0_LANES_MASK       0xFF000000u

/* BUILD1 */
#define PMD_BUILD1_PIXELS_MAX_SHIFT 0u
#define PMD_BUILD1_PIXELS_MAX_MASK  0x0000FFFFu
#define PMD_BUILD1_GROUPS_SHIFT     16u
#define PMD_BUILD1_GROUPS_MASK      0xFFFF0000u

/* BUILD2 */
#define PMD_BUILD2_ROW_MAX_SHIFT    0u
#define PMD_BUILD2_ROW_MAX_MASK     0x0000FFFFu

/* CTRL */
#define PMD_CTRL_ENABLE             (1u << 0)

/* STATUS */
#define PMD_STATUS_CALIBRATED       (1u << 0)
#define PMD_STATUS_EPOCH            (1u << 1)
#define PMD_STATUS_VIEW_ACTIVE      (1u << 2)
#define PMD_STATUS_IN_FLIGHT        (1u << 3)
#define PMD_STATUS_HOLD             (1u << 4)

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define PMD_IRQ_LOAD_DONE           (1u << 0)
#define PMD_IRQ_LOAD_ERROR          (1u << 1)
#define PMD_IRQ_COMMIT_DONE         (1u << 2)
#define PMD_IRQ_TRUNCATED           (1u << 3)
#define PMD_IRQ_OVERLONG            (1u << 4)
#define PMD_IRQ_ORPHAN              (1u << 5)
#define PMD_IRQ_SEQ_GAP             (1u << 6)
#define PMD_IRQ_FLUX_FAULT          (1u << 7)
#define PMD_IRQ_ROW_WIDE            (1u << 8)
#define PMD_IRQ_ALL                 0x000001FFu

/* View geometry */
#define PMD_PIXELS_PER_VIEW_MASK    0x0000FFFFu
#define PMD_ROW_PIXELS_MASK         0x0000FFFFu
#define PMD_VIEW_CLOSE_TIMEOUT_MASK 0x00FFFFFFu

/* Staging parameters */
#define PMD_DEGREE_MASK             0x00000007u
#define PMD_FLUX_REF_MASK           0xFFFFFFFFu
#define PMD_STARVE_MIN_MASK         0x0000FFFFu
#define PMD_SAT_LEVEL_MASK          0x0000FFFFu
#define PMD_RATE_SHIFT_MASK         0x0000001Fu
#define PMD_RATE_SHIFT_MAX          16u
#define PMD_X_MAX_MASK              0x0000FFFFu
#define PMD_OUT_SHIFT_MASK          0x0000000Fu
#define PMD_ACTIVE_DEGREE_MASK      0x00000007u

/* MODES and ACTIVE_MODES */
#define PMD_MODES_CHARGE_SHARING    (1u << 0)
#define PMD_MODES_PILEUP            (1u << 1)
#define PMD_MODES_BINNING           (1u << 2)
#define PMD_MODES_DRIFT             (1u << 3)
#define PMD_MODES_COMPRESS          (1u << 4)
#define PMD_MODES_MASK              0x0000001Fu

/* DRIFT, reference columns at each row end and the update shift, each 0 to 15 */
#define PMD_DRIFT_LEFT_SHIFT        0u
#define PMD_DRIFT_LEFT_MASK         0x0000000Fu
#define PMD_DRIFT_RIGHT_SHIFT       8u
#define PMD_DRIFT_RIGHT_MASK        0x00000F00u
#define PMD_DRIFT_SHIFT_SHIFT       16u
#define PMD_DRIFT_SHIFT_MASK        0x000F0000u
#define PMD_DRIFT_FIELD_MAX         15u

/* DRIFT_OFFSET, signed with 20 fraction bits, and DRIFT_ESTIMATE, signed with 25 */
#define PMD_DRIFT_OFFSET_FRACTION_BITS   20u
#define PMD_DRIFT_ESTIMATE_FRACTION_BITS 25u

/* EDGE_GAIN and CORNER_GAIN, signed Q1.15 */
#define PMD_GAIN_MASK               0x0000FFFFu
#define PMD_GAIN_FRACTION_BITS      15u

/* Reset values (PIXELS_PER_VIEW resets to PIXELS_MAX of the build) */
#define PMD_ROW_PIXELS_RESET        64u
#define PMD_VIEW_CLOSE_TIMEOUT_RESET 0x00010000u
#define PMD_DEGREE_RESET            1u
#define PMD_FLUX_REF_RESET          1u
#define PMD_STARVE_MIN_RESET        1u
#define PMD_SAT_LEVEL_RESET         0x0000FFFFu
#define PMD_RATE_SHIFT_RESET        12u
#define PMD_X_MAX_RESET             0x0000FFFFu
#define PMD_OUT_SHIFT_RESET         8u

/* Calibration loader */
#define PMD_DESC_COUNT_MASK         0x000000FFu
#define PMD_DESC_BASE_ALIGN         32u
#define PMD_LOAD_CTRL_START         (1u << 0)
#define PMD_LOAD_CTRL_QUIESCE       (1u << 1)
#define PMD_LOAD_STATUS_BUSY        (1u << 0)
#define PMD_LOAD_STATUS_PENDING     (1u << 1)
#define PMD_LOAD_STATUS_HOLDING     (1u << 2)
#define PMD_LOAD_STATUS_ERROR_SHIFT 8u
#define PMD_LOAD_STATUS_ERROR_MASK  0x00000F00u
#define PMD_LOAD_STATUS_INDEX_SHIFT 16u
#define PMD_LOAD_STATUS_INDEX_MASK  0x00FF0000u

/* LOADED: bit t of a copy's field is set when that copy of the table of type t is loaded */
#define PMD_LOADED_COPY0_SHIFT      0u
#define PMD_LOADED_COPY0_MASK       0x0000003Fu
#define PMD_LOADED_COPY1_SHIFT      8u
#define PMD_LOADED_COPY1_MASK       0x00003F00u
#define PMD_LOADED_BIT(copy, type)  (1u << (8u * (unsigned)(copy) + (unsigned)(type)))

/* Loader error codes (LOAD_STATUS.ERROR) */
#define PMD_LOAD_OK                 0u
#define PMD_LOAD_ERR_AXI            1u
#define PMD_LOAD_ERR_CRC            2u
#define PMD_LOAD_ERR_TYPE           3u
#define PMD_LOAD_ERR_ALIGN          4u
#define PMD_LOAD_ERR_LENGTH         5u
#define PMD_LOAD_ERR_GROUP          6u
#define PMD_LOAD_ERR_LIVE           7u
#define PMD_LOAD_ERR_INVALID        8u
#define PMD_LOAD_ERR_INCOMPLETE     9u
#define PMD_LOAD_ERR_MAP_ENTRY      10u
#define PMD_LOAD_ERR_LOST           11u
#define PMD_LOAD_ERR_MODE_TABLE     12u

/* Descriptor word 0 */
#define PMD_DESC_TYPE_RATE          0u
#define PMD_DESC_TYPE_AIR           1u
#define PMD_DESC_TYPE_BAD           2u
#define PMD_DESC_TYPE_MAP           3u
#define PMD_DESC_TYPE_COEF          4u
#define PMD_DESC_TYPE_PILEUP        5u
#define PMD_DESC_TYPE_SHIFT         0u
#define PMD_DESC_TYPE_MASK          0x00000007u
#define PMD_DESC_FIRST_GROUP_SHIFT  8u
#define PMD_DESC_FIRST_GROUP_MASK   0x0000FF00u
#define PMD_DESC_GROUP_COUNT_SHIFT  16u
#define PMD_DESC_GROUP_COUNT_MASK   0x00FF0000u
#define PMD_DESC_BYTES              32u

/* STAT_SUMMARY */
#define PMD_STAT_SUMMARY_SHIFT      0u
#define PMD_STAT_SUMMARY_MASK       0x000000FFu
#define PMD_STAT_RECEIVED_SHIFT     16u
#define PMD_STAT_RECEIVED_MASK      0xFFFF0000u

/* Pixel flags (output beats, STAT_FLAG_COUNT index) */
#define PMD_FLAG_STARVED            0u
#define PMD_FLAG_SATURATED          1u
#define PMD_FLAG_REPLACED           2u
#define PMD_FLAG_UNREPLACEABLE      3u
#define PMD_FLAG_RANGE              4u
#define PMD_FLAG_PADDED             5u
#define PMD_FLAG_CLIPPED            6u
#define PMD_FLAG_COUNT              7u
#define PMD_FLAG_QUALITY_MASK       0x5Fu

/* View error summary bits (trailer beats, STAT_SUMMARY) */
#define PMD_SUMMARY_TRUNCATED       (1u << 0)
#define PMD_SUMMARY_OVERLONG        (1u << 1)
#define PMD_SUMMARY_SEQ_GAP         (1u << 2)
#define PMD_SUMMARY_FLUX_FAULT      (1u << 3)
#define PMD_SUMMARY_NEW_CALIBRATION (1u << 4)
#define PMD_SUMMARY_PIXEL_FLAGS     (1u << 5)
#define PMD_SUMMARY_ROW_WIDE        (1u << 6)
#define PMD_SUMMARY_COMPRESSED      (1u << 7)

#endif /* PMD_REGS_H */
