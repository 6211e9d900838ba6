/* ============================================================================
 * lul_regs.h : register map of Lullaby-LSTM for software
 * ============================================================================ */

#ifndef LUL_REGS_H
#define LUL_REGS_H

/* ============================================================================
 * I2C target address
 * ============================================================================ */

#define LUL_I2C_ADDRESS_BASE        0x50u
#define LUL_I2C_ADDRESS(sel)        (LUL_I2C_ADDRESS_BASE | ((sel) & 0x7u))

/* ============================================================================
 * Control and configuration
 * ============================================================================ */

#define LUL_REG_ID                  0x0000u
#define LUL_REG_VERSION             0x0001u
#define LUL_REG_BUILD               0x0002u
#define LUL_REG_CONTROL             0x0004u
#define LUL_REG_STATUS              0x0005u
#define LUL_REG_BANK                0x0006u
#define LUL_REG_ALARM_MASK          0x0007u
#define LUL_REG_THRESHOLD           0x0008u
#define LUL_REG_MIN_HITS            0x0009u
#define LUL_REG_MIN_HT              0x000Au
#define LUL_REG_WINDOW              0x000Bu
#define LUL_REG_ORBIT_LO            0x000Cu
#define LUL_REG_ORBIT_HI            0x000Du
#define LUL_REG_CRC_LO              0x000Eu
#define LUL_REG_CRC_HI              0x000Fu
#define LUL_REG_SCRUB               0x0010u

/* ============================================================================
 * Counters, 16 bits, low byte at the even address
 * ============================================================================ */

#define LUL_REG_DROP_L(l)           (0x0100u + 2u * (unsigned)(l))
#define LUL_REG_LATE                0x0140u
#define LUL_REG_ORDER               0x0142u
#define LUL_REG_OVERFLOW            0x0144u
#define LUL_REG_DISCARD             0x0146u
#define LUL_REG_FLUSH               0x0148u
#define LUL_REG_FIFO_ECC            0x014Au
#define LUL_REG_FIFO_CORRECTED      0x014Cu
#define LUL_REG_LAPPED              0x014Eu
#define LUL_REG_CANDIDATES          0x0150u
#define LUL_REG_CAND_OVERFLOW       0x0152u
#define LUL_REG_EVENT_PARITY        0x0154u
#define LUL_REG_ROADS_DONE          0x0156u
#define LUL_REG_ROADS_ABORTED       0x0158u
#define LUL_REG_MISMATCH            0x015Au
#define LUL_REG_PARAM_DOUBLE        0x015Cu
#define LUL_REG_PARAM_SINGLE        0x015Eu
#define LUL_REG_INPUT_ERROR         0x0160u
#define LUL_REG_DECISIONS           0x0162u
#define LUL_REG_CORRECTED_FIRST     0x0164u
#define LUL_REG_CORRECTED_SECOND    0x0166u
#define LUL_REG_DOUBLE_FAULT        0x0168u
#define LUL_REG_SCRUB_CORRECTED     0x016Au
#define LUL_REG_SCRUB_DOUBLE        0x016Cu
#define LUL_REG_CONFIG_PARITY       0x016Eu

#define LUL_COUNTER_COUNT           56u

/* ============================================================================
 * Road table and parameter window
 * ============================================================================ */

#define LUL_REG_ROAD(r, b)          (0x0400u + 4u * (unsigned)(r) + (unsigned)(b))
#define LUL_REG_PARAM(a)            (0x0800u + (unsigned)(a))

#define LUL_ROAD_BYTE_BASE          0u
#define LUL_ROAD_BYTE_SLOPE         1u
#define LUL_ROAD_BYTE_HALF_WIDTH    2u
#define LUL_ROAD_BYTE_ENABLE        3u

#define LUL_PARAM_BYTES             464u

/* ============================================================================
 * Reset values of the RW registers
 * ============================================================================ */

#define LUL_RESET_CONTROL           0x00u
#define LUL_RESET_ALARM_MASK        0x00u
#define LUL_RESET_THRESHOLD         0x80u
#define LUL_RESET_MIN_HITS          0x08u
#define LUL_RESET_MIN_HT            0x00u
#define LUL_RESET_WINDOW            0x01u
#define LUL_RESET_ORBIT_LO          0xECu
#define LUL_RESET_ORBIT_HI          0x0Du
#define LUL_RESET_CRC_LO            0x00u
#define LUL_RESET_CRC_HI            0x00u
#define LUL_RESET_SCRUB             0xFFu
#define LUL_RESET_ROAD              0x00u
#define LUL_RESET_PARAM             0x00u

/* scrub ticks of SCRUB cycles (256 at SCRUB = 0) between TMR refreshes */
#define LUL_REFRESH_TICKS           256u

/* ============================================================================
 * Bit fields
 * ============================================================================ */

#define LUL_CONTROL_ENABLE          0x01u
#define LUL_CONTROL_RELOAD          0x02u
#define LUL_CONTROL_CLEAR           0x04u

#define LUL_STATUS_RELOAD_FAILED    0x01u
#define LUL_STATUS_WRITE_REFUSED    0x02u
#define LUL_STATUS_PARAM_DOUBLE     0x04u
#define LUL_STATUS_UNCORRECTABLE    0x08u
#define LUL_STATUS_INPUT_ERROR      0x10u
#define LUL_STATUS_CONFIG_ERROR     0x20u
#define LUL_STATUS_CAND_OVERFLOW    0x40u
#define LUL_STATUS_HIT_DROPPED      0x80u

#define LUL_BANK_ACTIVE             0x01u
#define LUL_BANK_VALID              0x02u
#define LUL_BANK_CHECK              0x04u
#define LUL_BANK_HELD               0x08u

#define LUL_ROAD_HALF_WIDTH         0x0Fu
#define LUL_ROAD_ENABLE             0x01u

#endif /* LUL_REGS_H */
