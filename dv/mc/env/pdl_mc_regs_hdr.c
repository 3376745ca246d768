#include <string.h>

#include "pdl_mc_regs.h"

/* Verilator compiles this file as C++, so the DPI names need C linkage */
#ifdef __cplusplus
extern "C" {
#endif

struct hdr_entry {
  const char *name;
  unsigned value;
};

#define ENTRY(macro) {#macro, (unsigned)(macro)}

static const struct hdr_entry hdr_table[] = {
    ENTRY(PDL_MC_REG_ID),
    ENTRY(PDL_MC_REG_CONFIG),
    ENTRY(PDL_MC_REG_CTRL),
    ENTRY(PDL_MC_REG_STATUS),
    ENTRY(PDL_MC_REG_BIT_DEPTH),
    ENTRY(PDL_MC_REG_PIC_WIDTH),
    ENTRY(PDL_MC_REG_PIC_HEIGHT),
    ENTRY(PDL_MC_REG_IRQ_STATUS),
    ENTRY(PDL_MC_REG_IRQ_ENABLE),
    ENTRY(PDL_MC_REG_FAIL_ID),
    ENTRY(PDL_MC_REG_CNT_COMMANDS),
    ENTRY(PDL_MC_REG_CNT_BLOCKS),
    ENTRY(PDL_MC_REG_CNT_READ_ERRORS),
    ENTRY(PDL_MC_REG_CNT_OUT_HELD),
    ENTRY(PDL_MC_REG_CNT_FETCH_WAIT),
    ENTRY(PDL_MC_REG_CNT_CLEAR),
    ENTRY(PDL_MC_ID_VALUE),
    ENTRY(PDL_MC_SMALL_CONFIG),
    ENTRY(PDL_MC_LARGE_CONFIG),
    ENTRY(PDL_MC_DUAL_CONFIG),
    ENTRY(PDL_MC_CTRL_RESET),
    ENTRY(PDL_MC_STATUS_RESET),
    ENTRY(PDL_MC_BIT_DEPTH_RESET),
    ENTRY(PDL_MC_SMALL_MAX_WIDTH),
    ENTRY(PDL_MC_SMALL_MAX_HEIGHT),
    ENTRY(PDL_MC_SMALL_MAX_BIT_DEPTH),
    ENTRY(PDL_MC_LARGE_MAX_WIDTH),
    ENTRY(PDL_MC_LARGE_MAX_HEIGHT),
    ENTRY(PDL_MC_LARGE_MAX_BIT_DEPTH),
    ENTRY(PDL_MC_DUAL_MAX_WIDTH),
    ENTRY(PDL_MC_DUAL_MAX_HEIGHT),
    ENTRY(PDL_MC_DUAL_MAX_BIT_DEPTH),
    ENTRY(PDL_MC_IRQ_CMD_ERR),
    ENTRY(PDL_MC_IRQ_READ_ERR),
    ENTRY(PDL_MC_FAIL_ID_ID_MASK),
    ENTRY(PDL_MC_FAIL_ID_VALID_MASK),
    ENTRY(PDL_MC_FAIL_ID_STATUS_SHIFT),
    ENTRY(PDL_MC_FAIL_ID_STATUS_MASK),
    ENTRY(PDL_MC_CMD_READ_ERR),
    ENTRY(PDL_MC_CMD_ILLEGAL),
};

/* Returns 1 and the macro's value, or 0 for a name the header lacks */
int pdl_mc_hdr_lookup(const char *name, unsigned *value) {
  for (unsigned i = 0; i < sizeof(hdr_table) / sizeof(hdr_table[0]); i++) {
    if (strcmp(hdr_table[i].name, name) == 0) {
      *value = hdr_table[i].value;
      return 1;
    }
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
