/* ============================================================================
 * ppr_hstap_regs.h : TAP instructions and register fields
 * ========================================================================== */
#ifndef PPR_HSTAP_REGS_H
#define PPR_HSTAP_REGS_H

/* ---- Instruction register --------------------------------------------- */
#define PPR_IR_BITS                 4u
#define PPR_IR_CAPTURE_VALUE        0x1u
#define PPR_IR_IDCODE               0x1u
#define PPR_IR_LINK                 0x2u
#define PPR_IR_SCAN                 0x3u
#define PPR_IR_GROUP                0x4u
#define PPR_IR_CAPTURE              0x5u
#define PPR_IR_STATUS               0x6u
#define PPR_IR_COMPARE              0x7u
#define PPR_IR_BYPASS               0xFu

/* ---- Register lengths in bits ----------------------------------------- */
#define PPR_IDCODE_BITS             32u
#define PPR_LINK_BITS               16u
#define PPR_SCAN_BITS               32u
#define PPR_GROUP_BITS              32u
#define PPR_CAPTURE_BITS            32u
#define PPR_STATUS_BITS             64u
#define PPR_COMPARE_BITS            1568u

/* ---- LINK ------------------------------------------------------------- */
#define PPR_LINK_LANES_SHIFT        0u
#define PPR_LINK_LANES_MASK         0x0003u
#define PPR_LINK_LANES_X1           0u
#define PPR_LINK_LANES_X2           1u
#define PPR_LINK_LANES_X4           2u
#define PPR_LINK_RESET              0x0000u

/* ---- SCAN ------------------------------------------------------------- */
#define PPR_SCAN_DIVIDER_SHIFT      0u
#define PPR_SCAN_DIVIDER_MASK       0x0000000Fu
#define PPR_SCAN_INTERLEAVE_SHIFT   4u
#define PPR_SCAN_INTERLEAVE_MASK    0x00000030u
#define PPR_SCAN_ROUND_SHIFT        6u
#define PPR_SCAN_ROUND_MASK         0x0007FFC0u
#define PPR_SCAN_RESET              0x00000002u

/* ---- GROUP ------------------------------------------------------------ */
#define PPR_GROUP_TILE(g)           (1u << ((g) - 1u))
#define PPR_GROUP_RESET             0x00000000u

/* ---- CAPTURE ---------------------------------------------------------- */
#define PPR_CAPTURE_PULSES_SHIFT    0u
#define PPR_CAPTURE_PULSES_MASK     0x00000003u
#define PPR_CAPTURE_SPACING_SHIFT   2u
#define PPR_CAPTURE_SPACING_MASK    0x000000FCu
#define PPR_CAPTURE_SETTLE_SHIFT    8u
#define PPR_CAPTURE_SETTLE_MASK     0x00000F00u
#define PPR_CAPTURE_TIMEOUT_SHIFT   12u
#define PPR_CAPTURE_TIMEOUT_MASK    0x00FFF000u
#define PPR_CAPTURE_RESET           0x00400204u

/* ---- STATUS (64 bits) ------------------------------------------------- */
#define PPR_STATUS_CODE_ERRORS_SHIFT     0u
#define PPR_STATUS_CRC_ERRORS_SHIFT      8u
#define PPR_STATUS_FORMAT_ERRORS_SHIFT   16u
#define PPR_STATUS_DISCARDS_SHIFT        24u
#define PPR_STATUS_ALIGN_LOSSES_SHIFT    32u
#define PPR_STATUS_OVERFLOWS_SHIFT       40u
#define PPR_STATUS_COUNTER_MASK          0xFFu
#define PPR_STATUS_ERROR_HOLD_BIT        48u
#define PPR_STATUS_ALIGNED_BIT           49u
#define PPR_STATUS_XOFF_BIT              50u
#define PPR_STATUS_CAPTURE_TIMEOUT_BIT   51u
#define PPR_STATUS_TIMEOUT_TILE_SHIFT    52u
#define PPR_STATUS_TIMEOUT_TILE_MASK     0x1Fu
#define PPR_STATUS_LOCKED_SHIFT          57u
#define PPR_STATUS_LOCKED_MASK           0xFu

/* ---- COMPARE (1,568 bits) --------------------------------------------- */
#define PPR_COMPARE_MODE_SHIFT      0u
#define PPR_COMPARE_MODE_MASK       0x3u
#define PPR_COMPARE_MODE_OFF        0u
#define PPR_COMPARE_MODE_TILE       1u
#define PPR_COMPARE_MODE_EXPECTED   2u
#define PPR_COMPARE_FAIL_BIT(c)     (32u + (c))
#define PPR_COMPARE_FIRST_FAIL_BIT(g) (544u + 32u * ((g) - 1u))

#endif
