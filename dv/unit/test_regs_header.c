/* ==========================================================================
 * test_regs_header.c : register header checked against the specification
 * ========================================================================== */

/*
 * Usage: test_regs_header SPEC.rst [--emit-sv FILE]
 *
 * The register map table (12.2) with its reset values, the MBIST register
 * table it refers to (15.12), the configuration record table (10), the
 * state and reason tables (8.2, 8.3), the reason codes added by the
 * in-field registers (14.6) and by memory BIST (15.12), the states added by
 * memory BIST (15.12), the repair record (15.4), the element fields and
 * memory status codes (15.7) and the watchdog defaults of the parameter
 * table (2) are parsed from the specification
 * and compared both ways with the macros of nsn_regs.h. With --emit-sv the
 * header values are also written as SystemVerilog localparams, so the
 * register testbench addresses the RTL through this header.
 */

#define _POSIX_C_SOURCE 200809L

#include <ctype.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nsn_regs.h"

#define MAX_LINES    4096
#define MAX_LINE     512
#define MAX_COLS     8
#define MAX_ROWS     128
#define MAX_TEXT     1024
#define MAX_TOKENS   96
#define MAX_FOUND    16

/* ==========================================================================
 * Header tables
 * ========================================================================== */
struct reg_ref {
  const char *name;
  unsigned    offset;
  int         seen;
};

struct field_ref {
  const char *reg;
  const char *field;
  unsigned    mask;
  unsigned    shift;
  int         seen;
};

struct cfg_ref {
  const char *field;
  unsigned    word;
  unsigned    words;
  unsigned    mask;
  unsigned    shift;
  int         seen;
};

struct reset_ref {
  const char   *reg;
  unsigned long value;
  int           seen;
};

struct code_ref {
  const char *name;
  unsigned    code;
  int         seen;
};

#define REG(r)      { #r, NSN_##r##_OFFSET, 0 }
#define FLD(r, f)   { #r, #f, NSN_##r##_##f##_MASK, NSN_##r##_##f##_SHIFT, 0 }
#define CFG(f)      { #f, NSN_CFG_##f##_WORD, NSN_CFG_##f##_WORDS, \
                      NSN_CFG_##f##_MASK, NSN_CFG_##f##_SHIFT, 0 }
#define RST(r)      { #r, NSN_##r##_RESET, 0 }
#define STATE(s)    { #s, NSN_STATE_##s, 0 }
#define REASON(s)   { #s, NSN_REASON_##s, 0 }
#define MEMST(s)    { #s, NSN_MEM_##s, 0 }
#define SUB(p, f)   { #f, NSN_##p##_##f##_MASK, NSN_##p##_##f##_SHIFT, 0 }

static struct reg_ref regs[] = {
  REG(ID),         REG(CTRL),       REG(STATUS),        REG(IRQ_STATUS),
  REG(IRQ_ENABLE), REG(START_WDOG), REG(RUN_WDOG),      REG(MARKER),
  REG(SEED_LO),    REG(SEED_HI),    REG(GOLDEN_LO),     REG(GOLDEN_HI),
  REG(GOLDEN_EN),  REG(MISR_LO),    REG(MISR_HI),       REG(FIRST_FAIL),
  REG(CKPT_COUNT), REG(ECC_SEC_COUNT), REG(ECC_SEC_ADDR), REG(ECC_DED_ADDR),
  REG(PAT_DONE),   REG(CKPT_BUF),
  REG(IF_CTRL),    REG(IF_PERIOD),  REG(IF_TOKEN_LIMIT), REG(IF_DRAIN_LIMIT),
  REG(IF_MISS_LIMIT), REG(IF_SLICE_LIMIT), REG(IF_STATUS), REG(IF_SLICES),
  REG(IF_SESSIONS), REG(IF_FIRST_FAIL), REG(IF_CLEAR),
  REG(MB_CFG0),    REG(MB_CFG1),    REG(MB_CFG2),       REG(MB_CFG3),
  REG(MB_CFG4),    REG(MB_CFG5),    REG(MB_CFG6),       REG(MB_STATUS),
  REG(MB_MEM_STATUS0), REG(MB_MEM_STATUS1), REG(MB_FIRST_FAIL), REG(MB_FIRST_ADDR),
  REG(MB_RUN_LEN), REG(MB_CYCLES),  REG(REP_CTRL),      REG(REP_WIN),
};

static struct field_ref fields[] = {
  FLD(CTRL, START),          FLD(CTRL, ABORT),          FLD(CTRL, CFG_SRC),
  FLD(CTRL, COMP_ENTER),     FLD(CTRL, COMP_EXIT),
  FLD(STATUS, BUSY),         FLD(STATUS, DONE),         FLD(STATUS, PASS),
  FLD(STATUS, REASON),       FLD(STATUS, STATE),        FLD(STATUS, LOCKOUT),
  FLD(STATUS, SEC_SEEN),     FLD(STATUS, DED_SEEN),     FLD(STATUS, COMP_ACTIVE),
  FLD(STATUS, SOURCE),
  FLD(IRQ_STATUS, DONE),     FLD(IRQ_STATUS, SEC),      FLD(IRQ_STATUS, LOCKOUT),
  FLD(IRQ_ENABLE, DONE),     FLD(IRQ_ENABLE, SEC),      FLD(IRQ_ENABLE, LOCKOUT),
  FLD(SEED_LO, VALUE),       FLD(SEED_HI, VALUE),
  FLD(GOLDEN_LO, VALUE),     FLD(GOLDEN_HI, VALUE),     FLD(GOLDEN_EN, ENABLE),
  FLD(MISR_LO, VALUE),       FLD(MISR_HI, VALUE),
  FLD(FIRST_FAIL, INDEX),    FLD(FIRST_FAIL, VALID),    FLD(CKPT_COUNT, COUNT),
  FLD(ECC_SEC_COUNT, COUNT), FLD(ECC_SEC_ADDR, ADDR),   FLD(ECC_SEC_ADDR, VALID),
  FLD(ECC_DED_ADDR, ADDR),   FLD(ECC_DED_ADDR, VALID),  FLD(PAT_DONE, COUNT),
  FLD(IF_CTRL, ENABLE),      FLD(IF_CTRL, SLICE_LEN),   FLD(IF_CTRL, SAVE_DIV),
  FLD(IF_MISS_LIMIT, COUNT),
  FLD(IF_STATUS, ACTIVE),    FLD(IF_STATUS, IN_SLICE),  FLD(IF_STATUS, RESULT_VALID),
  FLD(IF_STATUS, LAST_PASS), FLD(IF_STATUS, LAST_REASON), FLD(IF_STATUS, MISSES),
  FLD(IF_STATUS, FAIL),      FLD(IF_STATUS, START_REFUSED),
  FLD(IF_FIRST_FAIL, INDEX), FLD(IF_FIRST_FAIL, VALID),
  FLD(IF_CLEAR, CLEAR),
  FLD(MB_CFG0, CONTENT),     FLD(MB_CFG0, REP_SRC),     FLD(MB_CFG0, SOFT_EN),
  FLD(MB_CFG0, ROW_FAST),    FLD(MB_CFG0, BG),          FLD(MB_CFG6, MEM_EN),
  FLD(MB_STATUS, LOADED),    FLD(MB_STATUS, REP_DED),   FLD(MB_STATUS, REP_TIMEOUT),
  FLD(MB_STATUS, SOFT_SEEN), FLD(MB_STATUS, COLLAR_FAIL), FLD(MB_STATUS, COLLAR_IDX),
  FLD(MB_STATUS, TOO_LONG),  FLD(MB_STATUS, CHAIN_BUSY), FLD(MB_STATUS, READ_DONE),
  FLD(MB_STATUS, CMD_DROPPED),
  FLD(MB_FIRST_FAIL, MEM),   FLD(MB_FIRST_FAIL, PASS),  FLD(MB_FIRST_FAIL, BG),
  FLD(MB_FIRST_FAIL, ELEMENT), FLD(MB_FIRST_FAIL, OP), FLD(MB_FIRST_FAIL, VALID),
  FLD(MB_FIRST_ADDR, ADDR),
  FLD(REP_CTRL, LOAD),       FLD(REP_CTRL, READ),
};

/* Reset values of the map rows other than the watchdogs */
static struct reset_ref resets[] = {
  RST(IF_CTRL),        RST(IF_PERIOD),     RST(IF_TOKEN_LIMIT), RST(IF_DRAIN_LIMIT),
  RST(IF_MISS_LIMIT),  RST(IF_SLICE_LIMIT),
  RST(MB_CFG0),        RST(MB_CFG1),       RST(MB_CFG2),        RST(MB_CFG3),
  RST(MB_CFG4),        RST(MB_CFG5),
};

static struct cfg_ref cfgs[] = {
  CFG(PAT_COUNT),     CFG(SHIFT_LEN),    CFG(DIV_SEL),      CFG(BUDGET),
  CFG(COMP_MODE),     CFG(CKPT_INTERVAL), CFG(RESEED_COUNT), CFG(MASK_COUNT),
  CFG(EARLY_STOP),    CFG(TP_ENABLE),    CFG(COMP_MASK_EN), CFG(PULSE_MODE),
  CFG(GAP),           CFG(PRE_SETTLE),   CFG(POST_SETTLE),  CFG(SOFT_SHIFTS),
  CFG(PART_RST_CYCLES), CFG(XB_SEL),     CFG(COMP_INIT_ADV), CFG(STATIC_MASK),
  CFG(TP_BOUND),      CFG(TP_GROUPS),
};

static struct code_ref states[] = {
  STATE(IDLE), STATE(FENCE), STATE(TOKEN),   STATE(TEST),
  STATE(RELEASE), STATE(PRST), STATE(DONE), STATE(RECOVER),
  STATE(MBIST), STATE(LOAD),
};

static struct code_ref reasons[] = {
  REASON(NONE),       REASON(CKPT_FAIL),  REASON(FINAL_FAIL), REASON(DESC_DED),
  REASON(STREAM_DED), REASON(ABORT),      REASON(START_WDOG), REASON(RUN_WDOG),
  REASON(NO_GOLDEN),  REASON(DESC_INVALID), REASON(RESET),      REASON(CRC),
  REASON(MISSED),     REASON(SLICE_WDOG), REASON(MBIST),    REASON(REP_LOAD),
};

#define CONTENT(s)  { #s, NSN_MB_CONTENT_##s, 0 }
#define REP_SRC(s)  { #s, NSN_MB_REP_SRC_##s, 0 }

static struct code_ref contents[] = {
  CONTENT(LBIST), CONTENT(MBIST), CONTENT(MBIST_LBIST),
};

static struct code_ref rep_srcs[] = {
  REP_SRC(OFF), REP_SRC(FUSES), REP_SRC(CURRENT),
};

static struct code_ref mem_states[] = {
  MEMST(NOT_TESTED), MEMST(PASS), MEMST(PASS_FUSE), MEMST(PASS_SOFT),
  MEMST(FAIL_REPAIRABLE), MEMST(UNREPAIRABLE),
};

/* Fields of one element of the table (15.7) and of the repair record (15.4) */
struct sub_ref {
  const char *field;
  unsigned    mask;
  unsigned    shift;
  int         seen;
};

static struct sub_ref elem_fields[] = {
  SUB(MB_ELEM, KIND), SUB(MB_ELEM, COUNT), SUB(MB_ELEM, OPS), SUB(MB_ELEM, LENGTH),
};

static struct sub_ref rec_lo_fields[] = {
  SUB(REP_LO, ROW0), SUB(REP_LO, ROW1),
};

static struct sub_ref rec_hi_fields[] = {
  SUB(REP_HI, COL0),       SUB(REP_HI, COL1),       SUB(REP_HI, FAIL_SEEN),
  SUB(REP_HI, NO_SOLUTION), SUB(REP_HI, SPARE_ROWS), SUB(REP_HI, SPARE_COLS),
};

#define COUNT_OF(a) (sizeof(a) / sizeof((a)[0]))

/* ==========================================================================
 * Reporting
 * ========================================================================== */
static int failures;

static void fail(const char *fmt, ...)
{
  va_list args;
  va_start(args, fmt);
  fprintf(stderr, "FAIL: ");
  vfprintf(stderr, fmt, args);
  fprintf(stderr, "\n");
  va_end(args);
  failures++;
}

/* ==========================================================================
 * Specification text
 * ========================================================================== */
static char *lines[MAX_LINES];
static int   line_count;

static void read_spec(const char *path)
{
  FILE *file = fopen(path, "r");
  char  buffer[MAX_LINE];

  if (file == NULL) {
    fprintf(stderr, "FAIL: cannot open %s\n", path);
    exit(2);
  }
  while (fgets(buffer, sizeof buffer, file) != NULL) {
    size_t length = strlen(buffer);
    while (length > 0 && (buffer[length - 1] == '\n' || buffer[length - 1] == '\r')) {
      buffer[--length] = '\0';
    }
    if (line_count == MAX_LINES) {
      fprintf(stderr, "FAIL: %s is longer than %d lines\n", path, MAX_LINES);
      exit(2);
    }
    lines[line_count++] = strdup(buffer);
  }
  fclose(file);
}

static void trim(char *text)
{
  size_t start = 0;
  size_t length = strlen(text);

  while (length > 0 && isspace((unsigned char)text[length - 1])) {
    text[--length] = '\0';
  }
  while (isspace((unsigned char)text[start])) {
    start++;
  }
  memmove(text, text + start, length - start + 1);
}

static int is_rule(const char *line)
{
  return line[0] == '=' && strspn(line, "= ") == strlen(line);
}

/* Line after the underline of a section heading */
static int find_section(const char *title)
{
  for (int i = 0; i + 1 < line_count; i++) {
    const char *under = lines[i + 1];
    if (strcmp(lines[i], title) == 0 && under[0] != '\0'
        && (strspn(under, "-") == strlen(under) || strspn(under, "=") == strlen(under))) {
      return i + 2;
    }
  }
  fail("section '%s' not found", title);
  return -1;
}

/* ==========================================================================
 * Simple tables
 * ========================================================================== */
struct table {
  int  cols;
  int  rows;
  char cell[MAX_ROWS][MAX_COLS][MAX_TEXT];
};

static void append(char *cell, const char *text)
{
  size_t used = strlen(cell);
  int    written;

  if (text[0] == '\0') {
    return;
  }
  written = snprintf(cell + used, MAX_TEXT - used, "%s%s", used ? " " : "", text);
  if (written < 0 || (size_t)written >= MAX_TEXT - used) {
    fprintf(stderr, "FAIL table cell longer than %d characters\n", MAX_TEXT - 1);
    exit(1);
  }
}

/* First simple table after line 'from'; returns 0 when none is found */
static int parse_table(int from, struct table *table)
{
  int rule = -1;
  int start[MAX_COLS];
  int cols = 0;

  memset(table, 0, sizeof *table);
  if (from < 0) {
    return 0;
  }
  for (int i = from; i < line_count; i++) {
    if (is_rule(lines[i])) {
      rule = i;
      break;
    }
  }
  if (rule < 0 || rule + 2 >= line_count || !is_rule(lines[rule + 2])) {
    fail("no table after line %d", from + 1);
    return 0;
  }

  for (int c = 0; lines[rule][c] != '\0'; c++) {
    if (lines[rule][c] == '=' && (c == 0 || lines[rule][c - 1] == ' ')) {
      if (cols == MAX_COLS) {
        fail("table at line %d has too many columns", rule + 1);
        return 0;
      }
      start[cols++] = c;
    }
  }
  table->cols = cols;

  for (int i = rule + 3; i < line_count && !is_rule(lines[i]); i++) {
    const char *line = lines[i];
    int         length = (int)strlen(line);
    char        piece[MAX_TEXT];

    if (length == 0) {
      continue;
    }
    if (!isspace((unsigned char)line[0])) {
      if (table->rows == MAX_ROWS) {
        fail("table at line %d has too many rows", rule + 1);
        return 0;
      }
      table->rows++;
    } else if (table->rows == 0) {
      fail("continuation before the first row at line %d", i + 1);
      return 0;
    }
    for (int c = 0; c < cols; c++) {
      int begin = start[c];
      int end = (c + 1 < cols) ? start[c + 1] : length;
      if (begin >= length) {
        break;
      }
      if (end > length) {
        end = length;
      }
      snprintf(piece, sizeof piece, "%.*s", end - begin, line + begin);
      trim(piece);
      append(table->cell[table->rows - 1][c], piece);
    }
  }
  return table->rows > 0;
}

/* ==========================================================================
 * Field text
 * ========================================================================== */
struct doc_field {
  unsigned high;
  unsigned low;
  char     name[64];
};

static int is_upper_name(const char *token)
{
  if (!isupper((unsigned char)token[0])) {
    return 0;
  }
  for (const char *p = token; *p != '\0'; p++) {
    if (!isupper((unsigned char)*p) && !isdigit((unsigned char)*p) && *p != '_') {
      return 0;
    }
  }
  return 1;
}

static int parse_range(const char *token, unsigned *high, unsigned *low)
{
  char tail;
  if (sscanf(token, "%u:%u%c", high, low, &tail) == 2) {
    return 1;
  }
  if (strspn(token, "0123456789") == strlen(token) && token[0] != '\0') {
    *high = *low = (unsigned)strtoul(token, NULL, 10);
    return 1;
  }
  return 0;
}

/*
 * A bit range is a field when it opens the text, follows the word "bits"
 * or is followed by an upper-case field name. Ranges of the upper word of
 * a 64-bit value (bits 63:32) are register bits 31:0.
 */
static int parse_fields(const char *text, struct doc_field *found)
{
  char  copy[MAX_TEXT];
  char *tokens[MAX_TOKENS];
  int   count = 0;
  int   fields_found = 0;
  int   depth = 0;

  /* Text in parentheses explains values and holds no fields */
  snprintf(copy, sizeof copy, "%s", text);
  for (char *token = strtok(copy, " \t,;"); token != NULL && count < MAX_TOKENS;
       token = strtok(NULL, " \t,;")) {
    int inside = depth > 0 || token[0] == '(';
    for (const char *p = token; *p != '\0'; p++) {
      depth += (*p == '(') - (*p == ')');
    }
    if (depth < 0) {
      depth = 0;
    }
    if (!inside) {
      tokens[count++] = token;
    }
  }

  for (int t = 0; t < count; t++) {
    unsigned high;
    unsigned low;
    int      named = (t + 1 < count) && is_upper_name(tokens[t + 1]);
    int      after_bits = (t > 0) && strcmp(tokens[t - 1], "bits") == 0;

    if (!parse_range(tokens[t], &high, &low)) {
      continue;
    }
    if (!(t == 0 || after_bits || named)) {
      continue;
    }
    if (fields_found == MAX_FOUND) {
      fail("too many fields in '%s'", text);
      break;
    }
    if (low >= 32 && high >= 32) {
      high -= 32;
      low -= 32;
    }
    found[fields_found].high = high;
    found[fields_found].low = low;
    snprintf(found[fields_found].name, sizeof found[fields_found].name, "%s",
             named ? tokens[t + 1] : "");
    fields_found++;
  }
  return fields_found;
}

static unsigned range_mask(unsigned high, unsigned low)
{
  unsigned width = high - low + 1;
  unsigned ones = (width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1u);
  return ones << low;
}

/* ==========================================================================
 * Register map
 * ========================================================================== */
static struct reg_ref *find_reg(const char *name)
{
  for (size_t i = 0; i < COUNT_OF(regs); i++) {
    if (strcmp(regs[i].name, name) == 0) {
      return &regs[i];
    }
  }
  return NULL;
}

static void check_reg_fields(const char *reg, const char *text)
{
  struct doc_field found[MAX_FOUND];
  int              count = parse_fields(text, found);

  for (int d = 0; d < count; d++) {
    int matched = 0;
    for (size_t h = 0; h < COUNT_OF(fields); h++) {
      if (strcmp(fields[h].reg, reg) != 0) {
        continue;
      }
      if (fields[h].mask == range_mask(found[d].high, found[d].low)
          && fields[h].shift == found[d].low
          && (found[d].name[0] == '\0' || strcmp(found[d].name, fields[h].field) == 0)) {
        fields[h].seen = 1;
        matched = 1;
      }
    }
    if (!matched) {
      fail("%s field %u:%u %s has no matching macro", reg, found[d].high, found[d].low,
           found[d].name);
    }
  }
}

/* 32'd value with digit separators; returns 0 when none is found */
static int parse_decimal32(const char *text, unsigned long *value)
{
  const char *digits = strstr(text, "32'd");
  int         count = 0;

  if (digits == NULL) {
    return 0;
  }
  *value = 0;
  for (digits += 4; isdigit((unsigned char)*digits) || *digits == '_'; digits++) {
    if (*digits != '_') {
      *value = *value * 10 + (unsigned long)(*digits - '0');
      count++;
    }
  }
  return count > 0 && *value <= 0xFFFFFFFFul;
}

/* Default of a top-level parameter from the table of section 2 */
static int parameter_default(const char *parameter, unsigned long *value)
{
  struct table *table = calloc(1, sizeof *table);
  int           found = 0;

  if (!parse_table(find_section("2 Parameters"), table)) {
    fail("parameter table not parsed");
  }
  for (int r = 0; r < table->rows && !found; r++) {
    if (strcmp(table->cell[r][0], parameter) == 0) {
      found = parse_decimal32(table->cell[r][1], value);
    }
  }
  free(table);
  return found;
}

/* Watchdog row: "reset 32'dN (PARAMETER)", equal to the header and to the
 * parameter default */
static void check_wdog_reset(const char *reg, const char *text, unsigned long header)
{
  unsigned long reset;
  unsigned long fallback;
  char          parameter[64];
  const char   *open = strchr(text, '(');

  if (!parse_decimal32(text, &reset) || open == NULL
      || sscanf(open, "(%63[A-Z_])", parameter) != 1) {
    fail("%s row: reset value or parameter not read from '%s'", reg, text);
    return;
  }
  if (reset != header) {
    fail("%s reset %lu, header %lu", reg, reset, header);
  }
  if (!parameter_default(parameter, &fallback)) {
    fail("%s: parameter %s has no default in the parameter table", reg, parameter);
  } else if (fallback != reset) {
    fail("%s reset %lu, parameter %s default %lu", reg, reset, parameter, fallback);
  }
}

static struct reset_ref *find_reset(const char *reg)
{
  for (size_t i = 0; i < COUNT_OF(resets); i++) {
    if (strcmp(resets[i].reg, reg) == 0) {
      return &resets[i];
    }
  }
  return NULL;
}

/*
 * "reset V" in a map row, V being 32'hX, 32'dN, a plain decimal or a
 * parameter of section 2. Returns 0 when the row gives no reset value.
 */
static int parse_reset(const char *reg, const char *text, unsigned long *value)
{
  const char *at = text;

  while ((at = strstr(at, "reset ")) != NULL) {
    const char *v = at + 6;
    if (at != text && at[-1] != ' ') {
      at = v;
      continue;
    }
    if (strncmp(v, "32'h", 4) == 0 || strncmp(v, "32'd", 4) == 0) {
      int           hex = (v[3] == 'h');
      int           digits = 0;
      unsigned long parsed = 0;
      for (v += 4; isxdigit((unsigned char)*v) || *v == '_'; v++) {
        if (*v == '_') {
          continue;
        }
        if (!hex && !isdigit((unsigned char)*v)) {
          break;
        }
        parsed = parsed * (hex ? 16u : 10u)
                 + (unsigned long)(isdigit((unsigned char)*v) ? *v - '0'
                                                              : toupper((unsigned char)*v) - 'A' + 10);
        digits++;
      }
      if (digits == 0 || parsed > 0xFFFFFFFFul) {
        fail("%s row: reset value not read from '%s'", reg, text);
        return 0;
      }
      *value = parsed;
      return 1;
    }
    if (isdigit((unsigned char)*v)) {
      *value = strtoul(v, NULL, 10);
      return 1;
    }
    if (isupper((unsigned char)*v)) {
      char parameter[64];
      if (sscanf(v, "%63[A-Z0-9_]", parameter) != 1 || !parameter_default(parameter, value)) {
        fail("%s row: reset %s has no default in the parameter table", reg, v);
        return 0;
      }
      return 1;
    }
    at = v;
  }
  return 0;
}

static void check_reset(const char *reg, const char *text)
{
  unsigned long     value;
  struct reset_ref *reset = find_reset(reg);

  if (!parse_reset(reg, text, &value)) {
    if (reset != NULL) {
      fail("%s has a reset macro, the map gives no reset value", reg);
    }
    return;
  }
  if (reset == NULL) {
    fail("%s reset %lu has no header macro", reg, value);
    return;
  }
  reset->seen = 1;
  if (reset->value != value) {
    fail("%s reset 0x%08lx, header 0x%08lx", reg, value, reset->value);
  }
}

/* Line after the underline of the section numbered 'number' */
static int find_numbered_section(const char *number)
{
  size_t length = strlen(number);

  for (int i = 0; i + 1 < line_count; i++) {
    const char *under = lines[i + 1];
    if (strncmp(lines[i], number, length) == 0 && lines[i][length] == ' ' && under[0] != '\0'
        && (strspn(under, "-") == strlen(under) || strspn(under, "=") == strlen(under))) {
      return i + 2;
    }
  }
  fail("section %s not found", number);
  return -1;
}

/* "(N to M)" or "N to M" after 'key' in a row text */
static int parse_span(const char *text, const char *key, unsigned *first, unsigned *last)
{
  const char *at = strstr(text, key);
  return at != NULL && sscanf(at + strlen(key), "%u to %u", first, last) == 2;
}

/*
 * Element rows of the MBIST table: "element 0 in 15:0, element 1 in
 * 31:16" gives the layout, and later rows name only their elements
 * ("elements 2 and 3"), which take the same places.
 */
static unsigned elem_high[2];
static unsigned elem_low[2];
static int      elem_layout;
static int      elem_seen[NSN_MB_ELEMS];

static void check_elem_row(const char *reg, unsigned offset, const char *text)
{
  unsigned elems[2];

  if (strncmp(text, "element ", 8) == 0) {
    if (sscanf(text, "element %u in %u:%u, element %u in %u:%u", &elems[0], &elem_high[0],
               &elem_low[0], &elems[1], &elem_high[1], &elem_low[1]) != 6) {
      fail("%s row: element layout not read from '%s'", reg, text);
      return;
    }
    elem_layout = 1;
  } else if (sscanf(text, "elements %u and %u", &elems[0], &elems[1]) != 2 || !elem_layout) {
    fail("%s row: elements not read from '%s'", reg, text);
    return;
  }
  for (int i = 0; i < 2; i++) {
    unsigned e = elems[i];
    if (e >= NSN_MB_ELEMS) {
      fail("%s holds element %u, header has %u elements", reg, e, NSN_MB_ELEMS);
      continue;
    }
    elem_seen[e] = 1;
    if (NSN_MB_ELEM_OFFSET(e) != offset || NSN_MB_ELEM_SHIFT(e) != elem_low[i]
        || NSN_MB_ELEM_MASK(e) != range_mask(elem_high[i], elem_low[i])) {
      fail("element %u in %s bits %u:%u, header 0x%03x mask 0x%08x shift %u", e, reg,
           elem_high[i], elem_low[i], NSN_MB_ELEM_OFFSET(e), NSN_MB_ELEM_MASK(e),
           NSN_MB_ELEM_SHIFT(e));
    }
  }
}

/* Largest NUM_MEMS, "1 to N" in the parameter table of section 15.1 */
static unsigned max_mems(void)
{
  struct table *table = calloc(1, sizeof *table);
  unsigned      first = 0;
  unsigned      last = 0;

  if (!parse_table(find_numbered_section("15.1"), table)) {
    fail("MBIST parameter table not parsed");
  }
  for (int r = 0; r < table->rows; r++) {
    if (strcmp(table->cell[r][0], "NUM_MEMS") == 0
        && !parse_span(table->cell[r][2], ", ", &first, &last)) {
      fail("NUM_MEMS range not read from '%s'", table->cell[r][2]);
    }
  }
  free(table);
  if (last == 0) {
    fail("NUM_MEMS not in the MBIST parameter table");
  }
  return last;
}

/* "group of memory k in bits 2k + 1:2k" */
static void check_group_row(const char *text)
{
  unsigned stride;
  unsigned top;
  unsigned low_stride;
  const char *at = strstr(text, "in bits ");

  if (at == NULL || sscanf(at, "in bits %uk + %u:%uk", &stride, &top, &low_stride) != 3
      || stride != low_stride) {
    fail("MB_CFG5 row: group layout not read from '%s'", text);
    return;
  }
  for (unsigned k = 0; k < NSN_REP_WIN_ENTRIES; k++) {
    if (NSN_MB_CFG5_GROUP_SHIFT(k) != stride * k
        || NSN_MB_CFG5_GROUP_MASK(k) != range_mask(stride * k + top, stride * k)) {
      fail("group of memory %u: header mask 0x%08x shift %u", k, NSN_MB_CFG5_GROUP_MASK(k),
           NSN_MB_CFG5_GROUP_SHIFT(k));
    }
  }
}

/*
 * "status of memory k (0 to 7) in 4k + 2:4k", then "memories 8 to 15" in
 * the next register with the same layout
 */
static unsigned mem_stride;
static unsigned mem_top;
static int      mem_layout;
static int      mem_seen[NSN_REP_WIN_ENTRIES];

static void check_mem_status_row(const char *reg, unsigned offset, const char *text)
{
  unsigned first;
  unsigned last;
  unsigned low_stride;

  if (strncmp(text, "status of memory k ", 19) == 0) {
    const char *at = strstr(text, ") in ");
    if (!parse_span(text, "(", &first, &last) || at == NULL
        || sscanf(at, ") in %uk + %u:%uk", &mem_stride, &mem_top, &low_stride) != 3
        || mem_stride != low_stride) {
      fail("%s row: status layout not read from '%s'", reg, text);
      return;
    }
    mem_layout = 1;
  } else if (!parse_span(text, "memories ", &first, &last) || !mem_layout) {
    fail("%s row: memories not read from '%s'", reg, text);
    return;
  }
  if (last - first + 1 != NSN_MB_MEM_STATUS_PER_REG) {
    fail("%s holds memories %u to %u, header %u a register", reg, first, last,
         NSN_MB_MEM_STATUS_PER_REG);
  }
  for (unsigned k = first; k <= last && k < NSN_REP_WIN_ENTRIES; k++) {
    unsigned low = mem_stride * (k - first);
    mem_seen[k] = 1;
    if (NSN_MB_MEM_STATUS_OFFSET(k) != offset || NSN_MB_MEM_STATUS_SHIFT(k) != low
        || NSN_MB_MEM_STATUS_MASK(k) != range_mask(low + mem_top, low)) {
      fail("status of memory %u in %s: header 0x%03x mask 0x%08x", k, reg,
           NSN_MB_MEM_STATUS_OFFSET(k), NSN_MB_MEM_STATUS_MASK(k));
    }
  }
}

/* "record of memory k at 0x300 + 8k (bits 31:0) and 0x304 + 8k (63:32)" */
static void check_window_row(const char *text)
{
  unsigned    lo_base;
  unsigned    lo_stride;
  unsigned    hi_base;
  unsigned    hi_stride;
  const char *lo = strstr(text, "0x");
  const char *hi = (lo != NULL) ? strstr(lo + 2, "0x") : NULL;
  unsigned    entries = max_mems();

  if (lo == NULL || hi == NULL || sscanf(lo, "0x%x + %uk", &lo_base, &lo_stride) != 2
      || sscanf(hi, "0x%x + %uk", &hi_base, &hi_stride) != 2
      || strstr(text, "k below NUM_MEMS") == NULL) {
    fail("REP_WIN row: cannot read '%s'", text);
    return;
  }
  if (entries != NSN_REP_WIN_ENTRIES) {
    fail("REP_WIN has up to %u entries, header %u", entries, NSN_REP_WIN_ENTRIES);
  }
  for (unsigned k = 0; k < NSN_REP_WIN_ENTRIES; k++) {
    if (NSN_REP_WIN_LO_OFFSET(k) != lo_base + lo_stride * k
        || NSN_REP_WIN_HI_OFFSET(k) != hi_base + hi_stride * k) {
      fail("REP_WIN entry %u offsets differ", k);
    }
  }
}

/* Bits named in the row with "(W1C)" after them */
static void check_w1c(const char *reg, const char *text, unsigned header)
{
  struct doc_field found[MAX_FOUND];
  int              count = parse_fields(text, found);
  unsigned         mask = 0;

  for (int d = 0; d < count; d++) {
    char        key[96];
    const char *at;
    snprintf(key, sizeof key, "%s (W1C)", found[d].name);
    at = strstr(text, key);
    if (found[d].name[0] != '\0' && at != NULL && (at == text || at[-1] == ' ')) {
      mask |= range_mask(found[d].high, found[d].low);
    }
  }
  if (mask == 0 || mask != header) {
    fail("%s W1C bits 0x%08x, header 0x%08x", reg, mask, header);
  }
}

/*
 * Value list of a field, "CONTENT (0 LBIST, 1 MBIST, 2 MBIST then LBIST,
 * 3 LBIST)": words joined by '_' without "then", upper case. A name given
 * twice is an alias and keeps the code of its first place.
 */
static void check_value_list(const char *reg, const char *text, const char *field,
                             struct code_ref *codes, size_t count)
{
  char        key[64];
  char        list[MAX_TEXT];
  const char *at;
  const char *end;
  int         entries = 0;

  snprintf(key, sizeof key, "%s (", field);
  at = strstr(text, key);
  end = (at != NULL) ? strchr(at, ')') : NULL;
  if (at == NULL || end == NULL) {
    fail("%s.%s value list not found", reg, field);
    return;
  }
  at += strlen(key);
  snprintf(list, sizeof list, "%.*s", (int)(end - at), at);

  for (char *entry = strtok(list, ","); entry != NULL; entry = strtok(NULL, ",")) {
    unsigned code;
    int      used;
    char     name[64] = "";
    char     copy[128];
    char    *save = NULL;
    int      matched = 0;

    if (sscanf(entry, " %u%n", &code, &used) != 1) {
      fail("%s.%s value '%s' not read", reg, field, entry);
      continue;
    }
    snprintf(copy, sizeof copy, "%s", entry + used);
    for (char *word = strtok_r(copy, " ", &save); word != NULL; word = strtok_r(NULL, " ", &save)) {
      if (strcmp(word, "then") == 0) {
        continue;
      }
      if (name[0] != '\0') {
        strncat(name, "_", sizeof name - strlen(name) - 1);
      }
      strncat(name, word, sizeof name - strlen(name) - 1);
    }
    for (char *p = name; *p != '\0'; p++) {
      *p = (char)toupper((unsigned char)*p);
    }
    for (size_t h = 0; h < count; h++) {
      if (strcmp(codes[h].name, name) == 0) {
        matched = 1;
        if (!codes[h].seen && codes[h].code != code) {
          fail("%s.%s %s is %u, header %u", reg, field, name, code, codes[h].code);
        }
        codes[h].seen = 1;
      }
    }
    if (!matched) {
      fail("%s.%s value %s has no header macro", reg, field, name);
    }
    entries++;
  }
  if (entries == 0) {
    fail("%s.%s value list is empty", reg, field);
  }
  for (size_t h = 0; h < count; h++) {
    if (!codes[h].seen) {
      fail("header %s.%s value %s is not in the map", reg, field, codes[h].name);
    }
  }
}

static void check_map_rows(struct table *table, int nested);

static void check_map_row(struct table *table, int r, int nested)
{
  const char     *offset_text = table->cell[r][0];
  const char     *name = table->cell[r][1];
  const char     *text = table->cell[r][3];
  unsigned        offset = (unsigned)strtoul(offset_text, NULL, 16);
  struct reg_ref *reg;
  const char     *listed = strstr(text, "listed in section ");

  /* A block of the map described in a section of its own */
  if (listed != NULL) {
    char          number[16];
    struct table *block;
    if (nested || sscanf(listed, "listed in section %15[0-9.]", number) != 1) {
      fail("map row '%s': section reference not read from '%s'", name, text);
      return;
    }
    if (number[strlen(number) - 1] == '.') {
      number[strlen(number) - 1] = '\0';
    }
    block = calloc(1, sizeof *block);
    if (!parse_table(find_numbered_section(number), block)) {
      fail("register table of section %s not parsed", number);
    } else {
      if (block->cols != 4) {
        fail("register table of section %s has %d columns, expected 4", number, block->cols);
      }
      if ((unsigned)strtoul(block->cell[0][0], NULL, 16) != offset) {
        fail("section %s starts at %s, the map at 0x%03x", number, block->cell[0][0], offset);
      }
      check_map_rows(block, 1);
    }
    free(block);
    return;
  }

  /* CFG1 .. CFG15: base plus stride from the field text */
  if (strncmp(name, "CFG1 ", 5) == 0) {
    unsigned base;
    unsigned stride;
    if (sscanf(text, "0x%x + %un", &base, &stride) != 2) {
      fail("CFG row: cannot read '%s'", text);
      return;
    }
    if (NSN_CFG_OFFSET(NSN_CFG_FIRST) != offset) {
      fail("CFG1 offset 0x%03x, header 0x%03x", offset, NSN_CFG_OFFSET(NSN_CFG_FIRST));
    }
    for (unsigned n = NSN_CFG_FIRST; n <= NSN_CFG_LAST; n++) {
      if (NSN_CFG_OFFSET(n) != base + stride * n) {
        fail("CFG%u offset 0x%03x, header 0x%03x", n, base + stride * n, NSN_CFG_OFFSET(n));
      }
    }
    if (strstr(name, "CFG15") == NULL || NSN_CFG_LAST != 15u || NSN_CFG_FIRST != 1u) {
      fail("CFG range in the map is '%s'", name);
    }
    return;
  }

  reg = find_reg(name);
  if (reg == NULL) {
    fail("register %s of the map has no header macro", name);
    return;
  }
  if (reg->seen) {
    fail("register %s is listed twice", name);
  }
  reg->seen = 1;
  if (reg->offset != offset) {
    fail("%s offset 0x%03x, header 0x%03x", name, offset, reg->offset);
  }

  if (strcmp(name, "START_WDOG") == 0) {
    check_wdog_reset(name, text, NSN_START_WDOG_RESET);
    return;
  }
  if (strcmp(name, "RUN_WDOG") == 0) {
    check_wdog_reset(name, text, NSN_RUN_WDOG_RESET);
    return;
  }

  if (strcmp(name, "CKPT_BUF") == 0) {
    unsigned lo_base;
    unsigned lo_stride;
    unsigned hi_base;
    unsigned hi_stride;
    unsigned first;
    unsigned last;
    const char *lo = strstr(text, "0x");
    const char *hi = (lo != NULL) ? strstr(lo + 2, "0x") : NULL;
    const char *range = strstr(text, "e = ");
    if (lo == NULL || hi == NULL || range == NULL
        || sscanf(lo, "0x%x + %ue", &lo_base, &lo_stride) != 2
        || sscanf(hi, "0x%x + %ue", &hi_base, &hi_stride) != 2
        || sscanf(range, "e = %u to %u", &first, &last) != 2) {
      fail("CKPT_BUF row: cannot read '%s'", text);
      return;
    }
    if (first != 0 || last + 1 != NSN_CKPT_BUF_ENTRIES) {
      fail("CKPT_BUF entries %u to %u, header %u", first, last, NSN_CKPT_BUF_ENTRIES);
    }
    for (unsigned e = first; e <= last; e++) {
      if (NSN_CKPT_BUF_LO_OFFSET(e) != lo_base + lo_stride * e
          || NSN_CKPT_BUF_HI_OFFSET(e) != hi_base + hi_stride * e) {
        fail("CKPT_BUF entry %u offsets differ", e);
      }
    }
    return;
  }

  if (strcmp(name, "REP_WIN") == 0) {
    check_window_row(text);
    return;
  }

  if (strcmp(name, "MARKER") == 0) {
    unsigned    high;
    unsigned    low;
    const char *value = strstr(text, "32'h");
    if (value == NULL || sscanf(value, "32'h%x_%x", &high, &low) != 2
        || ((high << 16) | low) != NSN_MARKER_VALUE) {
      fail("MARKER value '%s' differs from 0x%08x", text, NSN_MARKER_VALUE);
    }
    return;
  }

  if (strncmp(text, "as ", 3) == 0) {
    const char *other = text + 3;
    int         copied = 0;
    for (int s = 0; s < table->rows; s++) {
      if (strcmp(table->cell[s][1], other) == 0) {
        check_reg_fields(name, table->cell[s][3]);
        copied = 1;
      }
    }
    if (!copied) {
      fail("%s refers to unknown register '%s'", name, other);
    }
    return;
  }

  if (strncmp(text, "element", 7) == 0) {
    check_elem_row(name, offset, text);
  } else if (strcmp(name, "MB_CFG5") == 0) {
    check_group_row(text);
  } else if (strncmp(name, "MB_MEM_STATUS", 13) == 0) {
    check_mem_status_row(name, offset, text);
  } else {
    check_reg_fields(name, text);
  }
  if (strcmp(name, "MB_STATUS") == 0) {
    check_w1c(name, text, NSN_MB_STATUS_W1C_MASK);
  }
  if (strcmp(name, "MB_CFG0") == 0) {
    check_value_list(name, text, "CONTENT", contents, COUNT_OF(contents));
    check_value_list(name, text, "REP_SRC", rep_srcs, COUNT_OF(rep_srcs));
  }
  check_reset(name, text);
}

static void check_map_rows(struct table *table, int nested)
{
  for (int r = 0; r < table->rows; r++) {
    check_map_row(table, r, nested);
  }
}

static void check_register_map(void)
{
  struct table *table = calloc(1, sizeof *table);
  int           section = find_section("12.2 Map");

  if (!parse_table(section, table)) {
    fail("register map table not parsed");
    free(table);
    return;
  }
  if (table->cols != 4) {
    fail("register map table has %d columns, expected 4", table->cols);
  }
  check_map_rows(table, 0);

  for (size_t i = 0; i < COUNT_OF(regs); i++) {
    if (!regs[i].seen) {
      fail("header register %s is not in the map", regs[i].name);
    }
  }
  for (size_t i = 0; i < COUNT_OF(fields); i++) {
    if (!fields[i].seen) {
      fail("header field %s.%s is not in the map", fields[i].reg, fields[i].field);
    }
  }
  for (size_t i = 0; i < COUNT_OF(resets); i++) {
    if (!resets[i].seen) {
      fail("header reset of %s is not in the map", resets[i].reg);
    }
  }
  for (unsigned e = 0; e < NSN_MB_ELEMS; e++) {
    if (!elem_seen[e]) {
      fail("element %u is not in the map", e);
    }
  }
  for (unsigned k = 0; k < NSN_REP_WIN_ENTRIES; k++) {
    if (!mem_seen[k]) {
      fail("status of memory %u is not in the map", k);
    }
  }
  free(table);
}

/* ==========================================================================
 * Configuration record
 * ========================================================================== */
static void check_cfg6_reset(int section)
{
  unsigned soft;
  unsigned hold;
  const char *soft_text = NULL;
  const char *hold_text = NULL;

  for (int i = section; i >= 0 && i < line_count && i < section + 60; i++) {
    if (soft_text == NULL) {
      soft_text = strstr(lines[i], "soft_shifts ");
    }
    if (hold_text == NULL) {
      hold_text = strstr(lines[i], "part_rst_cycles ");
    }
  }
  if (soft_text == NULL || hold_text == NULL
      || sscanf(soft_text, "soft_shifts %u", &soft) != 1
      || sscanf(hold_text, "part_rst_cycles %u", &hold) != 1) {
    fail("CFG6 reset values not found after the register map");
    return;
  }
  if (NSN_FIELD_PUT(soft, NSN_CFG_SOFT_SHIFTS) + NSN_FIELD_PUT(hold, NSN_CFG_PART_RST_CYCLES)
      != NSN_CFG6_RESET) {
    fail("CFG6 reset soft_shifts %u part_rst_cycles %u, header 0x%08x", soft, hold,
         NSN_CFG6_RESET);
  }
}

static void check_cfg_record(void)
{
  struct table *table = calloc(1, sizeof *table);
  int           section = find_section("10 Configuration Record");

  if (!parse_table(section, table)) {
    fail("configuration record table not parsed");
    free(table);
    return;
  }

  for (int r = 0; r < table->rows; r++) {
    unsigned first;
    unsigned last;
    unsigned high;
    unsigned low;
    char     name[64];
    int      matched = 0;

    if (sscanf(table->cell[r][0], "%u to %u", &first, &last) != 2) {
      if (sscanf(table->cell[r][0], "%u", &first) != 1) {
        fail("configuration row '%s' has no word", table->cell[r][0]);
        continue;
      }
      last = first;
    }
    if (!parse_range(table->cell[r][1], &high, &low)) {
      fail("configuration row bits '%s' not read", table->cell[r][1]);
      continue;
    }
    snprintf(name, sizeof name, "%s", table->cell[r][2]);
    for (char *p = name; *p != '\0'; p++) {
      *p = (char)toupper((unsigned char)*p);
    }
    for (size_t h = 0; h < COUNT_OF(cfgs); h++) {
      if (strcmp(cfgs[h].field, name) != 0) {
        continue;
      }
      matched = 1;
      cfgs[h].seen = 1;
      if (cfgs[h].word != first || cfgs[h].words != last - first + 1
          || cfgs[h].mask != range_mask(high, low) || cfgs[h].shift != low) {
        fail("CFG field %s: word %u to %u bits %u:%u, header word %u (%u) mask 0x%08x shift %u",
             name, first, last, high, low, cfgs[h].word, cfgs[h].words, cfgs[h].mask,
             cfgs[h].shift);
      }
    }
    if (!matched) {
      fail("configuration field %s has no header macro", name);
    }
  }
  for (size_t h = 0; h < COUNT_OF(cfgs); h++) {
    if (!cfgs[h].seen) {
      fail("header CFG field %s is not in the record table", cfgs[h].field);
    }
  }
  check_cfg6_reset(find_section("12.2 Map"));
  free(table);
}

/* ==========================================================================
 * State and reason codes
 * ========================================================================== */
static void check_codes(const char *title, struct code_ref *codes, size_t count)
{
  struct table *table = calloc(1, sizeof *table);

  if (!parse_table(find_section(title), table)) {
    fail("code table of '%s' not parsed", title);
    free(table);
    return;
  }
  for (int r = 0; r < table->rows; r++) {
    unsigned code = (unsigned)strtoul(table->cell[r][0], NULL, 10);
    int      matched = 0;
    for (size_t h = 0; h < count; h++) {
      if (strcmp(codes[h].name, table->cell[r][1]) == 0) {
        matched = 1;
        codes[h].seen = 1;
        if (codes[h].code != code) {
          fail("%s %s is %u, header %u", title, codes[h].name, code, codes[h].code);
        }
      }
    }
    if (!matched) {
      fail("%s code %s has no header macro", title, table->cell[r][1]);
    }
  }
  for (size_t h = 0; h < count; h++) {
    if (!codes[h].seen) {
      fail("header code %s is not in '%s'", codes[h].name, title);
    }
  }
  free(table);
}

/*
 * Codes added to the verdict table by the in-field registers, given in
 * section 14.6 as "(section 8.3, with 11 CRC, 12 MISSED and 13 SLICE_WDOG
 * added)". The sentence may run over a few lines.
 */
static void check_added_reasons(const char *title)
{
  int         section = find_section(title);
  char        text[MAX_TEXT] = "";
  const char *list;
  const char *end;
  char        copy[MAX_TEXT];
  int         added = 0;

  for (int i = section; i >= 0 && i < line_count; i++) {
    if (i + 1 < line_count && lines[i][0] != '\0' && lines[i + 1][0] == '-'
        && strspn(lines[i + 1], "-") == strlen(lines[i + 1])) {
      break;
    }
    if (strstr(lines[i], "(section 8.3") != NULL) {
      for (int k = i; k < i + 3 && k < line_count; k++) {
        append(text, lines[k]);
      }
      break;
    }
  }
  list = strstr(text, "(section 8.3, with ");
  end = (list != NULL) ? strstr(list, " added)") : NULL;
  if (list == NULL || end == NULL) {
    fail("added reason codes not found in '%s'", title);
    return;
  }
  list += strlen("(section 8.3, with ");
  snprintf(copy, sizeof copy, "%.*s", (int)(end - list), list);

  for (char *token = strtok(copy, " ,"); token != NULL; token = strtok(NULL, " ,")) {
    unsigned code;
    char    *name;
    int      matched = 0;

    if (strcmp(token, "and") == 0) {
      continue;
    }
    name = strtok(NULL, " ,");
    if (sscanf(token, "%u", &code) != 1 || name == NULL || !is_upper_name(name)) {
      fail("added reason list of '%s' not read at '%s'", title, token);
      return;
    }
    for (size_t h = 0; h < COUNT_OF(reasons); h++) {
      if (strcmp(reasons[h].name, name) == 0) {
        matched = 1;
        reasons[h].seen = 1;
        if (reasons[h].code != code) {
          fail("%s reason %s is %u, header %u", title, name, code, reasons[h].code);
        }
      }
    }
    if (!matched) {
      fail("%s reason %s has no header macro", title, name);
    }
    added++;
  }
  if (added == 0) {
    fail("no added reason codes in '%s'", title);
  }
}

/*
 * Codes added by memory BIST (15.12): "reasons are added to section 8.3:
 * 14 MBIST (...) and 15 REP_LOAD (...)." and "with state 8 MBIST and 9
 * LOAD." Text in parentheses is skipped, the list ends at the period.
 */
static void check_added_codes(const char *number, const char *key, struct code_ref *codes,
                              size_t count)
{
  int         section = find_numbered_section(number);
  char        text[8 * MAX_TEXT] = "";
  char        list[MAX_TEXT] = "";
  size_t      used = 0;
  int         depth = 0;
  int         added = 0;
  const char *at;

  for (int i = section; i >= 0 && i < line_count; i++) {
    if (i + 1 < line_count && lines[i][0] != '\0' && lines[i + 1][0] == '-'
        && strspn(lines[i + 1], "-") == strlen(lines[i + 1])) {
      break;
    }
    if (strlen(text) + strlen(lines[i]) + 2 >= sizeof text) {
      fail("section %s longer than the text buffer", number);
      return;
    }
    strcat(text, " ");
    strcat(text, lines[i]);
  }
  at = strstr(text, key);
  if (at == NULL) {
    fail("'%s' not found in section %s", key, number);
    return;
  }
  for (at += strlen(key); *at != '\0' && !(depth == 0 && *at == '.'); at++) {
    if (*at == '(') {
      depth++;
    } else if (*at == ')') {
      depth--;
    } else if (depth == 0 && used + 1 < sizeof list) {
      list[used++] = *at;
      list[used] = '\0';
    }
  }

  for (char *token = strtok(list, " ,"); token != NULL; token = strtok(NULL, " ,")) {
    unsigned code;
    char    *name;
    int      matched = 0;

    if (strcmp(token, "and") == 0) {
      continue;
    }
    name = strtok(NULL, " ,");
    if (sscanf(token, "%u", &code) != 1 || name == NULL || !is_upper_name(name)) {
      fail("code list after '%s' not read at '%s'", key, token);
      return;
    }
    for (size_t h = 0; h < count; h++) {
      if (strcmp(codes[h].name, name) == 0) {
        matched = 1;
        codes[h].seen = 1;
        if (codes[h].code != code) {
          fail("section %s code %s is %u, header %u", number, name, code, codes[h].code);
        }
      }
    }
    if (!matched) {
      fail("section %s code %s has no header macro", number, name);
    }
    added++;
  }
  if (added == 0) {
    fail("no codes after '%s' in section %s", key, number);
  }
}

/* Line after the closing rule of the first table from line 'from' */
static int after_table(int from)
{
  int rule = -1;

  for (int i = (from < 0) ? line_count : from; i < line_count; i++) {
    if (is_rule(lines[i])) {
      rule = i;
      break;
    }
  }
  if (rule < 0) {
    return -1;
  }
  for (int i = rule + 3; i < line_count; i++) {
    if (is_rule(lines[i])) {
      return i + 1;
    }
  }
  return -1;
}

/* Bits, field and meaning table against a list of fields; 'base' is
 * subtracted from every bit number */
static void check_sub_table(const char *what, struct table *table, int row, unsigned base,
                            struct sub_ref *subs, size_t count)
{
  unsigned high;
  unsigned low;
  int      matched = 0;

  if (!parse_range(table->cell[row][0], &high, &low) || low < base) {
    fail("%s bits '%s' not read", what, table->cell[row][0]);
    return;
  }
  for (size_t h = 0; h < count; h++) {
    if (strcmp(subs[h].field, table->cell[row][1]) != 0) {
      continue;
    }
    matched = 1;
    subs[h].seen = 1;
    if (subs[h].mask != range_mask(high - base, low - base) || subs[h].shift != low - base) {
      fail("%s field %s bits %u:%u, header mask 0x%08x shift %u", what, subs[h].field, high,
           low, subs[h].mask, subs[h].shift);
    }
  }
  if (!matched) {
    fail("%s field %s has no header macro", what, table->cell[row][1]);
  }
}

static void check_subs_seen(const char *what, struct sub_ref *subs, size_t count)
{
  for (size_t h = 0; h < count; h++) {
    if (!subs[h].seen) {
      fail("header %s field %s is not in the specification", what, subs[h].field);
    }
  }
}

/* Element fields and memory status codes of section 15.7 */
static void check_elements(void)
{
  int           section = find_numbered_section("15.7");
  struct table *table = calloc(1, sizeof *table);

  if (!parse_table(section, table)) {
    fail("element table not parsed");
  }
  for (int r = 0; r < table->rows; r++) {
    check_sub_table("element", table, r, 0, elem_fields, COUNT_OF(elem_fields));
  }
  check_subs_seen("element", elem_fields, COUNT_OF(elem_fields));
  free(table);

  table = calloc(1, sizeof *table);
  if (!parse_table(after_table(section), table)) {
    fail("memory status table not parsed");
  }
  for (int r = 0; r < table->rows; r++) {
    unsigned code = (unsigned)strtoul(table->cell[r][0], NULL, 10);
    int      matched = 0;
    for (size_t h = 0; h < COUNT_OF(mem_states); h++) {
      if (strcmp(mem_states[h].name, table->cell[r][1]) == 0) {
        matched = 1;
        mem_states[h].seen = 1;
        if (mem_states[h].code != code) {
          fail("memory status %s is %u, header %u", mem_states[h].name, code,
               mem_states[h].code);
        }
      }
    }
    if (!matched) {
      fail("memory status %s has no header macro", table->cell[r][1]);
    }
  }
  for (size_t h = 0; h < COUNT_OF(mem_states); h++) {
    if (!mem_states[h].seen) {
      fail("header memory status %s is not in the status table", mem_states[h].name);
    }
  }
  free(table);
}

/* Repair record of section 15.4, low and high word, and its entries */
static void check_record(void)
{
  struct table *table = calloc(1, sizeof *table);
  int           rows = 0;
  int           cols = 0;

  if (!parse_table(find_numbered_section("15.4"), table)) {
    fail("repair record table not parsed");
  }
  for (int r = 0; r < table->rows; r++) {
    unsigned    high;
    unsigned    low;
    unsigned    valid;
    unsigned    top;
    unsigned    bottom;
    const char *meaning = table->cell[r][2];
    int         is_row = strncmp(table->cell[r][1], "ROW", 3) == 0;
    int         is_col = strncmp(table->cell[r][1], "COL", 3) == 0;

    if (!parse_range(table->cell[r][0], &high, &low)) {
      fail("repair record bits '%s' not read", table->cell[r][0]);
      continue;
    }
    if (low >= 32) {
      check_sub_table("repair record high word", table, r, 32, rec_hi_fields,
                      COUNT_OF(rec_hi_fields));
    } else {
      check_sub_table("repair record low word", table, r, 0, rec_lo_fields,
                      COUNT_OF(rec_lo_fields));
    }
    if ((!is_row && !is_col) || strncmp(meaning, "as ", 3) == 0) {
      continue;
    }
    if (sscanf(meaning, "%u VALID, %u:%u", &valid, &top, &bottom) != 3 || valid < low
        || bottom < low) {
      fail("repair entry %s not read from '%s'", table->cell[r][1], meaning);
      continue;
    }
    if (is_row) {
      rows++;
      if (NSN_REP_ROW_VALID_SHIFT != valid - low
          || NSN_REP_ROW_ADDR_MASK != range_mask(top - low, bottom - low)
          || NSN_REP_ROW_ADDR_SHIFT != bottom - low) {
        fail("row entry %s differs from the header", table->cell[r][1]);
      }
    } else {
      cols++;
      if (NSN_REP_COL_VALID_SHIFT != valid - low
          || NSN_REP_COL_IO_MASK != range_mask(top - low, bottom - low)
          || NSN_REP_COL_IO_SHIFT != bottom - low) {
        fail("column entry %s differs from the header", table->cell[r][1]);
      }
    }
  }
  if (rows == 0 || cols == 0) {
    fail("repair record row or column entry layout not found");
  }
  if (NSN_REP_ROW_VALID_MASK != (1u << NSN_REP_ROW_VALID_SHIFT)
      || NSN_REP_COL_VALID_MASK != (1u << NSN_REP_COL_VALID_SHIFT)) {
    fail("repair entry VALID masks differ from their shifts");
  }
  check_subs_seen("repair record low word", rec_lo_fields, COUNT_OF(rec_lo_fields));
  check_subs_seen("repair record high word", rec_hi_fields, COUNT_OF(rec_hi_fields));
  free(table);
}

/* ==========================================================================
 * SystemVerilog view of the header
 * ========================================================================== */
static int emit_sv(const char *path)
{
  FILE *file = fopen(path, "w");

  if (file == NULL) {
    fprintf(stderr, "FAIL: cannot write %s\n", path);
    return 1;
  }
  fprintf(file, "// Generated by test_regs_header from nsn_regs.h, do not edit\n");
  for (size_t i = 0; i < COUNT_OF(regs); i++) {
    fprintf(file, "localparam logic [11:0] NSN_%s_OFFSET = 12'h%03x;\n", regs[i].name,
            regs[i].offset);
  }
  for (size_t i = 0; i < COUNT_OF(fields); i++) {
    fprintf(file, "localparam logic [31:0] NSN_%s_%s_MASK = 32'h%08x;\n", fields[i].reg,
            fields[i].field, fields[i].mask);
    fprintf(file, "localparam int unsigned NSN_%s_%s_SHIFT = %u;\n", fields[i].reg,
            fields[i].field, fields[i].shift);
  }
  for (size_t i = 0; i < COUNT_OF(cfgs); i++) {
    fprintf(file, "localparam int unsigned NSN_CFG_%s_WORD = %u;\n", cfgs[i].field,
            cfgs[i].word);
    fprintf(file, "localparam int unsigned NSN_CFG_%s_WORDS = %u;\n", cfgs[i].field,
            cfgs[i].words);
    fprintf(file, "localparam logic [31:0] NSN_CFG_%s_MASK = 32'h%08x;\n", cfgs[i].field,
            cfgs[i].mask);
    fprintf(file, "localparam int unsigned NSN_CFG_%s_SHIFT = %u;\n", cfgs[i].field,
            cfgs[i].shift);
  }
  fprintf(file, "localparam logic [11:0] NSN_CFG_BASE_OFFSET = 12'h%03x;\n",
          NSN_CFG_BASE_OFFSET);
  fprintf(file, "localparam int unsigned NSN_CFG_FIRST = %u;\n", NSN_CFG_FIRST);
  fprintf(file, "localparam int unsigned NSN_CFG_LAST = %u;\n", NSN_CFG_LAST);
  fprintf(file, "localparam logic [31:0] NSN_CFG6_RESET = 32'h%08x;\n", NSN_CFG6_RESET);
  fprintf(file, "localparam logic [31:0] NSN_START_WDOG_RESET = 32'd%lu;\n",
          (unsigned long)NSN_START_WDOG_RESET);
  fprintf(file, "localparam logic [31:0] NSN_RUN_WDOG_RESET = 32'd%lu;\n",
          (unsigned long)NSN_RUN_WDOG_RESET);
  for (size_t i = 0; i < COUNT_OF(resets); i++) {
    fprintf(file, "localparam logic [31:0] NSN_%s_RESET = 32'h%08lx;\n", resets[i].reg,
            resets[i].value);
  }
  for (size_t i = 0; i < COUNT_OF(reasons); i++) {
    fprintf(file, "localparam int unsigned NSN_REASON_%s = %u;\n", reasons[i].name,
            reasons[i].code);
  }
  for (size_t i = 0; i < COUNT_OF(states); i++) {
    fprintf(file, "localparam int unsigned NSN_STATE_%s = %u;\n", states[i].name, states[i].code);
  }
  for (size_t i = 0; i < COUNT_OF(mem_states); i++) {
    fprintf(file, "localparam int unsigned NSN_MEM_%s = %u;\n", mem_states[i].name,
            mem_states[i].code);
  }
  for (size_t i = 0; i < COUNT_OF(contents); i++) {
    fprintf(file, "localparam logic [31:0] NSN_MB_CONTENT_%s = 32'd%u;\n", contents[i].name,
            contents[i].code);
  }
  for (size_t i = 0; i < COUNT_OF(rep_srcs); i++) {
    fprintf(file, "localparam logic [31:0] NSN_MB_REP_SRC_%s = 32'd%u;\n", rep_srcs[i].name,
            rep_srcs[i].code);
  }
  for (size_t i = 0; i < COUNT_OF(elem_fields); i++) {
    fprintf(file, "localparam logic [31:0] NSN_MB_ELEM_%s_MASK = 32'h%08x;\n",
            elem_fields[i].field, elem_fields[i].mask);
    fprintf(file, "localparam int unsigned NSN_MB_ELEM_%s_SHIFT = %u;\n", elem_fields[i].field,
            elem_fields[i].shift);
  }
  fprintf(file, "localparam logic [31:0] NSN_MB_STATUS_W1C_MASK = 32'h%08x;\n",
          NSN_MB_STATUS_W1C_MASK);
  fprintf(file, "localparam int unsigned NSN_MB_MEM_STATUS_PER_REG = %u;\n",
          NSN_MB_MEM_STATUS_PER_REG);
  fprintf(file, "localparam int unsigned NSN_MB_MEM_STATUS_STRIDE = %u;\n",
          NSN_MB_MEM_STATUS_SHIFT(1) - NSN_MB_MEM_STATUS_SHIFT(0));
  fprintf(file, "localparam logic [31:0] NSN_MB_MEM_STATUS_FIELD = 32'h%08x;\n",
          NSN_MB_MEM_STATUS_MASK(0));
  fprintf(file, "localparam int unsigned NSN_REP_WIN_ENTRIES = %u;\n", NSN_REP_WIN_ENTRIES);
  fprintf(file, "localparam logic [11:0] NSN_REP_WIN_STRIDE = 12'h%03x;\n",
          NSN_REP_WIN_LO_OFFSET(1) - NSN_REP_WIN_LO_OFFSET(0));
  fprintf(file, "localparam logic [11:0] NSN_REP_WIN_HI_DELTA = 12'h%03x;\n",
          NSN_REP_WIN_HI_OFFSET(0) - NSN_REP_WIN_LO_OFFSET(0));
  fprintf(file, "localparam logic [31:0] NSN_MARKER_VALUE = 32'h%08x;\n", NSN_MARKER_VALUE);
  fprintf(file, "localparam int unsigned NSN_CKPT_BUF_ENTRIES = %u;\n", NSN_CKPT_BUF_ENTRIES);
  fprintf(file, "localparam logic [11:0] NSN_CKPT_BUF_HI_DELTA = 12'h%03x;\n",
          NSN_CKPT_BUF_HI_OFFSET(0) - NSN_CKPT_BUF_LO_OFFSET(0));
  fprintf(file, "localparam logic [11:0] NSN_CKPT_BUF_STRIDE = 12'h%03x;\n",
          NSN_CKPT_BUF_LO_OFFSET(1) - NSN_CKPT_BUF_LO_OFFSET(0));
  fclose(file);
  return 0;
}

/* ==========================================================================
 * Main
 * ========================================================================== */
int main(int argc, char **argv)
{
  const char *emit_path = NULL;

  if (argc != 2 && !(argc == 4 && strcmp(argv[2], "--emit-sv") == 0)) {
    fprintf(stderr, "usage: %s SPEC.rst [--emit-sv FILE]\n", argv[0]);
    return 2;
  }
  if (argc == 4) {
    emit_path = argv[3];
  }

  read_spec(argv[1]);
  check_register_map();
  check_cfg_record();
  check_added_codes("15.12", "with state ", states, COUNT_OF(states));
  check_codes("8.2 Sequence", states, COUNT_OF(states));
  check_added_reasons("14.6 Registers");
  check_added_codes("15.12", "added to section 8.3: ", reasons, COUNT_OF(reasons));
  check_codes("8.3 Verdict", reasons, COUNT_OF(reasons));
  check_elements();
  check_record();

  if (failures != 0) {
    printf("FAIL test_regs_header: %d mismatches\n", failures);
    return 1;
  }
  if (emit_path != NULL && emit_sv(emit_path) != 0) {
    return 1;
  }
  printf("PASS test_regs_header\n");
  return 0;
}
