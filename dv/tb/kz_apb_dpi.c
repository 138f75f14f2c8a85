// =============================================================================
// kz_apb_dpi.c : register map lookups built from kz_regs.h
// =============================================================================

#include <string.h>

// The header is optional at build time, so that the testbench still builds
// for the tests that do not use APB. Every lookup then fails, and so does
// every APB test.
#if defined(__has_include)
#if __has_include("kz_regs.h")
#include "kz_regs.h"
#define KZ_DPI_HEADER 1
#endif
#endif

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------
typedef struct {
  const char *name;
  unsigned    value;
} kz_dpi_entry_t;

typedef struct {
  const char *name;
  unsigned    shift;
  unsigned    mask;
} kz_dpi_field_t;

#ifdef KZ_DPI_HEADER

#define KZ_DPI_REG(name)   {#name, KZ_REG_##name}
#define KZ_DPI_CONST(name) {#name, KZ_##name}
#define KZ_DPI_FIELD(name) {#name, KZ_##name##_SHIFT, KZ_##name##_MASK}

static const kz_dpi_entry_t kz_dpi_registers[] = {
  KZ_DPI_REG(ID),
  KZ_DPI_REG(CTRL),
  KZ_DPI_REG(SETUP),
  KZ_DPI_REG(PAUSE),
  KZ_DPI_REG(STATUS),
  KZ_DPI_REG(ERRORS),
  KZ_DPI_REG(FAIL_MASK),
  KZ_DPI_REG(REPAIRABLE),
  KZ_DPI_REG(IRQ_STATUS),
  KZ_DPI_REG(IRQ_ENABLE),
  KZ_DPI_REG(FROZEN_CYCLES),
  KZ_DPI_REG(PAUSE_CYCLES),
  KZ_DPI_REG(RUN_CYCLES),
  KZ_DPI_REG(SOFT_REPAIR),
  KZ_DPI_REG(STOP_COUNT),
  KZ_DPI_REG(OWNED),
  KZ_DPI_REG(CONTENT_LOST),
#ifdef KZ_REG_ROM_SIG_SEL
  KZ_DPI_REG(ROM_SIG_SEL),
  KZ_DPI_REG(ROM_SIG_BASE),
#endif
  KZ_DPI_REG(FAIL_COUNT_BASE),
  KZ_DPI_REG(UCODE_BASE),
#ifdef KZ_REG_UCODE_COMP_BASE
  KZ_DPI_REG(UCODE_COMP_BASE),
#endif
  KZ_DPI_REG(REPAIR_BASE),
};

static const kz_dpi_entry_t kz_dpi_constants[] = {
  KZ_DPI_CONST(NUM_MEMS),
  KZ_DPI_CONST(UCODE_DEPTH),
  KZ_DPI_CONST(REPAIR_WORDS),
  KZ_DPI_CONST(ID_VALUE),
  KZ_DPI_CONST(DEFAULT_BUDGET),
  KZ_DPI_CONST(FAIL_COUNT_MAX),
  KZ_DPI_CONST(BG_SOLID),
  KZ_DPI_CONST(BG_CHECKER),
  KZ_DPI_CONST(BG_ROW),
  KZ_DPI_CONST(BG_COLUMN),
  KZ_DPI_CONST(ORDER_FAST_COLUMN),
  KZ_DPI_CONST(ORDER_FAST_ROW),
  KZ_DPI_CONST(STOP_NONE),
  KZ_DPI_CONST(STOP_FIRST),
  KZ_DPI_CONST(STOP_NTH),
  KZ_DPI_CONST(ALG_RAM),
  KZ_DPI_CONST(ALG_MARCH_CMINUS),
  KZ_DPI_CONST(ALG_MATS_PLUS),
  KZ_DPI_CONST(ALG_MARCH_RAW),
  KZ_DPI_CONST(ALG_BYTE_MASK),
  KZ_DPI_CONST(ALG_RETENTION),
#ifdef KZ_ALG_MARCH_CMINUS_COMP
  KZ_DPI_CONST(ALG_MARCH_CMINUS_COMP),
  KZ_DPI_CONST(UCODE_COMP_MASK),
  KZ_DPI_CONST(COMP_NONE),
  KZ_DPI_CONST(COMP_NEXT),
  KZ_DPI_CONST(COMP_SAME),
#endif
  KZ_DPI_CONST(NUM_ALGS),
#ifdef KZ_ROM_SIG_WORDS
  KZ_DPI_CONST(ROM_SIG_WORDS),
#endif
};

static const kz_dpi_field_t kz_dpi_fields[] = {
  KZ_DPI_FIELD(CTRL_MEM_MASK),
  KZ_DPI_FIELD(CTRL_ALG),
  KZ_DPI_FIELD(CTRL_START),
  KZ_DPI_FIELD(CTRL_ABORT),
  KZ_DPI_FIELD(CTRL_RELEASE),
  KZ_DPI_FIELD(CTRL_CLEAR),
  KZ_DPI_FIELD(CTRL_SOFT_REPAIR),
  KZ_DPI_FIELD(SETUP_BG_SET),
  KZ_DPI_FIELD(SETUP_ORDER),
  KZ_DPI_FIELD(SETUP_RAW),
  KZ_DPI_FIELD(SETUP_SPARE_REGION),
  KZ_DPI_FIELD(SETUP_TRANSPARENT),
#ifdef KZ_SETUP_COMPANIONS_SHIFT
  KZ_DPI_FIELD(SETUP_COMPANIONS),
  KZ_DPI_FIELD(COMP_KIND),
  KZ_DPI_FIELD(COMP_POL),
#endif
  KZ_DPI_FIELD(SETUP_STOP_MODE),
  KZ_DPI_FIELD(SETUP_BUDGET),
  KZ_DPI_FIELD(PAUSE_CYCLES),
  KZ_DPI_FIELD(STOP_COUNT),
  KZ_DPI_FIELD(STATUS_BUSY),
  KZ_DPI_FIELD(STATUS_DONE),
  KZ_DPI_FIELD(STATUS_GO),
  KZ_DPI_FIELD(STATUS_REPAIRABLE),
  KZ_DPI_FIELD(STATUS_RECORDS_WAITING),
  KZ_DPI_FIELD(STATUS_FROZEN),
  KZ_DPI_FIELD(STATUS_STOPPED),
  KZ_DPI_FIELD(STATUS_ABORTED),
  KZ_DPI_FIELD(STATUS_READY),
  KZ_DPI_FIELD(STATUS_WBR_ON_WRCK),
  KZ_DPI_FIELD(STATUS_RECORD_COUNT),
  KZ_DPI_FIELD(STATUS_SESSION),
  KZ_DPI_FIELD(STATUS_SESSION_COUNT),
  KZ_DPI_FIELD(STATUS_TRANSPARENT),
  KZ_DPI_FIELD(STATUS_ABORT_PENDING),
  KZ_DPI_FIELD(STATUS_CONTENT_RISK),
  KZ_DPI_FIELD(FAIL_MASK),
#ifdef KZ_FAIL_MASK_ROM_TESTED_SHIFT
  KZ_DPI_FIELD(FAIL_MASK_ROM_TESTED),
  KZ_DPI_FIELD(ROM_SIG_SEL_INDEX),
  KZ_DPI_FIELD(ROM_SIG_SEL_VALID),
  KZ_DPI_FIELD(ROM_SIG_SEL_ROM),
  KZ_DPI_FIELD(ROM_SIG_TOP),
#endif
  KZ_DPI_FIELD(REPAIRABLE),
  KZ_DPI_FIELD(FAIL_COUNT),
  KZ_DPI_FIELD(SOFT_REPAIR_VALID),
  KZ_DPI_FIELD(SOFT_REPAIR_FUSE),
  KZ_DPI_FIELD(OWNED_MEMS),
  KZ_DPI_FIELD(OWNED_APB),
  KZ_DPI_FIELD(CONTENT_LOST),
  KZ_DPI_FIELD(REPAIR_VALID),
  KZ_DPI_FIELD(REPAIR_REPAIRABLE),
  KZ_DPI_FIELD(REPAIR_SPARES_TESTED),
  KZ_DPI_FIELD(REPAIR_ROW_EN),
  KZ_DPI_FIELD(REPAIR_COL_EN),
  KZ_DPI_FIELD(REPAIR_ROW_ADDR_LO),
  KZ_DPI_FIELD(REPAIR_ROW_ADDR_HI),
  KZ_DPI_FIELD(IRQ_DONE),
  KZ_DPI_FIELD(IRQ_ERROR),
  KZ_DPI_FIELD(ERR_START_BUSY),
  KZ_DPI_FIELD(ERR_START_MASK),
  KZ_DPI_FIELD(ERR_START_ALG),
  KZ_DPI_FIELD(ERR_START_NOT_READY),
  KZ_DPI_FIELD(ERR_UCODE_BUSY),
  KZ_DPI_FIELD(ERR_NO_END),
  KZ_DPI_FIELD(ERR_SERIAL_ABORT),
  KZ_DPI_FIELD(ERR_SATURATED),
  KZ_DPI_FIELD(ERR_FUSE_REFUSED),
  KZ_DPI_FIELD(ERR_FUSE_VERIFY),
  KZ_DPI_FIELD(ERR_OTP_CRC),
  KZ_DPI_FIELD(ERR_OTP_NONE),
  KZ_DPI_FIELD(ERR_REPAIR_REFUSED),
  KZ_DPI_FIELD(ERR_CMD_REFUSED),
  KZ_DPI_FIELD(ERR_START_TRANSP),
#ifdef KZ_ERR_PROGRAM_SHIFT
  KZ_DPI_FIELD(ERR_RING_CONFLICT),
  KZ_DPI_FIELD(ERR_PROGRAM),
#endif
};

#define KZ_DPI_COUNT(table) (sizeof(table) / sizeof((table)[0]))

static int kz_dpi_find(const kz_dpi_entry_t *table, unsigned count, const char *name,
                       int *value) {
  for (unsigned i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) {
      *value = (int)table[i].value;
      return 1;
    }
  }
  return 0;
}

#endif

// -----------------------------------------------------------------------------
// Imported by the testbench
// -----------------------------------------------------------------------------
// Verilator compiles this file as C++, so the imports need C linkage. Each
// lookup returns 1 when the name is known and 0 otherwise.
#ifdef __cplusplus
extern "C" {
#endif

int kz_dpi_header_present(void) {
#ifdef KZ_DPI_HEADER
  return 1;
#else
  return 0;
#endif
}

int kz_dpi_register(const char *name, int *offset) {
#ifdef KZ_DPI_HEADER
  return kz_dpi_find(kz_dpi_registers, KZ_DPI_COUNT(kz_dpi_registers), name, offset);
#else
  (void)name;
  *offset = 0;
  return 0;
#endif
}

// Word addresses of the arrays come from the header's own macros, so that
// their strides are checked as well.
int kz_dpi_array(const char *name, int index, int word, int *offset) {
#ifdef KZ_DPI_HEADER
  if (strcmp(name, "FAIL_COUNT") == 0) {
    *offset = (int)KZ_REG_FAIL_COUNT(index);
    return 1;
  }
  if (strcmp(name, "UCODE") == 0) {
    *offset = (int)KZ_REG_UCODE(index);
    return 1;
  }
#ifdef KZ_REG_UCODE_COMP_BASE
  if (strcmp(name, "UCODE_COMP") == 0) {
    *offset = (int)KZ_REG_UCODE_COMP(index);
    return 1;
  }
#endif
  if (strcmp(name, "REPAIR") == 0) {
    *offset = (int)KZ_REG_REPAIR(index, word);
    return 1;
  }
#ifdef KZ_REG_ROM_SIG_SEL
  if (strcmp(name, "ROM_SIG") == 0) {
    *offset = (int)KZ_REG_ROM_SIG(index);
    return 1;
  }
#endif
#else
  (void)name;
  (void)index;
  (void)word;
#endif
  *offset = 0;
  return 0;
}

int kz_dpi_constant(const char *name, int *value) {
#ifdef KZ_DPI_HEADER
  return kz_dpi_find(kz_dpi_constants, KZ_DPI_COUNT(kz_dpi_constants), name, value);
#else
  (void)name;
  *value = 0;
  return 0;
#endif
}

int kz_dpi_field(const char *name, int *shift, int *mask) {
#ifdef KZ_DPI_HEADER
  for (unsigned i = 0; i < KZ_DPI_COUNT(kz_dpi_fields); i++) {
    if (strcmp(kz_dpi_fields[i].name, name) == 0) {
      *shift = (int)kz_dpi_fields[i].shift;
      *mask  = (int)kz_dpi_fields[i].mask;
      return 1;
    }
  }
  if (strncmp(name, "REPAIR_COL_BIT", 14) == 0 && name[14] >= '0' && name[14] <= '3' &&
      name[15] == '\0') {
    *shift = (int)KZ_REPAIR_COL_BIT_SHIFT(name[14] - '0');
    *mask  = (int)KZ_REPAIR_COL_BIT_MASK(name[14] - '0');
    return 1;
  }
#else
  (void)name;
#endif
  *shift = 0;
  *mask  = 0;
  return 0;
}

#ifdef __cplusplus
}
#endif
