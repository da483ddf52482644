/* Register header values for the package comparison test. */
#include <string.h>
#include "../../../include/mxu_regs.h"

struct entry {
  const char *name;
  unsigned value;
};

static const struct entry entries[] = {
    {"CSR_ID", MXU_CSR_ID},
    {"CSR_CFG", MXU_CSR_CFG},
    {"CSR_FFLAGS", MXU_CSR_FFLAGS},
    {"CSR_RESTART", MXU_CSR_RESTART},
    {"CSR_FAULT_INFO", MXU_CSR_FAULT_INFO},
    {"CSR_STATUS", MXU_CSR_STATUS},
    {"ID_VERSION_SHIFT", MXU_ID_VERSION_SHIFT},
    {"ID_VERSION_MASK", MXU_ID_VERSION_MASK},
    {"ID_ROWS_SHIFT", MXU_ID_ROWS_SHIFT},
    {"ID_ROWS_MASK", MXU_ID_ROWS_MASK},
    {"ID_COLS_SHIFT", MXU_ID_COLS_SHIFT},
    {"ID_COLS_MASK", MXU_ID_COLS_MASK},
    {"ID_LANES_SHIFT", MXU_ID_LANES_SHIFT},
    {"ID_LANES_MASK", MXU_ID_LANES_MASK},
    {"ID_VERSION", MXU_ID_VERSION},
    {"ID_FULL_SIZE", MXU_ID_FULL_SIZE},
    {"CFG_GATE_EN", MXU_CFG_GATE_EN},
    {"CFG_RESET", MXU_CFG_RESET},
    {"FFLAGS_NX", MXU_FFLAGS_NX},
    {"FFLAGS_OF", MXU_FFLAGS_OF},
    {"FFLAGS_NV", MXU_FFLAGS_NV},
    {"FFLAGS_MASK", MXU_FFLAGS_MASK},
    {"FFLAGS_RESET", MXU_FFLAGS_RESET},
    {"RESTART_ROW_MASK", MXU_RESTART_ROW_MASK},
    {"RESTART_RESET", MXU_RESTART_RESET},
    {"FAULT_INFO_ID_SHIFT", MXU_FAULT_INFO_ID_SHIFT},
    {"FAULT_INFO_ID_MASK", MXU_FAULT_INFO_ID_MASK},
    {"FAULT_INFO_TILE_SHIFT", MXU_FAULT_INFO_TILE_SHIFT},
    {"FAULT_INFO_TILE_MASK", MXU_FAULT_INFO_TILE_MASK},
    {"FAULT_INFO_WRITE", MXU_FAULT_INFO_WRITE},
    {"FAULT_INFO_VALID", MXU_FAULT_INFO_VALID},
    {"FAULT_INFO_CAUSE_SHIFT", MXU_FAULT_INFO_CAUSE_SHIFT},
    {"FAULT_INFO_CAUSE_MASK", MXU_FAULT_INFO_CAUSE_MASK},
    {"FAULT_INFO_RESET", MXU_FAULT_INFO_RESET},
    {"STATUS_COUNT_SHIFT", MXU_STATUS_COUNT_SHIFT},
    {"STATUS_COUNT_MASK", MXU_STATUS_COUNT_MASK},
    {"STATUS_BUSY", MXU_STATUS_BUSY},
    {"STATUS_FREEZE", MXU_STATUS_FREEZE},
    {"STATUS_RESET", MXU_STATUS_RESET},
};

/* The testbench build compiles this file as C++, so the DPI entry points need C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* Returns 1 and the value when the header defines the name, else 0. */
int mxu_header_value(const char *name, unsigned *value) {
  for (unsigned i = 0; i < sizeof(entries) / sizeof(entries[0]); i++) {
    if (strcmp(entries[i].name, name) == 0) {
      *value = entries[i].value;
      return 1;
    }
  }
  return 0;
}

int mxu_header_count(void) { return (int)(sizeof(entries) / sizeof(entries[0])); }

#ifdef __cplusplus
}
#endif
