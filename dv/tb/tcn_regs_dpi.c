#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcn_hdr_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct tcn_named_value {
  const char *name;
  unsigned value;
};

static const struct tcn_named_value tcn_constants[] = {
  {"ID", TCN_ID},
  {"VERSION", TCN_VERSION},
  {"CTRL", TCN_CTRL},
  {"STATUS", TCN_STATUS},
  {"IRQ_STATUS", TCN_IRQ_STATUS},
  {"IRQ_ENABLE", TCN_IRQ_ENABLE},
  {"PUSH_RESULT", TCN_PUSH_RESULT},
  {"JOBS_DONE", TCN_JOBS_DONE},
  {"LAST_DONE", TCN_LAST_DONE},
  {"FRAMES_DROPPED", TCN_FRAMES_DROPPED},
  {"SEQ_ERRORS", TCN_SEQ_ERRORS},
  {"AXI_ERRORS", TCN_AXI_ERRORS},
  {"ERR_INFO", TCN_ERR_INFO},
  {"ERR_ADDR_LO", TCN_ERR_ADDR_LO},
  {"ERR_ADDR_HI", TCN_ERR_ADDR_HI},
  {"PROTO_ERRORS", TCN_PROTO_ERRORS},
  {"LAST_INGESTED", TCN_LAST_INGESTED},
  {"FRAME_ERRORS", TCN_FRAME_ERRORS},
  {"ID_VALUE", TCN_ID_VALUE},
  {"VERSION_VALUE", TCN_VERSION_VALUE},
  {"CTRL_PUSH", TCN_CTRL_PUSH},
  {"CTRL_ABORT", TCN_CTRL_ABORT},
  {"IRQ_PROTOCOL_ERROR", TCN_IRQ_PROTOCOL_ERROR},
  {"IRQ_AXI_ERROR", TCN_IRQ_AXI_ERROR},
  {"IRQ_ABORTED", TCN_IRQ_ABORTED},
  {"IRQ_FRAME_DROPPED", TCN_IRQ_FRAME_DROPPED},
  {"DESC_JOB_ID", TCN_DESC_JOB_ID},
  {"DESC_CTRL", TCN_DESC_CTRL},
  {"DESC_SIZE", TCN_DESC_SIZE},
  {"DESC_OUT_BASE_LO", TCN_DESC_OUT_BASE_LO},
  {"DESC_OUT_BASE_HI", TCN_DESC_OUT_BASE_HI},
  {"DESC_OUT_STRIDE", TCN_DESC_OUT_STRIDE},
  {"DESC_STATS_BASE_LO", TCN_DESC_STATS_BASE_LO},
  {"DESC_STATS_BASE_HI", TCN_DESC_STATS_BASE_HI},
  {"DESC_CTRL_DENOISE", TCN_DESC_CTRL_DENOISE},
  {"DESC_CTRL_CURVE", TCN_DESC_CTRL_CURVE},
  {"DESC_CTRL_STATS", TCN_DESC_CTRL_STATS},
  {"DESC_SIZE_HEIGHT_SHIFT", TCN_DESC_SIZE_HEIGHT_SHIFT},
};

/* offsets and field values by the header's name without the TCN_ prefix */
unsigned tcn_reg_const(const char *name) {
  size_t i;
  for (i = 0; i < sizeof(tcn_constants) / sizeof(tcn_constants[0]); i++) {
    if (strcmp(tcn_constants[i].name, name) == 0) return tcn_constants[i].value;
  }
  /* a misspelt name would otherwise read as an address of all ones */
  fprintf(stderr, "tb: no register constant named %s\n", name);
  abort();
}

static const unsigned tcn_staging[] = {
  TCN_DESC_CTRL,          TCN_DESC_SIZE,          TCN_DESC_JOB_ID,
  TCN_DESC_MERGE,         TCN_DESC_LEVELS,        TCN_DESC_DEFECT,
  TCN_DESC_TIMEOUT,       TCN_DESC_DENOISE,       TCN_DESC_DN_STRENGTH(0),
  TCN_DESC_DN_STRENGTH(1), TCN_DESC_DN_STRENGTH(2), TCN_DESC_DN_STRENGTH(3),
  TCN_DESC_IN_BASE_LO,    TCN_DESC_IN_BASE_HI,    TCN_DESC_FRAME_PITCH,
  TCN_DESC_OUT_BASE_LO,   TCN_DESC_OUT_BASE_HI,   TCN_DESC_OUT_STRIDE,
  TCN_DESC_STATS_BASE_LO, TCN_DESC_STATS_BASE_HI, TCN_DESC_ALIGN,
};

/* 1 when the byte address selects a register; bits 1:0 are ignored */
int tcn_reg_mapped(int address) {
  unsigned word = (unsigned)address & 0xFFCu;
  size_t i;
  if (word <= TCN_FRAME_ERRORS) return 1;
  for (i = 0; i < sizeof(tcn_staging) / sizeof(tcn_staging[0]); i++) {
    if (word == tcn_staging[i]) return 1;
  }
  for (i = 0; i < 2; i++) {
    if (word >= TCN_CURVE_BANK(i) && word < TCN_CURVE_WORD(i, TCN_CURVE_WORDS)) return 1;
  }
  /* the reserved word of each frame block is mapped and reads zero */
  return word >= TCN_FRAME_BASE(0) && word < TCN_FRAME_BASE(8);
}

#ifdef __cplusplus
}
#endif
