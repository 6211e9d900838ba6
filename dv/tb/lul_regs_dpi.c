/* ============================================================================
 * lul_regs_dpi.c : values of the software header for the testbench
 * ============================================================================
 */

#include <string.h>

#if defined(__has_include)
#if __has_include("../../sw/lul_regs.h")
#include "../../sw/lul_regs.h"
#define LUL_REGS_FOUND 1
#endif
#endif

#ifndef LUL_REGS_FOUND
#define LUL_REGS_FOUND 0
#endif

/* A macro the header does not define is left out of the table, so the test
 * reports it by name instead of the build failing. */
#define ENTRY(name) {#name, (long long)(name)},

struct lul_regs_entry {
  const char *name;
  long long   value;
};

static const struct lul_regs_entry lul_regs_table[] = {
#ifdef LUL_I2C_ADDRESS_BASE
    ENTRY(LUL_I2C_ADDRESS_BASE)
#endif
#ifdef LUL_COUNTER_COUNT
    ENTRY(LUL_COUNTER_COUNT)
#endif
#ifdef LUL_PARAM_BYTES
    ENTRY(LUL_PARAM_BYTES)
#endif

    /* registers */
#ifdef LUL_REG_ID
    ENTRY(LUL_REG_ID)
#endif
#ifdef LUL_REG_VERSION
    ENTRY(LUL_REG_VERSION)
#endif
#ifdef LUL_REG_BUILD
    ENTRY(LUL_REG_BUILD)
#endif
#ifdef LUL_REG_CONTROL
    ENTRY(LUL_REG_CONTROL)
#endif
#ifdef LUL_REG_STATUS
    ENTRY(LUL_REG_STATUS)
#endif
#ifdef LUL_REG_BANK
    ENTRY(LUL_REG_BANK)
#endif
#ifdef LUL_REG_ALARM_MASK
    ENTRY(LUL_REG_ALARM_MASK)
#endif
#ifdef LUL_REG_THRESHOLD
    ENTRY(LUL_REG_THRESHOLD)
#endif
#ifdef LUL_REG_MIN_HITS
    ENTRY(LUL_REG_MIN_HITS)
#endif
#ifdef LUL_REG_MIN_HT
    ENTRY(LUL_REG_MIN_HT)
#endif
#ifdef LUL_REG_WINDOW
    ENTRY(LUL_REG_WINDOW)
#endif
#ifdef LUL_REG_ORBIT_LO
    ENTRY(LUL_REG_ORBIT_LO)
#endif
#ifdef LUL_REG_ORBIT_HI
    ENTRY(LUL_REG_ORBIT_HI)
#endif
#ifdef LUL_REG_CRC_LO
    ENTRY(LUL_REG_CRC_LO)
#endif
#ifdef LUL_REG_CRC_HI
    ENTRY(LUL_REG_CRC_HI)
#endif
#ifdef LUL_REG_SCRUB
    ENTRY(LUL_REG_SCRUB)
#endif
#ifdef LUL_REG_LATE
    ENTRY(LUL_REG_LATE)
#endif
#ifdef LUL_REG_ORDER
    ENTRY(LUL_REG_ORDER)
#endif
#ifdef LUL_REG_OVERFLOW
    ENTRY(LUL_REG_OVERFLOW)
#endif
#ifdef LUL_REG_DISCARD
    ENTRY(LUL_REG_DISCARD)
#endif
#ifdef LUL_REG_FLUSH
    ENTRY(LUL_REG_FLUSH)
#endif
#ifdef LUL_REG_FIFO_ECC
    ENTRY(LUL_REG_FIFO_ECC)
#endif
#ifdef LUL_REG_FIFO_CORRECTED
    ENTRY(LUL_REG_FIFO_CORRECTED)
#endif
#ifdef LUL_REG_LAPPED
    ENTRY(LUL_REG_LAPPED)
#endif
#ifdef LUL_REG_CANDIDATES
    ENTRY(LUL_REG_CANDIDATES)
#endif
#ifdef LUL_REG_CAND_OVERFLOW
    ENTRY(LUL_REG_CAND_OVERFLOW)
#endif
#ifdef LUL_REG_EVENT_PARITY
    ENTRY(LUL_REG_EVENT_PARITY)
#endif
#ifdef LUL_REG_ROADS_DONE
    ENTRY(LUL_REG_ROADS_DONE)
#endif
#ifdef LUL_REG_ROADS_ABORTED
    ENTRY(LUL_REG_ROADS_ABORTED)
#endif
#ifdef LUL_REG_MISMATCH
    ENTRY(LUL_REG_MISMATCH)
#endif
#ifdef LUL_REG_PARAM_DOUBLE
    ENTRY(LUL_REG_PARAM_DOUBLE)
#endif
#ifdef LUL_REG_PARAM_SINGLE
    ENTRY(LUL_REG_PARAM_SINGLE)
#endif
#ifdef LUL_REG_INPUT_ERROR
    ENTRY(LUL_REG_INPUT_ERROR)
#endif
#ifdef LUL_REG_DECISIONS
    ENTRY(LUL_REG_DECISIONS)
#endif
#ifdef LUL_REG_CORRECTED_FIRST
    ENTRY(LUL_REG_CORRECTED_FIRST)
#endif
#ifdef LUL_REG_CORRECTED_SECOND
    ENTRY(LUL_REG_CORRECTED_SECOND)
#endif
#ifdef LUL_REG_DOUBLE_FAULT
    ENTRY(LUL_REG_DOUBLE_FAULT)
#endif
#ifdef LUL_REG_SCRUB_CORRECTED
    ENTRY(LUL_REG_SCRUB_CORRECTED)
#endif
#ifdef LUL_REG_SCRUB_DOUBLE
    ENTRY(LUL_REG_SCRUB_DOUBLE)
#endif
#ifdef LUL_REG_CONFIG_PARITY
    ENTRY(LUL_REG_CONFIG_PARITY)
#endif

    /* reset values */
#ifdef LUL_RESET_CONTROL
    ENTRY(LUL_RESET_CONTROL)
#endif
#ifdef LUL_RESET_ALARM_MASK
    ENTRY(LUL_RESET_ALARM_MASK)
#endif
#ifdef LUL_RESET_THRESHOLD
    ENTRY(LUL_RESET_THRESHOLD)
#endif
#ifdef LUL_RESET_MIN_HITS
    ENTRY(LUL_RESET_MIN_HITS)
#endif
#ifdef LUL_RESET_MIN_HT
    ENTRY(LUL_RESET_MIN_HT)
#endif
#ifdef LUL_RESET_WINDOW
    ENTRY(LUL_RESET_WINDOW)
#endif
#ifdef LUL_RESET_ORBIT_LO
    ENTRY(LUL_RESET_ORBIT_LO)
#endif
#ifdef LUL_RESET_ORBIT_HI
    ENTRY(LUL_RESET_ORBIT_HI)
#endif
#ifdef LUL_RESET_CRC_LO
    ENTRY(LUL_RESET_CRC_LO)
#endif
#ifdef LUL_RESET_CRC_HI
    ENTRY(LUL_RESET_CRC_HI)
#endif
#ifdef LUL_RESET_SCRUB
    ENTRY(LUL_RESET_SCRUB)
#endif
#ifdef LUL_RESET_ROAD
    ENTRY(LUL_RESET_ROAD)
#endif
#ifdef LUL_RESET_PARAM
    ENTRY(LUL_RESET_PARAM)
#endif

    /* fields */
#ifdef LUL_CONTROL_ENABLE
    ENTRY(LUL_CONTROL_ENABLE)
#endif
#ifdef LUL_CONTROL_RELOAD
    ENTRY(LUL_CONTROL_RELOAD)
#endif
#ifdef LUL_CONTROL_CLEAR
    ENTRY(LUL_CONTROL_CLEAR)
#endif
#ifdef LUL_STATUS_RELOAD_FAILED
    ENTRY(LUL_STATUS_RELOAD_FAILED)
#endif
#ifdef LUL_STATUS_WRITE_REFUSED
    ENTRY(LUL_STATUS_WRITE_REFUSED)
#endif
#ifdef LUL_STATUS_PARAM_DOUBLE
    ENTRY(LUL_STATUS_PARAM_DOUBLE)
#endif
#ifdef LUL_STATUS_UNCORRECTABLE
    ENTRY(LUL_STATUS_UNCORRECTABLE)
#endif
#ifdef LUL_STATUS_INPUT_ERROR
    ENTRY(LUL_STATUS_INPUT_ERROR)
#endif
#ifdef LUL_STATUS_CONFIG_ERROR
    ENTRY(LUL_STATUS_CONFIG_ERROR)
#endif
#ifdef LUL_STATUS_CAND_OVERFLOW
    ENTRY(LUL_STATUS_CAND_OVERFLOW)
#endif
#ifdef LUL_STATUS_HIT_DROPPED
    ENTRY(LUL_STATUS_HIT_DROPPED)
#endif
#ifdef LUL_BANK_ACTIVE
    ENTRY(LUL_BANK_ACTIVE)
#endif
#ifdef LUL_BANK_VALID
    ENTRY(LUL_BANK_VALID)
#endif
#ifdef LUL_BANK_CHECK
    ENTRY(LUL_BANK_CHECK)
#endif
#ifdef LUL_BANK_HELD
    ENTRY(LUL_BANK_HELD)
#endif
    {0, 0}};

/* Verilator builds this file as C++, the simulator as C */
#ifdef __cplusplus
extern "C" {
#endif

int lul_regs_found(void) { return LUL_REGS_FOUND; }

/* 1 and the value when the header defines the name, 0 otherwise */
int lul_regs_value(const char *name, long long *value) {
  const struct lul_regs_entry *entry;
  for (entry = lul_regs_table; entry->name != 0; entry++) {
    if (strcmp(entry->name, name) == 0) {
      *value = entry->value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

/* addresses from the function-like macros, -1 where one is missing */
long long lul_regs_drop_l(int layer) {
#ifdef LUL_REG_DROP_L
  return (long long)(LUL_REG_DROP_L(layer));
#else
  (void)layer;
  return -1;
#endif
}

long long lul_regs_road(int road, int byte) {
#ifdef LUL_REG_ROAD
  return (long long)(LUL_REG_ROAD(road, byte));
#else
  (void)road;
  (void)byte;
  return -1;
#endif
}

long long lul_regs_param(int address) {
#ifdef LUL_REG_PARAM
  return (long long)(LUL_REG_PARAM(address));
#else
  (void)address;
  return -1;
#endif
}

#ifdef __cplusplus
}
#endif
