/* Register header access for the register test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/jd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Access types, as the register test knows them */
enum { ACC_RW = 0, ACC_RO = 1, ACC_W1C = 2, ACC_W1S = 3, ACC_CLR = 4, ACC_W = 5, ACC_LIVE = 6 };

typedef struct {
  const char *name;
  unsigned offset;
  unsigned mask;
  unsigned reset;
  int access;
} reg_entry_t;

#define RW(n) {#n, JD_##n##_OFFSET, JD_##n##_MASK, JD_##n##_RESET, ACC_RW}
#define RO(n, r) {#n, JD_##n##_OFFSET, 0xFFFFFFFFu, r, ACC_RO}
#define LIVE(n) {#n, JD_##n##_OFFSET, 0xFFFFFFFFu, 0u, ACC_LIVE}
#define CNT(n) {#n, JD_##n##_OFFSET, 0xFFFFFFFFu, 0u, ACC_CLR}

static const reg_entry_t regs[] = {
    RO(ID, JD_ID_VALUE),
    RO(VERSION, JD_VERSION_VALUE),
    {"CTRL", JD_CTRL_OFFSET, JD_CTRL_ENABLE, 0u, ACC_RW},
    {"CMD", JD_CMD_OFFSET, 0x1Fu, 0u, ACC_W1S},
    RO(STATUS, JD_STATUS_IDLE),
    {"IRQ_STATUS", JD_IRQ_STATUS_OFFSET, JD_IRQ_ALL, 0u, ACC_W1C},
    {"IRQ_ENABLE", JD_IRQ_ENABLE_OFFSET, JD_IRQ_ALL, 0u, ACC_RW},
    RO(APPLY_STATUS, 0u),
    RO(PULSE_INDEX_LO, 0u),
    RO(PULSE_INDEX_HI, 0u),
    RO(WRITE_REFUSAL, 0u),
    RW(PERIOD_NS),
    RW(PERIOD_FRAC),
    RW(ROUND_TRIP_NS),
    RW(WIN_OFFSET),
    RW(WIN_LENGTH),
    RW(STATE_BASE_LO),
    RW(STATE_BASE_HI),
    RW(NCO_INC),
    RW(DC_CFG),
    RW(FADE_THRESH),
    RW(GAUGE),
    RW(FILTER),
    RW(TRACE_START),
    RW(TRACE_COUNT),
    RW(TRACE_STRIDE),
    RW(GATE_BINS),
    RW(T0_SEC_LO),
    RW(T0_SEC_HI),
    RW(T0_NS),
    RW(ADDEND_NS),
    RW(ADDEND_FRAC),
    LIVE(TIME_SEC_LO),
    LIVE(TIME_SEC_HI),
    LIVE(TIME_NS),
    LIVE(TIME_FRAC),
    RW(STEP_SEC_LO),
    RW(STEP_SEC_HI),
    RW(STEP_NS),
    RW(STEP_FRAC),
    RW(REF_INTERVAL),
    RW(PPS_WIDTH),
    RW(SER_LATENCY),
    RW(DES_LATENCY),
    RW(SERVO_CTRL),
    RW(DAC_WORD),
    RW(DAC_DIV),
    RW(GLITCH_MIN),
    RW(ACCEPT_WIN),
    RW(SERVO_KP),
    RW(SERVO_KI),
    RW(LOCK_THRESH),
    RW(LOCK_COUNT),
    RW(LOSS_COUNT),
    RO(REF_TS_SEC_LO, 0u),
    RO(REF_TS_SEC_HI, 0u),
    RO(REF_TS_NS, 0u),
    RO(REF_TS_FRAC, 0u),
    RO(PHASE_ERR, 0u),
    RO(DAC_AVG, 0u),
    RW(SERVO_SHIFT),
    RW(SERVO_FREQ),
    RW(TRIM_X_OFFSET),
    RW(TRIM_X_GAIN),
    RW(TRIM_Y_OFFSET),
    RW(TRIM_Y_GAIN),
    RW(TP_CTRL),
    RO(TP_ERR_X, 0u),
    RO(TP_ERR_Y, 0u),
    RW(COEF_ADDR),
    {"COEF_DATA", JD_COEF_DATA_OFFSET, JD_COEF_DATA_MASK, 0u, ACC_W},
    CNT(CNT_LATE),
    CNT(CNT_SKIPPED),
    CNT(CNT_STALE),
    CNT(CNT_RERR_BIN),
    CNT(CNT_RERR),
    CNT(CNT_DROPPED),
    CNT(CNT_BERR),
    CNT(CNT_FADE),
    CNT(CNT_OVERRANGE),
    CNT(CNT_HOST_LOST),
    CNT(CNT_TRACE_SKIPPED),
    CNT(CNT_LAUNCH_SKIPPED),
    CNT(CNT_LAUNCHED),
    CNT(CNT_REF_LOSS),
    CNT(CNT_GLITCH),
    CNT(CNT_DOUBLED),
    CNT(CNT_MISSING),
    CNT(CNT_OUTSIDE),
    CNT(CNT_LOCK_GAINED),
    CNT(CNT_LOCK_LOST),
    CNT(CNT_REF_RETURN),
    CNT(CNT_WIN_OVERLAP),
    CNT(CNT_COMP_SAT),
    RW(CHIRP_F0),
    RW(CHIRP_RATE),
    RW(CHIRP_BINS),
    RW(DAC_AMP),
    RW(COMP_BINS),
    RW(COMP_SET),
    RW(COMP_SHIFT),
    RW(LAUNCH_MODE),
    RW(DAC_LATENCY),
    RW(H_ADDR),
    RW(H_DATA_I),
    {"H_DATA_Q", JD_H_DATA_Q_OFFSET, JD_H_DATA_Q_MASK, 0u, ACC_W},
};

#define NAMED(n) {#n, n}

typedef struct {
  const char *name;
  unsigned value;
} const_entry_t;

/* Field and limit constants used by the test */
static const const_entry_t consts[] = {
    NAMED(JD_CTRL_ENABLE), NAMED(JD_CMD_APPLY), NAMED(JD_CMD_ARM), NAMED(JD_CMD_DISARM),
    NAMED(JD_CMD_STEP), NAMED(JD_CMD_TP_CLEAR), NAMED(JD_STATUS_IDLE), NAMED(JD_STATUS_ENABLE),
    NAMED(JD_STATUS_ARMED), NAMED(JD_STATUS_APPLY_PENDING), NAMED(JD_STATUS_ACTIVE_MF_SET),
    NAMED(JD_STATUS_STEP_BUSY), NAMED(JD_APPLY_STATUS_APPLY_OK),
    NAMED(JD_APPLY_STATUS_APPLY_REJECTED), NAMED(JD_APPLY_STATUS_APPLY_REASON_SHIFT),
    NAMED(JD_APPLY_STATUS_ARM_OK), NAMED(JD_APPLY_STATUS_ARM_REFUSED),
    NAMED(JD_APPLY_STATUS_ARM_REASON_SHIFT), NAMED(JD_REASON_PERIOD), NAMED(JD_REASON_WINDOW),
    NAMED(JD_REASON_TRACE), NAMED(JD_REASON_RANGE), NAMED(JD_IRQ_APPLIED),
    NAMED(JD_IRQ_REJECTED), NAMED(JD_IRQ_ARM_REFUSED), NAMED(JD_IRQ_STEP_DISARM),
    NAMED(JD_IRQ_LATE), NAMED(JD_IRQ_SKIPPED), NAMED(JD_IRQ_STALE), NAMED(JD_IRQ_DROPPED),
    NAMED(JD_IRQ_RERR), NAMED(JD_IRQ_BERR), NAMED(JD_IRQ_HOST_LOST),
    NAMED(JD_IRQ_TRACE_SKIPPED), NAMED(JD_IRQ_LAUNCH_SKIPPED), NAMED(JD_IRQ_FADE),
    NAMED(JD_IRQ_OVERRANGE), NAMED(JD_IRQ_REF_LOSS), NAMED(JD_IRQ_GLITCH),
    NAMED(JD_IRQ_DOUBLED), NAMED(JD_IRQ_MISSING), NAMED(JD_IRQ_OUTSIDE),
    NAMED(JD_IRQ_LOCK_GAINED), NAMED(JD_IRQ_LOCK_LOST), NAMED(JD_IRQ_TP_ERR),
    NAMED(JD_IRQ_IDLE), NAMED(JD_IRQ_TS_NEW), NAMED(JD_IRQ_REF_RETURN),
    NAMED(JD_IRQ_WIN_OVERLAP), NAMED(JD_IRQ_COMP_SAT), NAMED(JD_IRQ_ALL), NAMED(JD_DC_CFG_MF_SET),
    NAMED(JD_FILTER_HP_K_SHIFT), NAMED(JD_FILTER_OUT_MODE_SHIFT), NAMED(JD_FILTER_AVG_LOG2_SHIFT),
    NAMED(JD_FILTER_OUT_SHIFT_SHIFT), NAMED(JD_COEF_ADDR_SET), NAMED(JD_COEF_ADDR_PHASE_SHIFT),
    NAMED(JD_SERVO_CTRL_DAC_MANUAL), NAMED(JD_SERVO_CTRL_LOOP_EN),
    NAMED(JD_WRITE_REFUSAL_ARMED), NAMED(JD_WRITE_REFUSAL_LOOP_EN), NAMED(JD_WRITE_REFUSAL_STEP_BUSY),
    NAMED(JD_WRITE_REFUSAL_ADDR_SHIFT), NAMED(JD_MIN_PERIOD_NS), NAMED(JD_MAX_WIN_LENGTH),
    NAMED(JD_WIN_LENGTH_STEP), NAMED(JD_MAX_GAUGE), NAMED(JD_MIN_HP_K), NAMED(JD_MAX_HP_K),
    NAMED(JD_MAX_AVG_LOG2), NAMED(JD_MIN_GATE_BINS), NAMED(JD_MAX_GATE_BINS),
    NAMED(JD_CNT_FIRST_OFFSET), NAMED(JD_CNT_COUNT), NAMED(JD_CNT_MAX), NAMED(JD_IDLE_HOLD_CYCLES),
    NAMED(JD_TRACE_MAGIC), NAMED(JD_TRACE_VERSION), NAMED(JD_TRACE_INVALID_SAMPLE),
    NAMED(JD_VERSION_VALUE), NAMED(JD_STATUS_LAUNCH_MODE), NAMED(JD_STATUS_ACTIVE_COMP_SET),
    NAMED(JD_STATUS_COMP_BUSY_SHIFT), NAMED(JD_STATUS_COMP_BUSY_MASK), NAMED(JD_LAUNCH_MODE_CHIRP),
    NAMED(JD_H_ADDR_SET), NAMED(JD_H_ADDR_INDEX_MASK), NAMED(JD_MIN_CHIRP_BINS),
    NAMED(JD_MAX_CHIRP_BINS), NAMED(JD_MIN_COMP_BINS), NAMED(JD_MAX_COMP_BINS),
    NAMED(JD_MIN_COMP_SHIFT), NAMED(JD_MAX_SWEEP_OFFSET), NAMED(JD_COMP_HOP_BINS),
    NAMED(JD_CHIRP_SHADOW_FIRST_OFFSET), NAMED(JD_CHIRP_SHADOW_LAST_OFFSET),
};

static int lookup_errors;

int jd_reg_count(void) { return (int)(sizeof(regs) / sizeof(regs[0])); }

const char *jd_reg_name(int index) { return regs[index].name; }

void jd_reg_info(int index, unsigned *offset, unsigned *mask, unsigned *reset, int *access) {
  *offset = regs[index].offset;
  *mask = regs[index].mask;
  *reset = regs[index].reset;
  *access = regs[index].access;
}

/* Find a register offset by name */
unsigned jd_reg(const char *name) {
  for (int i = 0; i < jd_reg_count(); i++) {
    if (strcmp(regs[i].name, name) == 0) return regs[i].offset;
  }
  fprintf(stderr, "jd_regs_dpi: no register %s\n", name);
  lookup_errors++;
  return 0xFFFu;
}

/* Find a field or limit constant by name */
unsigned jd_const(const char *name) {
  for (size_t i = 0; i < sizeof(consts) / sizeof(consts[0]); i++) {
    if (strcmp(consts[i].name, name) == 0) return consts[i].value;
  }
  fprintf(stderr, "jd_regs_dpi: no constant %s\n", name);
  lookup_errors++;
  return 0u;
}

int jd_lookup_errors(void) { return lookup_errors; }

/* Access type of a row of the register tables, or -1 when the word is no type */
static int doc_access(const char *word) {
  static const char *const names[] = {"RW", "RO", "W1C", "W1S", "CLR", "W"};
  for (int i = 0; i < 6; i++) {
    if (strcmp(word, names[i]) == 0) return i;
  }
  return -1;
}

static int doc_error(int line, const char *message, const char *name) {
  fprintf(stderr, "jd_regs_dpi: register document line %d: %s %s\n", line, message, name);
  return 1;
}

/* Compare the register and interrupt tables of the register document with the header. Returns the
   number of mismatches, or -1 when the document cannot be read. */
int jd_doc_check(const char *path) {
  FILE *doc = fopen(path, "r");
  char text[512];
  int count = jd_reg_count();
  int seen[sizeof(regs) / sizeof(regs[0])] = {0};
  unsigned irq_bits = 0;
  int irq_rows = 0;
  int rows = 0;
  int mismatches = 0;
  int line = 0;
  if (doc == NULL) {
    fprintf(stderr, "jd_regs_dpi: cannot open %s\n", path);
    return -1;
  }
  while (fgets(text, sizeof(text), doc) != NULL) {
    unsigned offset, bit;
    char name[64], word[64], reset[64];
    int fields;
    line++;

    /* Register rows: address, name, then type and reset, or the count text of a counter */
    if (sscanf(text, "0x%x %63s %63s %63s", &offset, name, word, reset) >= 3) {
      int access = doc_access(word);
      int found = -1;
      rows++;
      if (access < 0) access = ACC_CLR;
      for (int i = 0; i < count; i++) {
        if (strcmp(regs[i].name, name) == 0) found = i;
      }
      if (found < 0) {
        mismatches += doc_error(line, "register missing from the header:", name);
        continue;
      }
      seen[found]++;
      if (regs[found].offset != offset) mismatches += doc_error(line, "offset differs for", name);
      if (access == ACC_RO && regs[found].access == ACC_LIVE) access = ACC_LIVE;
      if (regs[found].access != access) mismatches += doc_error(line, "access type differs for", name);
      if (access != ACC_CLR && access != ACC_W && strcmp(reset, "see") != 0 &&
          strcmp(reset, "n/a") != 0) {
        char *end;
        unsigned long value = strtoul(reset, &end, 0);
        if (*end != '\0') {
          mismatches += doc_error(line, "reset value not parsed for", name);
        } else if (access != ACC_LIVE && value != regs[found].reset) {
          mismatches += doc_error(line, "reset value differs for", name);
        }
      }
      continue;
    }

    /* Interrupt rows: bit, name and the setting event */
    fields = sscanf(text, "%u %63s %63s", &bit, name, word);
    if (fields == 3 && bit < 32 && text[0] >= '0' && text[0] <= '9') {
      char constant[80];
      int found = 0;
      snprintf(constant, sizeof(constant), "JD_IRQ_%s", name);
      for (size_t i = 0; i < sizeof(consts) / sizeof(consts[0]); i++) {
        if (strcmp(consts[i].name, constant) == 0) {
          found = 1;
          if (consts[i].value != (1u << bit)) mismatches += doc_error(line, "bit differs for", constant);
        }
      }
      if (!found) mismatches += doc_error(line, "interrupt missing from the header:", constant);
      irq_bits |= 1u << bit;
      irq_rows++;
    }
  }
  fclose(doc);
  for (int i = 0; i < count; i++) {
    if (seen[i] != 1) {
      fprintf(stderr, "jd_regs_dpi: %s appears %d times in the register document\n", regs[i].name,
              seen[i]);
      mismatches++;
    }
  }
  if (irq_bits != JD_IRQ_ALL) {
    fprintf(stderr, "jd_regs_dpi: interrupt bits 0x%08x in the document, JD_IRQ_ALL 0x%08x\n",
            irq_bits, JD_IRQ_ALL);
    mismatches++;
  }
  printf("jd_regs_dpi: %d register rows and %d interrupt rows compared with the header\n", rows,
         irq_rows);
  if (rows == 0 || irq_rows == 0) return -1;
  return mismatches;
}

#ifdef __cplusplus
}
#endif
