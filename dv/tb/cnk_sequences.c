/* Register-level test sequences shared by the benches */
#include <ctype.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cnk_csr_bench.h"
#include "cnk_driver.h"
#include "cnk_regs.h"
#include "cnk_tb_hal.h"

int cnk_check(const char *what, uint32_t expected, uint32_t got) {
  if (expected != got) {
    printf("  FAIL %s: expected 0x%08x, got 0x%08x\n", what, expected, got);
    return 1;
  }
  printf("  ok   %s = 0x%08x\n", what, got);
  return 0;
}

int cnk_check_read(uint32_t offset, const char *name, uint32_t expected) {
  char what[96];
  uint32_t value = cnk_hal_read32(offset);
  int errors = 0;

  snprintf(what, sizeof what, "%s (0x%03x)", name, offset);
  errors += cnk_check(what, expected, value);
  if (cnk_hal_last_error()) {
    printf("  FAIL %s: PSLVERR on a read\n", what);
    errors++;
  }
  return errors;
}

/* Register map */
enum { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_WO };

typedef struct {
  uint32_t offset;
  const char *name;
  int access;
  uint32_t mask;
} reg_info_t;

static const reg_info_t reg_table[] = {
    {CNK_REG_ID, "ID", ACCESS_RO, 0u},
    {CNK_REG_VERSION, "VERSION", ACCESS_RO, 0u},
    {CNK_REG_FEATURES, "FEATURES", ACCESS_RO, 0u},
    {CNK_REG_CTRL, "CTRL", ACCESS_RW, 0x00000001u},
    {CNK_REG_STATUS, "STATUS", ACCESS_RO, 0u},
    {CNK_REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C, 0x0000001Fu},
    {CNK_REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0x0000001Fu},
    {CNK_REG_ABORT, "ABORT", ACCESS_WO, 0u},
    {CNK_REG_ERR_CAUSE, "ERR_CAUSE", ACCESS_RO, 0u},
    {CNK_REG_ERR_ADDR, "ERR_ADDR", ACCESS_RO, 0u},
    {CNK_REG_ERR_CLEAR, "ERR_CLEAR", ACCESS_WO, 0u},
    {CNK_REG_D_TAG, "D_TAG", ACCESS_RW, 0x000000FFu},
    {CNK_REG_D_SIZE, "D_SIZE", ACCESS_RW, 0x07FF07FFu},
    {CNK_REG_D_DISP, "D_DISP", ACCESS_RW, 0x003300FFu},
    {CNK_REG_D_MODE, "D_MODE", ACCESS_RW, 0x000F3F7Fu},
    {CNK_REG_D_COST, "D_COST", ACCESS_RW, 0x00000FFFu},
    {CNK_REG_D_P1, "D_P1", ACCESS_RW, 0x000000FFu},
    {CNK_REG_D_P2_0, "D_P2_0", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_P2_1, "D_P2_1", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_P2_2, "D_P2_2", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_P2_3, "D_P2_3", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_LEFT_BASE, "D_LEFT_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_LEFT_STRIDE, "D_LEFT_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_RIGHT_BASE, "D_RIGHT_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_RIGHT_STRIDE, "D_RIGHT_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_LMESH_BASE, "D_LMESH_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_LMESH_STRIDE, "D_LMESH_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_RMESH_BASE, "D_RMESH_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_RMESH_STRIDE, "D_RMESH_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_MAP_BASE, "D_MAP_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_MAP_STRIDE, "D_MAP_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_HIST_BASE, "D_HIST_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_WATCHDOG, "D_WATCHDOG", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_SCRATCH_BASE, "D_SCRATCH_BASE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_SCRATCH_STRIDE, "D_SCRATCH_STRIDE", ACCESS_RW, 0xFFFFFFFFu},
    {CNK_REG_D_PUSH, "D_PUSH", ACCESS_WO, 0u},
    {CNK_REG_S_WORD, "S_WORD", ACCESS_RO, 0u},
    {CNK_REG_S_ERR_ADDR, "S_ERR_ADDR", ACCESS_RO, 0u},
    {CNK_REG_S_CRC_LEFT, "S_CRC_LEFT", ACCESS_RO, 0u},
    {CNK_REG_S_CRC_RIGHT, "S_CRC_RIGHT", ACCESS_RO, 0u},
    {CNK_REG_S_CRC_MAP, "S_CRC_MAP", ACCESS_RO, 0u},
    {CNK_REG_S_CYCLES, "S_CYCLES", ACCESS_RO, 0u},
    {CNK_REG_S_POP, "S_POP", ACCESS_WO, 0u},
    {CNK_REG_ECC_CLEAR, "ECC_CLEAR", ACCESS_WO, 0u},
};

#define REG_COUNT (sizeof reg_table / sizeof reg_table[0])

static const uint32_t unmapped[] = {0x02Cu, 0x03Cu, 0x0A4u, 0x0A8u, 0x0FCu, 0x11Cu,
                                    0x1FCu, 0x250u, 0x27Cu, 0x284u, 0xFFCu};

static uint32_t reset_value(const reg_info_t *reg) {
  switch (reg->offset) {
    case CNK_REG_ID:
      return CNK_ID_VALUE;
    case CNK_REG_VERSION:
      return CNK_VERSION_VALUE;
    case CNK_REG_FEATURES:
      return CNK_FEATURES_VALUE;
    case CNK_REG_STATUS:
      return CNK_STATUS_RESET_VALUE;
    default:
      return 0u;
  }
}

static int write_expect(uint32_t offset, uint32_t value, int slverr_expected) {
  char what[64];
  cnk_hal_write32(offset, value);
  snprintf(what, sizeof what, "PSLVERR of write 0x%08x to 0x%03x", value, offset);
  return cnk_check(what, (uint32_t)slverr_expected, (uint32_t)cnk_hal_last_error());
}

static int strobe_expect(uint32_t offset, const char *name, uint32_t start, uint32_t value,
                         uint32_t strobe, uint32_t expected) {
  char what[96];
  cnk_hal_write32(offset, start);
  cnk_tb_write_strobed(offset, value, strobe);
  snprintf(what, sizeof what, "%s after 0x%08x with strobes 0x%x", name, value, strobe);
  return cnk_check(what, expected, cnk_hal_read32(offset));
}

/* Reset values, access types and byte strobes */
static int seq_regmap(const char *arg) {
  int errors = 0;
  size_t index;

  (void)arg;
  printf("regmap: reset values\n");
  for (index = 0; index < REG_COUNT; index++) {
    const reg_info_t *reg = &reg_table[index];
    errors += cnk_check_read(reg->offset, reg->name, reset_value(reg));
  }
  for (index = 0; index < CNK_ECC_SOURCES; index++) {
    errors += cnk_check_read(CNK_REG_ECC_CORR(index), "ECC_CORR", 0u);
    errors += cnk_check_read(CNK_REG_ECC_UNCORR(index), "ECC_UNCORR", 0u);
  }
  for (index = 0; index < sizeof unmapped / sizeof unmapped[0]; index++) {
    errors += cnk_check_read(unmapped[index], "unmapped", 0u);
  }

  printf("regmap: read-write fields\n");
  for (index = 0; index < REG_COUNT; index++) {
    const reg_info_t *reg = &reg_table[index];
    char what[64];
    if (reg->access != ACCESS_RW) {
      continue;
    }
    errors += write_expect(reg->offset, 0xFFFFFFFFu, 0);
    snprintf(what, sizeof what, "%s all ones", reg->name);
    errors += cnk_check(what, reg->mask, cnk_hal_read32(reg->offset));
    errors += write_expect(reg->offset, 0xA5C3965Au, 0);
    snprintf(what, sizeof what, "%s pattern", reg->name);
    errors += cnk_check(what, 0xA5C3965Au & reg->mask, cnk_hal_read32(reg->offset));
    errors += write_expect(reg->offset, 0u, 0);
    snprintf(what, sizeof what, "%s zero", reg->name);
    errors += cnk_check(what, 0u, cnk_hal_read32(reg->offset));
  }

  printf("regmap: read-only registers ignore writes\n");
  for (index = 0; index < REG_COUNT; index++) {
    const reg_info_t *reg = &reg_table[index];
    uint32_t before;
    char what[64];
    if (reg->access != ACCESS_RO) {
      continue;
    }
    before = cnk_hal_read32(reg->offset);
    errors += write_expect(reg->offset, ~before, 0);
    snprintf(what, sizeof what, "%s after write", reg->name);
    errors += cnk_check(what, before, cnk_hal_read32(reg->offset));
  }
  errors += write_expect(CNK_REG_ECC_CORR(2), 0xFFFFu, 0);
  errors += cnk_check_read(CNK_REG_ECC_CORR(2), "ECC_CORR_2 after write", 0u);
  errors += write_expect(0x0FCu, 0xFFFFFFFFu, 0);
  errors += cnk_check_read(0x0FCu, "unmapped after write", 0u);

  printf("regmap: write-only registers read as zero and reads have no effect\n");
  errors += cnk_check_read(CNK_REG_D_PUSH, "D_PUSH read", 0u);
  errors += cnk_check_read(CNK_REG_S_POP, "S_POP read", 0u);
  errors += cnk_check("DESC_COUNT after D_PUSH read", 0u, (uint32_t)cnk_desc_count());

  printf("regmap: write-one-to-clear\n");
  errors += write_expect(CNK_REG_IRQ_STATUS, 0x1Fu, 0);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after writing ones", 0u);
  errors += write_expect(CNK_REG_S_POP, 1u, 1);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after refused pop",
                           CNK_IRQ_OVERFLOW_MASK);
  cnk_tb_write_strobed(CNK_REG_IRQ_STATUS, CNK_IRQ_OVERFLOW_MASK, 0x0u);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after clear without strobe",
                           CNK_IRQ_OVERFLOW_MASK);
  errors += write_expect(CNK_REG_IRQ_STATUS, CNK_IRQ_DONE_MASK, 0);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after clearing another bit",
                           CNK_IRQ_OVERFLOW_MASK);
  errors += write_expect(CNK_REG_IRQ_STATUS, CNK_IRQ_OVERFLOW_MASK, 0);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after clear", 0u);

  printf("regmap: byte strobes\n");
  errors += strobe_expect(CNK_REG_D_LEFT_BASE, "D_LEFT_BASE", 0u, 0xAABBCCDDu, 0x5u, 0x00BB00DDu);
  errors += strobe_expect(CNK_REG_D_LEFT_BASE, "D_LEFT_BASE", 0x11223344u, 0xAABBCCDDu, 0xAu,
                          0xAA22CC44u);
  errors += strobe_expect(CNK_REG_D_LEFT_BASE, "D_LEFT_BASE", 0x11223344u, 0xAABBCCDDu, 0x0u,
                          0x11223344u);
  errors += strobe_expect(CNK_REG_D_SIZE, "D_SIZE", 0u, 0xFFFFFFFFu, 0x4u, 0x00FF0000u);
  errors += strobe_expect(CNK_REG_D_SIZE, "D_SIZE", 0u, 0xFFFFFFFFu, 0x3u, 0x000007FFu);
  errors += strobe_expect(CNK_REG_D_MODE, "D_MODE", 0u, 0xFFFFFFFFu, 0x2u, 0x00003F00u);
  errors += strobe_expect(CNK_REG_D_MODE, "D_MODE", 0u, 0xFFFFFFFFu, 0x1u, 0x0000007Fu);
  errors += strobe_expect(CNK_REG_D_SCRATCH_STRIDE, "D_SCRATCH_STRIDE", 0x11223344u, 0xAABBCCDDu,
                          0x6u, 0x11BBCC44u);
  errors += strobe_expect(CNK_REG_D_P2_2, "D_P2_2", 0x01020304u, 0xF0F0F0F0u, 0x9u, 0xF00203F0u);
  errors += strobe_expect(CNK_REG_D_WATCHDOG, "D_WATCHDOG", 0u, 0x12345678u, 0xFu, 0x12345678u);
  errors += strobe_expect(CNK_REG_CTRL, "CTRL", 0u, 0x1u, 0xEu, 0u);
  errors += strobe_expect(CNK_REG_IRQ_ENABLE, "IRQ_ENABLE", 0u, 0xFFFFFFFFu, 0x2u, 0u);
  cnk_tb_write_strobed(CNK_REG_ERR_CLEAR, 1u, 0x0u);
  cnk_tb_write_strobed(CNK_REG_ABORT, 0u, 0x0u);

  printf("regmap: staging back to zero\n");
  for (index = 0; index < REG_COUNT; index++) {
    if (reg_table[index].access == ACCESS_RW) {
      cnk_hal_write32(reg_table[index].offset, 0u);
    }
  }
  errors += cnk_check_read(CNK_REG_STATUS, "STATUS at the end", CNK_STATUS_RESET_VALUE);
  printf("regmap: %d errors\n", errors);
  return errors;
}

/* A descriptor that passes every rule except the watchdog, so it ends with
 * BAD_DESC and no bus traffic in any bench. */
static void refused_job(cnk_job_t *job, uint8_t tag) {
  memset(job, 0, sizeof *job);
  job->tag = tag;
  job->width = 64;
  job->height = 8;
  job->groups = 1;
  job->left_stride = 64;
  job->right_stride = 64;
  job->lmesh_stride = 16;
  job->rmesh_stride = 16;
  job->map_stride = 128;
  job->left_base = 0x00100000u;
  job->right_base = 0x00110000u;
  job->lmesh_base = 0x00120000u;
  job->rmesh_base = 0x00130000u;
  job->map_base = 0x00140000u;
  job->hist_base = 0x00150000u;
  job->watchdog = 0u;
}

static uint32_t status_field(uint32_t mask, uint32_t shift) {
  return (cnk_hal_read32(CNK_REG_STATUS) & mask) >> shift;
}

/* Descriptor queue full, status queue empty and full */
static int seq_queue(const char *arg) {
  int errors = 0;
  int index;
  cnk_job_t job;
  cnk_status_t status;
  char what[64];

  (void)arg;
  printf("queue: fill the descriptor queue with STOP set\n");
  cnk_stop(1);
  refused_job(&job, 0xA0u);
  cnk_stage(&job);
  for (index = 0; index < 4; index++) {
    cnk_hal_write32(CNK_REG_D_TAG, 0xA0u + (uint32_t)index);
    snprintf(what, sizeof what, "push %d accepted", index);
    errors += cnk_check(what, 0u, (uint32_t)(cnk_push() != 0));
  }
  cnk_tb_wait(16);
  errors += cnk_check("DESC_COUNT full", 4u,
                      status_field(CNK_STATUS_DESC_COUNT_MASK, CNK_STATUS_DESC_COUNT_SHIFT));
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS before overflow", 0u);
  cnk_hal_write32(CNK_REG_D_TAG, 0xAFu);
  errors += cnk_check("fifth push refused with PSLVERR", 1u, (uint32_t)(cnk_push() != 0));
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after overflow",
                           CNK_IRQ_OVERFLOW_MASK);
  errors += cnk_check("DESC_COUNT unchanged", 4u,
                      status_field(CNK_STATUS_DESC_COUNT_MASK, CNK_STATUS_DESC_COUNT_SHIFT));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);

  printf("queue: pop of an empty status queue\n");
  errors += write_expect(CNK_REG_S_POP, 1u, 1);
  errors += cnk_check_read(CNK_REG_S_WORD, "S_WORD empty", 0u);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after refused pop",
                           CNK_IRQ_OVERFLOW_MASK);
  cnk_irq_clear(CNK_IRQ_ALL_MASK);

  printf("queue: release STOP, four refused jobs fill the status queue\n");
  cnk_stop(0);
  cnk_tb_wait(16);
  errors += cnk_check("STAT_COUNT full", 4u,
                      status_field(CNK_STATUS_STAT_COUNT_MASK, CNK_STATUS_STAT_COUNT_SHIFT));
  cnk_hal_write32(CNK_REG_D_TAG, 0xA4u);
  errors += cnk_check("push while status queue full", 0u, (uint32_t)(cnk_push() != 0));
  cnk_tb_wait(64);
  errors += cnk_check("descriptor waits for room", 1u,
                      status_field(CNK_STATUS_DESC_COUNT_MASK, CNK_STATUS_DESC_COUNT_SHIFT));
  errors += cnk_check("STAT_COUNT still full", 4u,
                      status_field(CNK_STATUS_STAT_COUNT_MASK, CNK_STATUS_STAT_COUNT_SHIFT));

  for (index = 0; index < 5; index++) {
    uint32_t expected = CNK_S_WORD_VALID_MASK | (CNK_CAUSE_BAD_DESC << CNK_S_WORD_CAUSE_SHIFT) |
                        (0xA0u + (uint32_t)index);
    snprintf(what, sizeof what, "status %d popped", index);
    errors += cnk_check(what, 0u, (uint32_t)(cnk_pop_status(&status) != 0));
    snprintf(what, sizeof what, "status %d word", index);
    errors += cnk_check(what, expected, status.word);
    errors += cnk_check("S_ERR_ADDR", 0u, status.err_addr);
    errors += cnk_check("S_CRC_LEFT", 0u, status.crc_left);
    errors += cnk_check("S_CRC_RIGHT", 0u, status.crc_right);
    errors += cnk_check("S_CRC_MAP", 0u, status.crc_map);
    cnk_tb_wait(8);
  }
  errors += cnk_check_read(CNK_REG_S_WORD, "S_WORD after the last pop", 0u);
  errors += cnk_check("DESC_COUNT at the end", 0u,
                      status_field(CNK_STATUS_DESC_COUNT_MASK, CNK_STATUS_DESC_COUNT_SHIFT));
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE holds the first refused job",
                           CNK_ERR_CAUSE_VALID_MASK | (0xA0u << CNK_ERR_CAUSE_TAG_SHIFT) |
                               CNK_CAUSE_BAD_DESC);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS after the jobs",
                           CNK_IRQ_DONE_MASK | CNK_IRQ_ERROR_MASK);
  cnk_error_log_clear();
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE after ERR_CLEAR", 0u);
  printf("queue: %d errors\n", errors);
  return errors;
}

/* Job files */
enum { ACTION_JOB, ACTION_ABORT, ACTION_STOP };
enum { EXPECT_WORD, EXPECT_ERR_ADDR, EXPECT_CRC_LEFT, EXPECT_CRC_RIGHT, EXPECT_CRC_MAP, EXPECTS };

static const char *expect_names[EXPECTS] = {"word", "err_addr", "crc_left", "crc_right",
                                            "crc_map"};

typedef struct {
  int kind;
  cnk_job_t job;
  int has_expect[EXPECTS];
  uint32_t expect[EXPECTS];
  uint32_t first;
  uint32_t second;
  int submitted;
  int done;
} action_t;

#define MAX_ACTIONS 256
#define MAX_POLLS 2000000L
#define TRAILING_POLLS 64

static action_t actions[MAX_ACTIONS];

static int parse_number(const char *text, uint32_t *value) {
  char *end;
  unsigned long parsed;
  if (!text || !*text) {
    return -1;
  }
  parsed = strtoul(text, &end, 0);
  if (*end != '\0' || parsed > 0xFFFFFFFFul) {
    return -1;
  }
  *value = (uint32_t)parsed;
  return 0;
}

static int set_job_field(cnk_job_t *job, const char *name, uint32_t value) {
#define FIELD(field_name)                        \
  if (strcmp(name, #field_name) == 0) {          \
    job->field_name = (__typeof__(job->field_name))value; \
    return 0;                                    \
  }
  FIELD(tag)
  FIELD(width)
  FIELD(height)
  FIELD(dmin)
  FIELD(groups)
  FIELD(subpix_en)
  FIELD(uniq_en)
  FIELD(lr_en)
  FIELD(median_en)
  FIELD(conf_en)
  FIELD(eight_path)
  FIELD(coarse_fine)
  FIELD(default_start)
  FIELD(uniq_ratio)
  FIELD(lr_thresh)
  FIELD(conf_shift)
  FIELD(weight_census)
  FIELD(weight_sad)
  FIELD(cost_shift)
  FIELD(p1)
  FIELD(left_base)
  FIELD(left_stride)
  FIELD(right_base)
  FIELD(right_stride)
  FIELD(lmesh_base)
  FIELD(lmesh_stride)
  FIELD(rmesh_base)
  FIELD(rmesh_stride)
  FIELD(map_base)
  FIELD(map_stride)
  FIELD(hist_base)
  FIELD(watchdog)
  FIELD(scratch_base)
  FIELD(scratch_stride)
#undef FIELD
  return -1;
}

static int read_job_file(const char *path, int *count) {
  FILE *file = fopen(path, "r");
  char line[512];
  int number = 0;
  int in_job = 0;
  int errors = 0;
  action_t *action = NULL;

  *count = 0;
  if (!file) {
    printf("run_jobs: cannot open job file %s\n", path);
    return 1;
  }
  while (fgets(line, sizeof line, file)) {
    char *words[20];
    int word_count = 0;
    char *cursor = line;
    number++;
    while (word_count < 20) {
      while (*cursor && isspace((unsigned char)*cursor)) cursor++;
      if (!*cursor || *cursor == '#') break;
      words[word_count++] = cursor;
      while (*cursor && !isspace((unsigned char)*cursor)) cursor++;
      if (*cursor) *cursor++ = '\0';
    }
    if (word_count == 0) {
      continue;
    }
    if (*count >= MAX_ACTIONS && !in_job) {
      printf("run_jobs: %s:%d: more than %d actions\n", path, number, MAX_ACTIONS);
      errors++;
      break;
    }
    if (!in_job) {
      action = &actions[*count];
      memset(action, 0, sizeof *action);
      if (strcmp(words[0], "job") == 0 && word_count == 1) {
        action->kind = ACTION_JOB;
        in_job = 1;
        continue;
      }
      if (strcmp(words[0], "abort") == 0 && word_count == 3 &&
          parse_number(words[1], &action->first) == 0 &&
          parse_number(words[2], &action->second) == 0) {
        action->kind = ACTION_ABORT;
        (*count)++;
        continue;
      }
      if (strcmp(words[0], "stop") == 0 && word_count == 2 &&
          parse_number(words[1], &action->first) == 0) {
        action->kind = ACTION_STOP;
        (*count)++;
        continue;
      }
    } else {
      uint32_t value;
      int index;
      if (strcmp(words[0], "end") == 0 && word_count == 1) {
        in_job = 0;
        (*count)++;
        continue;
      }
      if (strcmp(words[0], "p2") == 0 && word_count == 17) {
        int bad = 0;
        for (index = 0; index < 16; index++) {
          if (parse_number(words[index + 1], &value) != 0 || value > 255u) {
            bad = 1;
          }
          action->job.p2[index] = (uint8_t)value;
        }
        if (!bad) continue;
      } else if (word_count == 2 && parse_number(words[1], &value) == 0) {
        int matched = 0;
        for (index = 0; index < EXPECTS; index++) {
          char name[32];
          snprintf(name, sizeof name, "expect_%s", expect_names[index]);
          if (strcmp(words[0], name) == 0) {
            action->has_expect[index] = 1;
            action->expect[index] = value;
            matched = 1;
          }
        }
        if (matched || set_job_field(&action->job, words[0], value) == 0) continue;
      }
    }
    printf("run_jobs: %s:%d: cannot parse '%s'\n", path, number, words[0]);
    errors++;
  }
  if (in_job) {
    printf("run_jobs: %s: last job has no 'end'\n", path);
    errors++;
  }
  fclose(file);
  return errors;
}

static int compare_status(action_t *action, const cnk_status_t *status) {
  uint32_t got[EXPECTS];
  int errors = 0;
  int index;

  got[EXPECT_WORD] = status->word;
  got[EXPECT_ERR_ADDR] = status->err_addr;
  got[EXPECT_CRC_LEFT] = status->crc_left;
  got[EXPECT_CRC_RIGHT] = status->crc_right;
  got[EXPECT_CRC_MAP] = status->crc_map;
  printf("job tag 0x%02x:", status->tag);
  for (index = 0; index < EXPECTS; index++) {
    if (!action->has_expect[index]) {
      printf(" %s 0x%08x not checked,", expect_names[index], got[index]);
    } else if (action->expect[index] != got[index]) {
      printf(" %s 0x%08x WRONG (expected 0x%08x),", expect_names[index], got[index],
             action->expect[index]);
      errors++;
    } else {
      printf(" %s 0x%08x ok,", expect_names[index], got[index]);
    }
  }
  printf(" cycles %u\n", status->cycles);
  return errors;
}

typedef struct {
  uint8_t tag;
  uint32_t left;
} pending_abort_t;

/* Runs a job file: keeps the descriptor queue full, pops every status and
 * compares it with the job that has its tag. */
static int seq_run_jobs(const char *path) {
  int count = 0;
  int errors = read_job_file(path, &count);
  int next = 0;
  int staged = 0;
  int outstanding = 0;
  long polls = 0;
  int trailing = 0;
  pending_abort_t aborts[MAX_ACTIONS];
  int abort_count = 0;
  int index;

  if (errors) {
    return errors;
  }
  printf("run_jobs: %d actions from %s\n", count, path);
  for (;;) {
    cnk_status_t status;

    /* Submit in file order while the queue takes descriptors */
    while (next < count) {
      action_t *action = &actions[next];
      if (action->kind == ACTION_JOB) {
        if (!staged) {
          cnk_stage(&action->job);
          staged = 1;
        }
        if (cnk_push() != 0) {
          break;
        }
        staged = 0;
        action->submitted = 1;
        outstanding++;
      } else if (action->kind == ACTION_ABORT) {
        aborts[abort_count].tag = (uint8_t)action->first;
        aborts[abort_count].left = action->second;
        abort_count++;
      } else {
        cnk_stop(action->first != 0u);
      }
      next++;
    }

    /* Scheduled aborts */
    for (index = 0; index < abort_count; index++) {
      if (aborts[index].left == 0u) {
        cnk_abort(aborts[index].tag);
        aborts[index] = aborts[--abort_count];
        index--;
      } else {
        aborts[index].left--;
      }
    }

    /* One status poll */
    polls++;
    if (cnk_pop_status(&status) == 0) {
      int matched = 0;
      for (index = 0; index < count; index++) {
        action_t *action = &actions[index];
        if (action->kind == ACTION_JOB && action->submitted && !action->done &&
            action->job.tag == status.tag) {
          errors += compare_status(action, &status);
          action->done = 1;
          outstanding--;
          matched = 1;
          break;
        }
      }
      if (!matched) {
        printf("run_jobs: extra status word 0x%08x for tag 0x%02x\n", status.word, status.tag);
        errors++;
      }
    }

    if (next == count && outstanding == 0 && abort_count == 0) {
      if (++trailing > TRAILING_POLLS) {
        break;
      }
    }
    if (polls > MAX_POLLS) {
      printf("run_jobs: time-out after %ld polls\n", polls);
      errors++;
      break;
    }
  }
  for (index = 0; index < count; index++) {
    if (actions[index].kind == ACTION_JOB && !actions[index].done) {
      printf("run_jobs: job tag 0x%02x %s\n", actions[index].job.tag,
             actions[index].submitted ? "got no status" : "was never accepted");
      errors++;
    }
  }
  printf("run_jobs: %d errors after %ld polls\n", errors, polls);
  return errors;
}

/* Sequences of the csr bench, which need its datapath stand-in */
#define STATUS_POLL_LIMIT 40000

static uint32_t word_of(uint32_t tag, uint32_t cause, uint32_t corrupt, uint32_t aborted) {
  return CNK_S_WORD_VALID_MASK | (tag << CNK_S_WORD_TAG_SHIFT) |
         (cause << CNK_S_WORD_CAUSE_SHIFT) | (corrupt << CNK_S_WORD_CORRUPT_SHIFT) |
         (aborted << CNK_S_WORD_ABORTED_SHIFT);
}

/* A descriptor that passes the check, with the stand-in's behaviour in P2 */
static void bench_job(cnk_job_t *job, uint8_t tag, unsigned run, unsigned mode) {
  memset(job, 0, sizeof *job);
  job->tag = tag;
  job->width = 64;
  job->height = 32;
  job->groups = 1;
  job->weight_census = 2;
  job->weight_sad = 1;
  job->cost_shift = 3;
  job->p1 = 8;
  job->left_base = 0x10000000u;
  job->left_stride = 64;
  job->right_base = 0x10010000u;
  job->right_stride = 64;
  job->lmesh_base = 0x10020000u;
  job->lmesh_stride = 16;
  job->rmesh_base = 0x10030000u;
  job->rmesh_stride = 16;
  job->map_base = 0x10040000u;
  job->map_stride = 128;
  job->hist_base = 0x10050000u;
  job->watchdog = 1000000u;
  job->p2[CSR_P2_RUN_LO] = (uint8_t)(run & 0xFFu);
  job->p2[CSR_P2_RUN_HI] = (uint8_t)(run >> 8);
  job->p2[CSR_P2_MODE] = (uint8_t)mode;
  job->p2[CSR_P2_DRAIN] = 5;
}

static void set_event(cnk_job_t *job, unsigned cycle, uint32_t addr) {
  unsigned byte;
  job->p2[CSR_P2_EVENT_LO] = (uint8_t)(cycle & 0xFFu);
  job->p2[CSR_P2_EVENT_HI] = (uint8_t)(cycle >> 8);
  for (byte = 0; byte < 4; byte++) {
    job->p2[CSR_P2_ADDR + byte] = (uint8_t)(addr >> (8 * byte));
  }
}

static int submit(const cnk_job_t *job) {
  if (cnk_submit(job) != 0) {
    printf("  FAIL push of tag 0x%02x refused\n", job->tag);
    return 1;
  }
  return 0;
}

/* Polls until a status arrives and checks its word */
static int expect_status(uint32_t word, cnk_status_t *status) {
  int polls;
  char what[64];
  for (polls = 0; polls < STATUS_POLL_LIMIT; polls++) {
    if (cnk_pop_status(status) == 0) {
      snprintf(what, sizeof what, "status of tag 0x%02x", (word & CNK_S_WORD_TAG_MASK));
      return cnk_check(what, word, status->word);
    }
  }
  printf("  FAIL no status after %d polls, expected word 0x%08x\n", STATUS_POLL_LIMIT, word);
  return 1;
}

static int expect_no_status(const char *why) {
  char what[96];
  snprintf(what, sizeof what, "no status %s", why);
  return cnk_check(what, 0u, cnk_hal_read32(CNK_REG_S_WORD));
}

static uint32_t status_reg(void) {
  return cnk_hal_read32(CNK_REG_STATUS);
}

static int wait_busy(int busy) {
  int polls;
  for (polls = 0; polls < STATUS_POLL_LIMIT; polls++) {
    if (((status_reg() & CNK_STATUS_BUSY_MASK) != 0u) == (busy != 0)) {
      return 0;
    }
  }
  printf("  FAIL STATUS.BUSY never became %d\n", busy);
  return 1;
}

/* STOP blocks the next pop and lets a running job complete */
int csr_seq_stop(const char *arg) {
  int errors = 0;
  cnk_job_t job;
  cnk_status_t status;
  uint32_t value;

  (void)arg;
  printf("stop: a queued job waits while STOP is set\n");
  cnk_stop(1);
  bench_job(&job, 0x51, 40, CSR_MODE_NORMAL);
  errors += submit(&job);
  cnk_tb_wait(300);
  value = status_reg();
  errors += cnk_check("STATUS with STOP and one queued job",
                      CNK_STATUS_IDLE_MASK | (1u << CNK_STATUS_DESC_COUNT_SHIFT), value);
  errors += expect_no_status("while STOP is set");
  cnk_stop(0);
  errors += expect_status(word_of(0x51, CNK_CAUSE_OK, 0, 0), &status);
  errors += cnk_check("RUN_TAG", 0x51u,
                      (status_reg() & CNK_STATUS_RUN_TAG_MASK) >> CNK_STATUS_RUN_TAG_SHIFT);

  printf("stop: STOP set while a job runs\n");
  bench_job(&job, 0x52, 600, CSR_MODE_NORMAL);
  errors += submit(&job);
  bench_job(&job, 0x53, 40, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += wait_busy(1);
  cnk_stop(1);
  errors += expect_status(word_of(0x52, CNK_CAUSE_OK, 0, 0), &status);
  cnk_tb_wait(300);
  value = status_reg();
  errors += cnk_check("STATUS after the running job, next one held",
                      CNK_STATUS_IDLE_MASK | (1u << CNK_STATUS_DESC_COUNT_SHIFT) |
                          (0x52u << CNK_STATUS_RUN_TAG_SHIFT),
                      value);
  errors += expect_no_status("for the held job");
  cnk_stop(0);
  errors += expect_status(word_of(0x53, CNK_CAUSE_OK, 0, 0), &status);
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  return errors;
}

/* Interrupts, the error log, per-job error addresses and ECC counters */
int csr_seq_irq_errlog(const char *arg) {
  int errors = 0;
  cnk_job_t job;
  cnk_status_t status;
  cnk_error_log_t log;

  (void)arg;
  printf("irq_errlog: read SLVERR logged with its address\n");
  errors += cnk_check("o_irq at start", 0u, cnk_tb_bench(CSR_CMD_IRQ, 0));
  bench_job(&job, 0x11, 200, CSR_MODE_RD_SLVERR);
  set_event(&job, 30, 0x10000040u);
  errors += submit(&job);
  errors += expect_status(word_of(0x11, CNK_CAUSE_SLVERR, 0, 0), &status);
  errors += cnk_check("S_ERR_ADDR of tag 0x11", 0x10000040u, status.err_addr);
  errors += cnk_check("log valid", 1u, (uint32_t)cnk_error_log_read(&log));
  errors += cnk_check("log cause", CNK_CAUSE_SLVERR, log.cause);
  errors += cnk_check("log tag", 0x11u, log.tag);
  errors += cnk_check("log address", 0x10000040u, log.addr);
  errors += cnk_check("IRQ_STATUS", CNK_IRQ_DONE_MASK | CNK_IRQ_ERROR_MASK, cnk_irq_status());
  errors += cnk_check("o_irq with nothing enabled", 0u, cnk_tb_bench(CSR_CMD_IRQ, 0));
  cnk_irq_enable(CNK_IRQ_ERROR_MASK);
  errors += cnk_check("o_irq with ERROR enabled", 1u, cnk_tb_bench(CSR_CMD_IRQ, 0));
  cnk_irq_clear(CNK_IRQ_ERROR_MASK);
  errors += cnk_check("IRQ_STATUS after clearing ERROR", CNK_IRQ_DONE_MASK, cnk_irq_status());
  errors += cnk_check("o_irq after clearing ERROR", 0u, cnk_tb_bench(CSR_CMD_IRQ, 0));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);

  printf("irq_errlog: second error keeps the first log entry\n");
  bench_job(&job, 0x12, 200, CSR_MODE_WR_DECERR);
  set_event(&job, 50, 0x20000100u);
  errors += submit(&job);
  errors += expect_status(word_of(0x12, CNK_CAUSE_DECERR, 0, 0), &status);
  errors += cnk_check("S_ERR_ADDR of tag 0x12", 0x20000100u, status.err_addr);
  cnk_error_log_read(&log);
  errors += cnk_check("log tag still 0x11", 0x11u, log.tag);
  errors += cnk_check("log address still the first", 0x10000040u, log.addr);

  printf("irq_errlog: clear, an OK job is not logged, the next error is\n");
  cnk_error_log_clear();
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE after clear", 0u);
  errors += cnk_check_read(CNK_REG_ERR_ADDR, "ERR_ADDR after clear", 0u);
  bench_job(&job, 0x13, 100, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0x13, CNK_CAUSE_OK, 0, 0), &status);
  errors += cnk_check("S_ERR_ADDR of an OK job", 0u, status.err_addr);
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE after an OK job", 0u);
  bench_job(&job, 0x14, 200, CSR_MODE_RD_DECERR);
  set_event(&job, 5, 0x30000010u);
  errors += submit(&job);
  errors += expect_status(word_of(0x14, CNK_CAUSE_DECERR, 0, 0), &status);
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE of tag 0x14",
                           CNK_ERR_CAUSE_VALID_MASK | (0x14u << CNK_ERR_CAUSE_TAG_SHIFT) |
                               CNK_CAUSE_DECERR);
  errors += cnk_check_read(CNK_REG_ERR_ADDR, "ERR_ADDR of tag 0x14", 0x30000010u);

  printf("irq_errlog: a later error in the drain does not change the cause\n");
  bench_job(&job, 0x16, 200, CSR_MODE_RD_SLVERR);
  set_event(&job, 20, 0x10000400u);
  job.p2[CSR_P2_SECOND_ERROR] = 1;
  job.p2[CSR_P2_DRAIN] = 20;
  errors += submit(&job);
  errors += expect_status(word_of(0x16, CNK_CAUSE_SLVERR, 0, 0), &status);
  errors += cnk_check("S_ERR_ADDR keeps the first address", 0x10000400u, status.err_addr);

  printf("irq_errlog: ECC events, counters and the corrupt flag\n");
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  cnk_error_log_clear();
  bench_job(&job, 0x15, 150, CSR_MODE_ECC);
  set_event(&job, 40, 0u);
  job.p2[CSR_P2_ECC_SOURCE] = CNK_ECC_SGM;
  job.p2[CSR_P2_ECC_CORR] = 5;
  job.p2[CSR_P2_ECC_UNCORR] = 2;
  errors += submit(&job);
  errors += expect_status(word_of(0x15, CNK_CAUSE_OK, 1, 0), &status);
  errors += cnk_check("ECC_CORR_3", 5u, cnk_ecc_corrected(CNK_ECC_SGM));
  errors += cnk_check("ECC_UNCORR_3", 2u, cnk_ecc_uncorrectable(CNK_ECC_SGM));
  errors += cnk_check("ECC_CORR_2", 0u, cnk_ecc_corrected(CNK_ECC_COST));
  errors += cnk_check("IRQ_STATUS after a corrupt job",
                      CNK_IRQ_DONE_MASK | CNK_IRQ_ERROR_MASK | CNK_IRQ_ECC_MASK, cnk_irq_status());
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "corrupt OK job is not logged", 0u);
  cnk_irq_enable(CNK_IRQ_ECC_MASK);
  errors += cnk_check("o_irq with ECC enabled", 1u, cnk_tb_bench(CSR_CMD_IRQ, 0));
  cnk_ecc_clear();
  errors += cnk_check("ECC_CORR_3 after clear", 0u, cnk_ecc_corrected(CNK_ECC_SGM));
  errors += cnk_check("ECC_UNCORR_3 after clear", 0u, cnk_ecc_uncorrectable(CNK_ECC_SGM));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  cnk_irq_enable(0u);

  bench_job(&job, 0x17, 150, CSR_MODE_ECC);
  set_event(&job, 40, 0u);
  job.p2[CSR_P2_ECC_SOURCE] = CNK_ECC_RECT_L;
  job.p2[CSR_P2_ECC_CORR] = 7;
  errors += submit(&job);
  errors += expect_status(word_of(0x17, CNK_CAUSE_OK, 0, 0), &status);
  errors += cnk_check("ECC_CORR_0", 7u, cnk_ecc_corrected(CNK_ECC_RECT_L));
  errors += cnk_check("IRQ_STATUS after corrected errors", CNK_IRQ_DONE_MASK | CNK_IRQ_ECC_MASK,
                      cnk_irq_status());
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  return errors;
}

/* Software aborts */
int csr_seq_abort(const char *arg) {
  int errors = 0;
  cnk_job_t job;
  cnk_status_t status;
  uint32_t before;
  uint32_t delay;
  int hits = 0;

  (void)arg;
  printf("abort: a wrong tag is ignored, the right one ends the job\n");
  bench_job(&job, 0x21, 100, CSR_MODE_HANG);
  errors += submit(&job);
  cnk_tb_wait(100);
  cnk_abort(0x22);
  cnk_tb_wait(200);
  errors += expect_no_status("after an abort with another tag");
  cnk_abort(0x21);
  errors += expect_status(word_of(0x21, CNK_CAUSE_ABORT, 0, 1), &status);

  printf("abort: an abort while idle has no later effect\n");
  cnk_abort(0x23);
  cnk_tb_wait(20);
  bench_job(&job, 0x23, 100, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0x23, CNK_CAUSE_OK, 0, 0), &status);

  printf("abort: meeting the completion one cycle early, on the cycle and one cycle late\n");
  before = cnk_tb_bench(CSR_CMD_ABORT_AT_PUSH, 0);
  bench_job(&job, 0x24, 60, CSR_MODE_MEET_ABORT);
  job.p2[CSR_P2_MEET] = CSR_MEET_ACCESS;
  errors += submit(&job);
  cnk_tb_wait(400);
  cnk_abort(0x24);
  errors += expect_status(word_of(0x24, CNK_CAUSE_ABORT, 0, 1), &status);
  errors += cnk_check("abort met the push", before + 1u, cnk_tb_bench(CSR_CMD_ABORT_AT_PUSH, 0));

  bench_job(&job, 0x25, 60, CSR_MODE_MEET_ABORT);
  job.p2[CSR_P2_MEET] = CSR_MEET_SETUP;
  errors += submit(&job);
  cnk_tb_wait(400);
  cnk_abort(0x25);
  errors += expect_status(word_of(0x25, CNK_CAUSE_OK, 0, 0), &status);

  bench_job(&job, 0x26, 60, CSR_MODE_MEET_ABORT);
  job.p2[CSR_P2_MEET] = CSR_MEET_AFTER;
  errors += submit(&job);
  cnk_tb_wait(400);
  cnk_abort(0x26);
  errors += expect_status(word_of(0x26, CNK_CAUSE_ABORT, 0, 1), &status);

  printf("abort: during an error drain it sets ABORTED and keeps the cause\n");
  bench_job(&job, 0x27, 300, CSR_MODE_RD_SLVERR);
  set_event(&job, 10, 0x10000080u);
  job.p2[CSR_P2_DRAIN] = 200;
  errors += submit(&job);
  cnk_tb_wait(60);
  cnk_abort(0x27);
  errors += expect_status(word_of(0x27, CNK_CAUSE_SLVERR, 0, 1), &status);
  errors += cnk_check("S_ERR_ADDR", 0x10000080u, status.err_addr);

  printf("abort: written while the next job with that tag is taken\n");
  for (delay = 0; delay < 4; delay++) {
    uint8_t held = (uint8_t)(0x30 + 2 * delay);
    uint8_t next = (uint8_t)(held + 1);
    uint32_t pops = cnk_tb_bench(CSR_CMD_ABORT_AT_POP, 0);
    bench_job(&job, held, 40, CSR_MODE_MEET_ABORT);
    job.p2[CSR_P2_MEET] = CSR_MEET_COMMAND;
    errors += submit(&job);
    bench_job(&job, next, 200, CSR_MODE_NORMAL);
    errors += submit(&job);
    cnk_tb_wait(300);
    cnk_tb_bench(CSR_CMD_RELEASE, 0);
    cnk_tb_wait(delay);
    cnk_abort(next);
    errors += expect_status(word_of(held, CNK_CAUSE_OK, 0, 0), &status);
    if (cnk_tb_bench(CSR_CMD_ABORT_AT_POP, 0) != pops) {
      hits++;
      printf("  note delay %u: the abort met the pop of tag 0x%02x\n", delay, next);
      errors += expect_status(word_of(next, CNK_CAUSE_OK, 0, 0), &status);
    } else {
      int polls = 0;
      while (cnk_pop_status(&status) != 0 && polls < STATUS_POLL_LIMIT) {
        polls++;
      }
      printf("  note delay %u: the abort missed the pop, tag 0x%02x ended with word 0x%08x\n",
             delay, next, status.word);
      errors += cnk_check("status of the job after the held one", next, status.tag);
    }
  }
  errors += cnk_check("abort met a pop at least once", 1u, (uint32_t)(hits > 0));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  cnk_error_log_clear();
  return errors;
}

/* Watchdog expiry and its cycle count */
int csr_seq_watchdog(const char *arg) {
  int errors = 0;
  cnk_job_t job;
  cnk_status_t status;

  (void)arg;
  printf("watchdog: a hanging job ends after D_WATCHDOG cycles\n");
  bench_job(&job, 0x61, 100, CSR_MODE_HANG);
  job.watchdog = 500;
  errors += submit(&job);
  errors += expect_status(word_of(0x61, CNK_CAUSE_WATCHDOG, 0, 0), &status);
  printf("  note S_CYCLES %u with a drain of %u cycles\n", status.cycles,
         job.p2[CSR_P2_DRAIN]);
  errors += cnk_check("S_CYCLES at least the watchdog", 1u, (uint32_t)(status.cycles >= 500u));
  errors += cnk_check("S_CYCLES within watchdog plus drain", 1u,
                      (uint32_t)(status.cycles <= 500u + 20u));

  printf("watchdog: limit 1\n");
  bench_job(&job, 0x62, 100, CSR_MODE_HANG);
  job.watchdog = 1;
  errors += submit(&job);
  errors += expect_status(word_of(0x62, CNK_CAUSE_WATCHDOG, 0, 0), &status);

  printf("watchdog: a job that ends in time is OK\n");
  bench_job(&job, 0x63, 100, CSR_MODE_NORMAL);
  job.watchdog = 2000;
  errors += submit(&job);
  errors += expect_status(word_of(0x63, CNK_CAUSE_OK, 0, 0), &status);

  printf("watchdog: expiry during an error drain keeps the error\n");
  bench_job(&job, 0x64, 300, CSR_MODE_WR_SLVERR);
  set_event(&job, 10, 0x10000200u);
  job.p2[CSR_P2_DRAIN] = 200;
  job.watchdog = 50;
  errors += submit(&job);
  errors += expect_status(word_of(0x64, CNK_CAUSE_SLVERR, 0, 0), &status);
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  cnk_error_log_clear();
  return errors;
}

/* A drain that never ends halts the engine with five statuses for five jobs */
int csr_seq_drain_timeout(const char *arg) {
  int errors = 0;
  int index;
  cnk_job_t job;
  cnk_status_t status;
  uint32_t value;

  (void)arg;
  printf("drain_timeout: one stuck job and four queued\n");
  bench_job(&job, 0x41, 50, CSR_MODE_STUCK);
  errors += submit(&job);
  errors += wait_busy(1);
  for (index = 0; index < 4; index++) {
    bench_job(&job, (uint8_t)(0x42 + index), 50, CSR_MODE_NORMAL);
    errors += submit(&job);
  }
  cnk_tb_wait(CNK_DRAIN_LIMIT + 200u);
  value = status_reg();
  errors += cnk_check("STATUS.HALTED", CNK_STATUS_HALTED_MASK, value & CNK_STATUS_HALTED_MASK);
  errors += cnk_check("STATUS.IDLE with a read still out", 0u, value & CNK_STATUS_IDLE_MASK);
  errors += cnk_check("STATUS.BUSY", 0u, value & CNK_STATUS_BUSY_MASK);
  errors += cnk_check("IRQ FATAL", CNK_IRQ_FATAL_MASK, cnk_irq_status() & CNK_IRQ_FATAL_MASK);
  errors += expect_status(word_of(0x41, CNK_CAUSE_DRAIN_TIMEOUT, 0, 0), &status);
  printf("  note S_CYCLES of the stuck job %u\n", status.cycles);
  for (index = 0; index < 4; index++) {
    errors += expect_status(word_of((uint32_t)(0x42 + index), CNK_CAUSE_NOT_STARTED, 0, 0),
                            &status);
  }
  cnk_tb_wait(50);
  errors += expect_no_status("after five statuses");
  errors += cnk_check("five statuses pushed", 5u, cnk_tb_bench(CSR_CMD_PUSHES, 0));

  printf("drain_timeout: a later push is returned too, even with STOP set\n");
  cnk_stop(1);
  bench_job(&job, 0x47, 50, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0x47, CNK_CAUSE_NOT_STARTED, 0, 0), &status);
  errors += cnk_check_read(CNK_REG_ERR_CAUSE, "ERR_CAUSE holds the time-out",
                           CNK_ERR_CAUSE_VALID_MASK | (0x41u << CNK_ERR_CAUSE_TAG_SHIFT) |
                               CNK_CAUSE_DRAIN_TIMEOUT);

  printf("drain_timeout: reset leaves the halted state\n");
  cnk_tb_bench(CSR_CMD_RESET, 5);
  errors += cnk_check_read(CNK_REG_STATUS, "STATUS after reset", CNK_STATUS_RESET_VALUE);
  bench_job(&job, 0x48, 50, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0x48, CNK_CAUSE_OK, 0, 0), &status);
  return errors;
}

/* Reset in mid-traffic and an access in the first cycle after it */
int csr_seq_reset(const char *arg) {
  int errors = 0;
  int index;
  cnk_job_t job;
  cnk_status_t status;

  (void)arg;
  printf("reset: jobs running and queued\n");
  cnk_irq_enable(CNK_IRQ_ALL_MASK);
  for (index = 0; index < 3; index++) {
    bench_job(&job, (uint8_t)(0x71 + index), 500, CSR_MODE_NORMAL);
    errors += submit(&job);
  }
  errors += wait_busy(1);
  cnk_tb_wait(100);
  cnk_tb_bench(CSR_CMD_RESET, 6);
  errors += cnk_check_read(CNK_REG_ID, "ID in the first access after reset", CNK_ID_VALUE);
  errors += cnk_check("that access ended in the first cycle out of reset", 1u,
                      cnk_tb_bench(CSR_CMD_RESET_ACCESS, 0));
  errors += cnk_check_read(CNK_REG_STATUS, "STATUS", CNK_STATUS_RESET_VALUE);
  errors += cnk_check_read(CNK_REG_IRQ_STATUS, "IRQ_STATUS", 0u);
  errors += cnk_check_read(CNK_REG_IRQ_ENABLE, "IRQ_ENABLE", 0u);
  errors += cnk_check_read(CNK_REG_S_WORD, "S_WORD", 0u);
  errors += cnk_check_read(CNK_REG_D_TAG, "D_TAG", 0u);
  errors += cnk_check_read(CNK_REG_D_WATCHDOG, "D_WATCHDOG", 0u);
  cnk_tb_wait(600);
  errors += expect_no_status("from jobs before the reset");

  printf("reset: a job after reset\n");
  bench_job(&job, 0x74, 80, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0x74, CNK_CAUSE_OK, 0, 0), &status);
  return errors;
}

/* The status queue fills with real jobs and the engine waits for a pop */
int csr_seq_queue_jobs(const char *arg) {
  int errors = 0;
  int index;
  cnk_job_t job;
  cnk_status_t status;
  uint32_t value;

  (void)arg;
  printf("queue_jobs: eight jobs, no pops until the status queue is full\n");
  for (index = 0; index < 5; index++) {
    bench_job(&job, (uint8_t)(0x81 + index), 30 + 10 * (unsigned)index, CSR_MODE_NORMAL);
    errors += submit(&job);
  }
  cnk_tb_wait(1500);
  value = status_reg();
  errors += cnk_check("STAT_COUNT full", 4u,
                      (value & CNK_STATUS_STAT_COUNT_MASK) >> CNK_STATUS_STAT_COUNT_SHIFT);
  errors += cnk_check("fifth job waits", 1u,
                      (value & CNK_STATUS_DESC_COUNT_MASK) >> CNK_STATUS_DESC_COUNT_SHIFT);
  errors += cnk_check("engine not busy", 0u, value & CNK_STATUS_BUSY_MASK);
  for (index = 0; index < 3; index++) {
    bench_job(&job, (uint8_t)(0x86 + index), 30, CSR_MODE_NORMAL);
    errors += submit(&job);
  }
  for (index = 0; index < 8; index++) {
    errors += expect_status(word_of((uint32_t)(0x81 + index), CNK_CAUSE_OK, 0, 0), &status);
  }
  errors += cnk_check("eight statuses pushed", 8u, cnk_tb_bench(CSR_CMD_PUSHES, 0));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  return errors;
}

/* Eight-path jobs: two passes, and every event in the reverse pass, at the
 * switch or in the forward pass ends the job with one status */
static void eight_job(cnk_job_t *job, uint8_t tag, unsigned run, unsigned mode, unsigned pass) {
  bench_job(job, tag, run, mode);
  job->eight_path = 1;
  job->scratch_base = 0x20000000u;
  job->scratch_stride = 16u * job->width;
  job->p2[CSR_P2_EIGHT] = (uint8_t)(pass << CSR_EIGHT_PASS_SHIFT);
}

static uint32_t eight_word(uint32_t tag, uint32_t cause, uint32_t corrupt, uint32_t aborted,
                           uint32_t mismatch) {
  return word_of(tag, cause, corrupt, aborted) | CNK_S_WORD_EIGHT_PATH_MASK |
         (mismatch << CNK_S_WORD_REC_MISMATCH_SHIFT);
}

static int expect_end(uint32_t phase) {
  return cnk_check("pass in which the job ended", phase, cnk_tb_bench(CSR_CMD_END_PHASE, 0));
}

int csr_seq_two_pass(const char *arg) {
  int errors = 0;
  int jobs = 0;
  unsigned offset;
  cnk_job_t job;
  cnk_status_t status;

  (void)arg;
  printf("two_pass: both passes, record mismatch\n");
  eight_job(&job, 0x91, 100, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  errors += submit(&job);
  errors += expect_status(eight_word(0x91, CNK_CAUSE_OK, 0, 0, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  eight_job(&job, 0x92, 60, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  job.p2[CSR_P2_EIGHT] |= CSR_EIGHT_REC_MISMATCH;
  errors += submit(&job);
  errors += expect_status(eight_word(0x92, CNK_CAUSE_OK, 1, 0, 1), &status);
  bench_job(&job, 0x93, 60, CSR_MODE_NORMAL);
  job.p2[CSR_P2_EIGHT] = CSR_EIGHT_REC_MISMATCH;
  errors += submit(&job);
  errors += expect_status(word_of(0x93, CNK_CAUSE_OK, 0, 0), &status);
  jobs += 3;

  printf("two_pass: error responses in the reverse pass, at the switch and forward\n");
  eight_job(&job, 0xA0, 100, CSR_MODE_RD_SLVERR, CSR_PASS_REVERSE);
  set_event(&job, 20, 0x20000100u);
  job.p2[CSR_P2_EIGHT] |= CSR_EIGHT_REC_MISMATCH;
  errors += submit(&job);
  errors += expect_status(eight_word(0xA0, CNK_CAUSE_SLVERR, 0, 0, 0), &status);
  errors += cnk_check("S_ERR_ADDR of a record beat", 0x20000100u, status.err_addr);
  errors += expect_end(CSR_END_REVERSE);
  jobs++;
  /* Offsets up to the drain length land while the switch waits for the DMA
   * units, the next one in the clear between the passes */
  for (offset = 0; offset <= 6u; offset++) {
    uint8_t tag = (uint8_t)(0xA1u + offset);
    eight_job(&job, tag, 80, CSR_MODE_WR_DECERR, CSR_PASS_SWITCH);
    set_event(&job, offset, 0x20000200u + 0x100u * offset);
    errors += submit(&job);
    errors += expect_status(eight_word(tag, CNK_CAUSE_DECERR, 0, 0, 0), &status);
    errors += cnk_check("S_ERR_ADDR at the switch", 0x20000200u + 0x100u * offset,
                        status.err_addr);
    errors += expect_end(CSR_END_SWITCH);
    jobs++;
  }
  eight_job(&job, 0xA8, 100, CSR_MODE_RD_DECERR, CSR_PASS_FORWARD);
  set_event(&job, 30, 0x10000300u);
  errors += submit(&job);
  errors += expect_status(eight_word(0xA8, CNK_CAUSE_DECERR, 0, 0, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  jobs++;

  printf("two_pass: watchdog over the whole job\n");
  eight_job(&job, 0xB0, 100, CSR_MODE_HANG, CSR_PASS_REVERSE);
  job.watchdog = 400;
  errors += submit(&job);
  errors += expect_status(eight_word(0xB0, CNK_CAUSE_WATCHDOG, 0, 0, 0), &status);
  errors += expect_end(CSR_END_REVERSE);
  eight_job(&job, 0xB1, 100, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  job.p2[CSR_P2_EIGHT] |= CSR_EIGHT_LONG_SWITCH;
  job.p2[CSR_P2_DRAIN] = 100;
  job.watchdog = 600;
  errors += submit(&job);
  errors += expect_status(eight_word(0xB1, CNK_CAUSE_WATCHDOG, 0, 0, 0), &status);
  errors += expect_end(CSR_END_SWITCH);
  eight_job(&job, 0xB2, 100, CSR_MODE_HANG, CSR_PASS_FORWARD);
  job.watchdog = 800;
  errors += submit(&job);
  errors += expect_status(eight_word(0xB2, CNK_CAUSE_WATCHDOG, 0, 0, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  errors += cnk_check("S_CYCLES covers both passes", 1u, (uint32_t)(status.cycles >= 800u));
  jobs += 3;

  printf("two_pass: abort in the reverse pass, at the switch and forward\n");
  eight_job(&job, 0xC0, 100, CSR_MODE_HANG, CSR_PASS_REVERSE);
  errors += submit(&job);
  cnk_tb_wait(300);
  cnk_abort(0xC0);
  errors += expect_status(eight_word(0xC0, CNK_CAUSE_ABORT, 0, 1, 0), &status);
  errors += expect_end(CSR_END_REVERSE);
  eight_job(&job, 0xC1, 100, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  job.p2[CSR_P2_EIGHT] |= CSR_EIGHT_LONG_SWITCH | CSR_EIGHT_REC_MISMATCH;
  job.p2[CSR_P2_DRAIN] = 200;
  errors += submit(&job);
  cnk_tb_wait(600);
  cnk_abort(0xC1);
  errors += expect_status(eight_word(0xC1, CNK_CAUSE_ABORT, 0, 1, 0), &status);
  errors += expect_end(CSR_END_SWITCH);
  eight_job(&job, 0xC2, 100, CSR_MODE_HANG, CSR_PASS_FORWARD);
  errors += submit(&job);
  cnk_tb_wait(800);
  cnk_abort(0xC2);
  errors += expect_status(eight_word(0xC2, CNK_CAUSE_ABORT, 0, 1, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  jobs += 3;

  printf("two_pass: record buffer ECC in the reverse pass counts for the job\n");
  cnk_ecc_clear();
  eight_job(&job, 0xD0, 100, CSR_MODE_ECC, CSR_PASS_REVERSE);
  set_event(&job, 30, 0u);
  job.p2[CSR_P2_ECC_SOURCE] = CNK_ECC_REV;
  job.p2[CSR_P2_ECC_CORR] = 3;
  job.p2[CSR_P2_ECC_UNCORR] = 1;
  errors += submit(&job);
  errors += expect_status(eight_word(0xD0, CNK_CAUSE_OK, 1, 0, 0), &status);
  errors += cnk_check("ECC_CORR_9", 3u, cnk_ecc_corrected(CNK_ECC_REV));
  errors += cnk_check("ECC_UNCORR_9", 1u, cnk_ecc_uncorrectable(CNK_ECC_REV));
  errors += cnk_check_read(0x248u, "ECC_CORR_9", 3u);
  errors += cnk_check_read(0x24Cu, "ECC_UNCORR_9", 1u);
  errors += cnk_check("ECC_CORR_8", 0u, cnk_ecc_corrected(CNK_ECC_HIST));
  cnk_ecc_clear();
  errors += cnk_check("ECC_CORR_9 after clear", 0u, cnk_ecc_corrected(CNK_ECC_REV));
  jobs++;

  printf("two_pass: a refused eight-path job keeps its mode bit, then a four-path job\n");
  eight_job(&job, 0xE0, 60, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  job.scratch_base = job.map_base;
  errors += submit(&job);
  errors += expect_status(eight_word(0xE0, CNK_CAUSE_BAD_DESC, 0, 0, 0), &status);
  bench_job(&job, 0xE1, 60, CSR_MODE_NORMAL);
  errors += submit(&job);
  errors += expect_status(word_of(0xE1, CNK_CAUSE_OK, 0, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  jobs += 2;

  errors += cnk_check("one status per job", (uint32_t)jobs, cnk_tb_bench(CSR_CMD_PUSHES, 0));
  cnk_irq_clear(CNK_IRQ_ALL_MASK);
  cnk_error_log_clear();
  return errors;
}

/* A two-pass job whose drain times out halts in its first pass. The bench
 * fails the test if o_rev or o_coarse moves before the reset. */
int csr_seq_drain_timeout_two_pass(const char *arg) {
  int errors = 0;
  int index;
  cnk_job_t job;
  cnk_status_t status;
  uint32_t word;
  uint32_t value;

  (void)arg;
  for (index = 0; index < 2; index++) {
    printf("drain_timeout_two_pass: %s job stuck at the switch of its passes\n",
           index == 0 ? "eight-path" : "384-level");
    eight_job(&job, (uint8_t)(0x50 + index), 50, CSR_MODE_STUCK, CSR_PASS_REVERSE);
    job.watchdog = 400u;
    word = eight_word(job.tag, CNK_CAUSE_DRAIN_TIMEOUT, 0, 0, 0);
    if (index == 1) {
      job.eight_path = 0;
      job.coarse_fine = 1;
      job.groups = 3;
      job.scratch_stride = 256u;
      word = word_of(job.tag, CNK_CAUSE_DRAIN_TIMEOUT, 0, 0) | CNK_S_WORD_COARSE_FINE_MASK;
    }
    errors += submit(&job);
    errors += wait_busy(1);
    cnk_tb_wait(CNK_DRAIN_LIMIT + 600u);
    errors += expect_status(word, &status);
    cnk_tb_wait(500);
    value = status_reg();
    errors += cnk_check("STATUS.HALTED", CNK_STATUS_HALTED_MASK, value & CNK_STATUS_HALTED_MASK);
    errors += cnk_check("STATUS.BUSY", 0u, value & CNK_STATUS_BUSY_MASK);
    errors += cnk_check("IRQ FATAL", CNK_IRQ_FATAL_MASK, cnk_irq_status() & CNK_IRQ_FATAL_MASK);
    errors += expect_end(CSR_END_SWITCH);
    cnk_tb_bench(CSR_CMD_RESET, 5);
    errors += cnk_check_read(CNK_REG_STATUS, "STATUS after reset", CNK_STATUS_RESET_VALUE);
  }

  printf("drain_timeout_two_pass: an eight-path job after the reset\n");
  eight_job(&job, 0x52, 100, CSR_MODE_NORMAL, CSR_PASS_FORWARD);
  errors += submit(&job);
  errors += expect_status(eight_word(0x52, CNK_CAUSE_OK, 0, 0, 0), &status);
  errors += expect_end(CSR_END_FORWARD);
  return errors;
}

/* Registry */
typedef struct {
  const char *name;
  cnk_sequence_fn fn;
} sequence_entry_t;

#define MAX_SEQUENCES 64

static sequence_entry_t sequences[MAX_SEQUENCES] = {
    {"regmap", seq_regmap},
    {"queue", seq_queue},
    {"run_jobs", seq_run_jobs},
    {"stop", csr_seq_stop},
    {"irq_errlog", csr_seq_irq_errlog},
    {"abort", csr_seq_abort},
    {"watchdog", csr_seq_watchdog},
    {"drain_timeout", csr_seq_drain_timeout},
    {"reset", csr_seq_reset},
    {"queue_jobs", csr_seq_queue_jobs},
    {"two_pass", csr_seq_two_pass},
    {"drain_timeout_two_pass", csr_seq_drain_timeout_two_pass},
};
static int sequence_count = 12;

int cnk_sequence_register(const char *name, cnk_sequence_fn fn) {
  if (sequence_count >= MAX_SEQUENCES) {
    return -1;
  }
  sequences[sequence_count].name = name;
  sequences[sequence_count].fn = fn;
  sequence_count++;
  return 0;
}

int cnk_sequence_run(const char *name, const char *arg) {
  int index;
  for (index = 0; index < sequence_count; index++) {
    if (strcmp(sequences[index].name, name) == 0) {
      int errors;
      printf("sequence %s(%s)\n", name, arg ? arg : "");
      errors = sequences[index].fn(arg);
      printf("sequence %s: %d errors\n", name, errors);
      fflush(stdout);
      return errors;
    }
  }
  printf("sequence %s is not known\n", name);
  return 1;
}
