#include <string.h>

#include "pdl_regs.h"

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
    ENTRY(PDL_REG_ID),
    ENTRY(PDL_REG_CTRL),
    ENTRY(PDL_REG_SEQ_CFG),
    ENTRY(PDL_REG_PIC_SIZE),
    ENTRY(PDL_REG_WAKE_LATENCY),
    ENTRY(PDL_REG_FILL_RATE),
    ENTRY(PDL_REG_WAKE_THRESHOLD),
    ENTRY(PDL_REG_GEOMETRY),
    ENTRY(PDL_REG_ALLOC),
    ENTRY(PDL_REG_RELEASE),
    ENTRY(PDL_REG_SLOT_STATE),
    ENTRY(PDL_REG_RELEASED),
    ENTRY(PDL_REG_IRQ_STATUS),
    ENTRY(PDL_REG_IRQ_ENABLE),
    ENTRY(PDL_REG_ERR_INFO),
    ENTRY(PDL_REG_ERR_POS),
    ENTRY(PDL_REG_CNT_WR_BEATS),
    ENTRY(PDL_REG_CNT_RD_REQS),
    ENTRY(PDL_REG_CNT_HITS),
    ENTRY(PDL_REG_CNT_MISSES),
    ENTRY(PDL_REG_CNT_TABLE_READS),
    ENTRY(PDL_REG_CNT_DATA_READS),
    ENTRY(PDL_REG_CNT_WORD_WRITES),
    ENTRY(PDL_REG_CNT_LATE_WAKES),
    ENTRY(PDL_REG_CNT_HELD_CYCLES),
    ENTRY(PDL_REG_CNT_BANK_ON_LO),
    ENTRY(PDL_REG_CNT_BANK_ON_HI),
    ENTRY(PDL_REG_CNT_CTRL),
    ENTRY(PDL_NUM_SLOTS),
    ENTRY(PDL_REG_SLOT_BASE),
    ENTRY(PDL_REG_SLOT_STRIDE),
    ENTRY(PDL_SLOT_INFO),
    ENTRY(PDL_SLOT_CHAIN_LO),
    ENTRY(PDL_SLOT_CHAIN_HI),
    ENTRY(PDL_SLOT_NEXT_PAGE),
    ENTRY(PDL_ID_VALUE),
    ENTRY(PDL_CTRL_CACHE_EN_SHIFT),
    ENTRY(PDL_CTRL_CACHE_EN_MASK),
    ENTRY(PDL_CTRL_RESET),
    ENTRY(PDL_SEQ_CFG_CTU_SHIFT),
    ENTRY(PDL_SEQ_CFG_CTU_MASK),
    ENTRY(PDL_SEQ_CFG_BD10_SHIFT),
    ENTRY(PDL_SEQ_CFG_BD10_MASK),
    ENTRY(PDL_CTU_16),
    ENTRY(PDL_CTU_32),
    ENTRY(PDL_CTU_64),
    ENTRY(PDL_SEQ_CFG_RESET),
    ENTRY(PDL_PIC_SIZE_WIDTH_SHIFT),
    ENTRY(PDL_PIC_SIZE_WIDTH_MASK),
    ENTRY(PDL_PIC_SIZE_HEIGHT_SHIFT),
    ENTRY(PDL_PIC_SIZE_HEIGHT_MASK),
    ENTRY(PDL_SMALL_MAX_WIDTH),
    ENTRY(PDL_SMALL_MAX_HEIGHT),
    ENTRY(PDL_SMALL_MAX_BIT_DEPTH),
    ENTRY(PDL_LARGE_MAX_WIDTH),
    ENTRY(PDL_LARGE_MAX_HEIGHT),
    ENTRY(PDL_LARGE_MAX_BIT_DEPTH),
    ENTRY(PDL_WAKE_LATENCY_SHIFT),
    ENTRY(PDL_WAKE_LATENCY_MASK),
    ENTRY(PDL_WAKE_LATENCY_RESET),
    ENTRY(PDL_FILL_RATE_SHIFT),
    ENTRY(PDL_FILL_RATE_MASK),
    ENTRY(PDL_FILL_RATE_RESET),
    ENTRY(PDL_WAKE_THRESHOLD_SHIFT),
    ENTRY(PDL_WAKE_THRESHOLD_MASK),
    ENTRY(PDL_SMALL_WAKE_THRESHOLD_RESET),
    ENTRY(PDL_LARGE_WAKE_THRESHOLD_RESET),
    ENTRY(PDL_GEOMETRY_WIDTH_CTUS_SHIFT),
    ENTRY(PDL_GEOMETRY_WIDTH_CTUS_MASK),
    ENTRY(PDL_GEOMETRY_CTU_ROWS_SHIFT),
    ENTRY(PDL_GEOMETRY_CTU_ROWS_MASK),
    ENTRY(PDL_GEOMETRY_TABLE_PAGES_SHIFT),
    ENTRY(PDL_GEOMETRY_TABLE_PAGES_MASK),
    ENTRY(PDL_GEOMETRY_CFG_ERR_SHIFT),
    ENTRY(PDL_GEOMETRY_CFG_ERR_MASK),
    ENTRY(PDL_GEOMETRY_GEOM_ERR_SHIFT),
    ENTRY(PDL_GEOMETRY_GEOM_ERR_MASK),
    ENTRY(PDL_SMALL_GEOMETRY_RESET),
    ENTRY(PDL_LARGE_GEOMETRY_RESET),
    ENTRY(PDL_CMD_SLOT_SHIFT),
    ENTRY(PDL_CMD_SLOT_MASK),
    ENTRY(PDL_SLOT_STATE_FREE),
    ENTRY(PDL_SLOT_STATE_ALLOCATED),
    ENTRY(PDL_SLOT_STATE_RELEASING),
    ENTRY(PDL_SLOT_STATE_WIDTH),
    ENTRY(PDL_IRQ_RELEASED),
    ENTRY(PDL_IRQ_WR_SLOT_ERR),
    ENTRY(PDL_IRQ_WR_ORDER_ERR),
    ENTRY(PDL_IRQ_CFG_ERR),
    ENTRY(PDL_IRQ_POOL_EMPTY),
    ENTRY(PDL_IRQ_LATE_WAKE),
    ENTRY(PDL_IRQ_RD_ERR),
    ENTRY(PDL_NUM_IRQ),
    ENTRY(PDL_IRQ_ALL_MASK),
    ENTRY(PDL_IRQ_ERROR_MASK),
    ENTRY(PDL_ERR_INFO_CODE_SHIFT),
    ENTRY(PDL_ERR_INFO_CODE_MASK),
    ENTRY(PDL_ERR_INFO_SLOT_SHIFT),
    ENTRY(PDL_ERR_INFO_SLOT_MASK),
    ENTRY(PDL_ERR_INFO_SOURCE_SHIFT),
    ENTRY(PDL_ERR_INFO_SOURCE_MASK),
    ENTRY(PDL_ERR_INFO_PLANE_SHIFT),
    ENTRY(PDL_ERR_INFO_PLANE_MASK),
    ENTRY(PDL_ERR_CODE_NONE),
    ENTRY(PDL_ERR_POS_X_SHIFT),
    ENTRY(PDL_ERR_POS_X_MASK),
    ENTRY(PDL_ERR_POS_Y_SHIFT),
    ENTRY(PDL_ERR_POS_Y_MASK),
    ENTRY(PDL_CNT_CTRL_CLEAR_SHIFT),
    ENTRY(PDL_CNT_CTRL_CLEAR_MASK),
    ENTRY(PDL_INFO_STATE_SHIFT),
    ENTRY(PDL_INFO_STATE_MASK),
    ENTRY(PDL_INFO_COMPLETE_SHIFT),
    ENTRY(PDL_INFO_COMPLETE_MASK),
    ENTRY(PDL_INFO_WATERMARK_SHIFT),
    ENTRY(PDL_INFO_WATERMARK_MASK),
    ENTRY(PDL_INFO_CHAIN_LEN_SHIFT),
    ENTRY(PDL_INFO_CHAIN_LEN_MASK),
    ENTRY(PDL_INFO_CHAIN_CUR_SHIFT),
    ENTRY(PDL_INFO_CHAIN_CUR_MASK),
    ENTRY(PDL_NEXT_PAGE_SHIFT),
    ENTRY(PDL_NEXT_PAGE_MASK),
};

/* Returns 1 and the value when the macro is known, 0 otherwise */
int pdl_hdr_lookup(const char *name, unsigned *value) {
  for (unsigned index = 0; index < sizeof(hdr_table) / sizeof(hdr_table[0]); index++) {
    if (strcmp(hdr_table[index].name, name) == 0) {
      *value = hdr_table[index].value;
      return 1;
    }
  }
  *value = 0;
  return 0;
}

unsigned pdl_hdr_slot_reg(unsigned slot, unsigned offset) { return PDL_REG_SLOT(slot, offset); }

unsigned pdl_hdr_slot_state_mask(unsigned slot) { return PDL_SLOT_STATE_MASK(slot); }

unsigned pdl_hdr_chain_bank_mask(unsigned entry) { return PDL_CHAIN_BANK_MASK(entry); }

unsigned pdl_hdr_chain_valid_mask(unsigned entry) { return PDL_CHAIN_VALID_MASK(entry); }

unsigned pdl_hdr_slot_state_shift(unsigned slot) { return PDL_SLOT_STATE_SHIFT(slot); }

unsigned pdl_hdr_released_shift(unsigned slot) { return PDL_RELEASED_SHIFT(slot); }

unsigned pdl_hdr_released_mask(unsigned slot) { return PDL_RELEASED_MASK(slot); }

unsigned pdl_hdr_chain_entry_shift(unsigned entry) { return PDL_CHAIN_ENTRY_SHIFT(entry); }

unsigned pdl_hdr_chain_bank_shift(unsigned entry) { return PDL_CHAIN_BANK_SHIFT(entry); }

unsigned pdl_hdr_chain_valid_shift(unsigned entry) { return PDL_CHAIN_VALID_SHIFT(entry); }

unsigned pdl_hdr_err_code(unsigned irq) { return PDL_ERR_CODE(irq); }

unsigned pdl_hdr_mask(unsigned width, unsigned shift) { return PDL_MASK(width, shift); }

/* PDL_GET and PDL_SET paste the field name, so each field gets its own pair */
#define HDR_FIELDS(X)                                                                           \
  X(PDL_CTRL_CACHE_EN)                                                                          \
  X(PDL_SEQ_CFG_CTU)                                                                            \
  X(PDL_SEQ_CFG_BD10)                                                                           \
  X(PDL_PIC_SIZE_WIDTH)                                                                         \
  X(PDL_PIC_SIZE_HEIGHT)                                                                        \
  X(PDL_WAKE_LATENCY)                                                                           \
  X(PDL_FILL_RATE)                                                                              \
  X(PDL_WAKE_THRESHOLD)                                                                         \
  X(PDL_GEOMETRY_WIDTH_CTUS)                                                                    \
  X(PDL_GEOMETRY_CTU_ROWS)                                                                      \
  X(PDL_GEOMETRY_TABLE_PAGES)                                                                   \
  X(PDL_GEOMETRY_CFG_ERR)                                                                       \
  X(PDL_GEOMETRY_GEOM_ERR)                                                                      \
  X(PDL_CMD_SLOT)                                                                               \
  X(PDL_ERR_INFO_CODE)                                                                          \
  X(PDL_ERR_INFO_SLOT)                                                                          \
  X(PDL_ERR_INFO_SOURCE)                                                                        \
  X(PDL_ERR_INFO_PLANE)                                                                         \
  X(PDL_ERR_POS_X)                                                                              \
  X(PDL_ERR_POS_Y)                                                                              \
  X(PDL_CNT_CTRL_CLEAR)                                                                         \
  X(PDL_INFO_STATE)                                                                             \
  X(PDL_INFO_COMPLETE)                                                                          \
  X(PDL_INFO_WATERMARK)                                                                         \
  X(PDL_INFO_CHAIN_LEN)                                                                         \
  X(PDL_INFO_CHAIN_CUR)                                                                         \
  X(PDL_NEXT_PAGE)

#define FIELD_ACCESS(field)                                                                     \
  static unsigned get_##field(unsigned value) { return PDL_GET(value, field); }                \
  static unsigned set_##field(unsigned value) { return PDL_SET(field, value); }

#define FIELD_ENTRY(field) {#field, get_##field, set_##field},

HDR_FIELDS(FIELD_ACCESS)

struct field_entry {
  const char *name;
  unsigned (*get)(unsigned);
  unsigned (*set)(unsigned);
};

static const struct field_entry field_table[] = {HDR_FIELDS(FIELD_ENTRY)};

/* Applies PDL_GET and PDL_SET of a field to a value, or returns 0 for an unknown field */
int pdl_hdr_field(const char *name, unsigned value, unsigned *got, unsigned *set) {
  for (unsigned index = 0; index < sizeof(field_table) / sizeof(field_table[0]); index++) {
    if (strcmp(field_table[index].name, name) == 0) {
      *got = field_table[index].get(value);
      *set = field_table[index].set(value);
      return 1;
    }
  }
  *got = 0;
  *set = 0;
  return 0;
}

/* Every macro the header defines with a value, listed at build time from the header itself */
static const char *const macro_names[] = {
#include "pdl_regs_names.h"
};

unsigned pdl_hdr_macro_count(void) { return sizeof(macro_names) / sizeof(macro_names[0]); }

const char *pdl_hdr_macro_name(unsigned index) { return macro_names[index]; }

/*
 * Geometry written from the specification with plain division, as an independent
 * reference for the shift-based hardware. Returns the GEOMETRY fields packed as in the
 * header (configuration error bit left zero) and the table words through *table_words.
 */
unsigned pdl_ref_geometry(unsigned ctu_code, unsigned bd10, unsigned width, unsigned height,
                          unsigned max_width, unsigned max_height, unsigned max_depth,
                          unsigned *table_words, unsigned *row_words,
                          unsigned *groups_per_ctu) {
  unsigned ctu = 16u << ctu_code;
  unsigned err = 0;
  unsigned width_ctus;
  unsigned rows;
  unsigned words;
  unsigned pages;

  if (ctu_code > 2u) {
    err = 1;
    ctu = 16u << (ctu_code & 3u);
  }
  if (width == 0u || height == 0u || width % 8u != 0u || height % 8u != 0u) err = 1;
  if (width > max_width || height > max_height) err = 1;
  if (bd10 && max_depth < 10u) err = 1;

  width_ctus = (width + ctu - 1u) / ctu;
  rows = (height + ctu - 1u) / ctu;
  *groups_per_ctu = (ctu / 16u) * (ctu / 16u);
  *row_words = width_ctus * *groups_per_ctu + 1u;
  words = rows * *row_words;
  pages = (words + 255u) / 256u;
  *table_words = words;

  return PDL_SET(PDL_GEOMETRY_WIDTH_CTUS, width_ctus) | PDL_SET(PDL_GEOMETRY_CTU_ROWS, rows) |
         PDL_SET(PDL_GEOMETRY_TABLE_PAGES, pages) | PDL_SET(PDL_GEOMETRY_GEOM_ERR, err);
}

#ifdef __cplusplus
}
#endif
