/* Chinook-SGM driver */
#include "cnk_driver.h"

#include "cnk_regs.h"

static uint32_t field(uint32_t value, uint32_t shift, uint32_t mask) {
  return (value << shift) & mask;
}

/* Staging registers keep their values, but we write them all so that a job
 * never inherits a field from the previous one. */
void cnk_stage(const cnk_job_t *job) {
  uint32_t mode;
  unsigned n;

  cnk_hal_write32(CNK_REG_D_TAG, job->tag);
  cnk_hal_write32(CNK_REG_D_SIZE,
                  field(job->width, CNK_D_SIZE_WIDTH_SHIFT, CNK_D_SIZE_WIDTH_MASK) |
                      field(job->height, CNK_D_SIZE_HEIGHT_SHIFT, CNK_D_SIZE_HEIGHT_MASK));
  cnk_hal_write32(CNK_REG_D_DISP,
                  field(job->dmin, CNK_D_DISP_DMIN_SHIFT, CNK_D_DISP_DMIN_MASK) |
                      field(job->groups, CNK_D_DISP_GROUPS_SHIFT, CNK_D_DISP_GROUPS_MASK) |
                      field(job->default_start, CNK_D_DISP_DEFAULT_START_SHIFT,
                            CNK_D_DISP_DEFAULT_START_MASK));

  mode = field(job->subpix_en, CNK_D_MODE_SUBPIX_EN_SHIFT, CNK_D_MODE_SUBPIX_EN_MASK) |
         field(job->uniq_en, CNK_D_MODE_UNIQ_EN_SHIFT, CNK_D_MODE_UNIQ_EN_MASK) |
         field(job->lr_en, CNK_D_MODE_LR_EN_SHIFT, CNK_D_MODE_LR_EN_MASK) |
         field(job->median_en, CNK_D_MODE_MEDIAN_EN_SHIFT, CNK_D_MODE_MEDIAN_EN_MASK) |
         field(job->conf_en, CNK_D_MODE_CONF_EN_SHIFT, CNK_D_MODE_CONF_EN_MASK) |
         field(job->eight_path, CNK_D_MODE_EIGHT_PATH_SHIFT, CNK_D_MODE_EIGHT_PATH_MASK) |
         field(job->coarse_fine, CNK_D_MODE_COARSE_FINE_SHIFT, CNK_D_MODE_COARSE_FINE_MASK) |
         field(job->uniq_ratio, CNK_D_MODE_UNIQ_RATIO_SHIFT, CNK_D_MODE_UNIQ_RATIO_MASK) |
         field(job->lr_thresh, CNK_D_MODE_LR_THRESH_SHIFT, CNK_D_MODE_LR_THRESH_MASK) |
         field(job->conf_shift, CNK_D_MODE_CONF_SHIFT_SHIFT, CNK_D_MODE_CONF_SHIFT_MASK);
  cnk_hal_write32(CNK_REG_D_MODE, mode);

  cnk_hal_write32(CNK_REG_D_COST,
                  field(job->weight_census, CNK_D_COST_WC_SHIFT, CNK_D_COST_WC_MASK) |
                      field(job->weight_sad, CNK_D_COST_WS_SHIFT, CNK_D_COST_WS_MASK) |
                      field(job->cost_shift, CNK_D_COST_SHIFT_SHIFT, CNK_D_COST_SHIFT_MASK));
  cnk_hal_write32(CNK_REG_D_P1, job->p1);
  for (n = 0; n < CNK_P2_ENTRIES / 4u; n++) {
    uint32_t value = 0;
    unsigned b;
    for (b = 0; b < 4u; b++) {
      value |= (uint32_t)job->p2[4u * n + b] << CNK_D_P2_ENTRY_SHIFT(b);
    }
    cnk_hal_write32(CNK_REG_D_P2(n), value);
  }

  cnk_hal_write32(CNK_REG_D_LEFT_BASE, job->left_base);
  cnk_hal_write32(CNK_REG_D_LEFT_STRIDE, job->left_stride);
  cnk_hal_write32(CNK_REG_D_RIGHT_BASE, job->right_base);
  cnk_hal_write32(CNK_REG_D_RIGHT_STRIDE, job->right_stride);
  cnk_hal_write32(CNK_REG_D_LMESH_BASE, job->lmesh_base);
  cnk_hal_write32(CNK_REG_D_LMESH_STRIDE, job->lmesh_stride);
  cnk_hal_write32(CNK_REG_D_RMESH_BASE, job->rmesh_base);
  cnk_hal_write32(CNK_REG_D_RMESH_STRIDE, job->rmesh_stride);
  cnk_hal_write32(CNK_REG_D_MAP_BASE, job->map_base);
  cnk_hal_write32(CNK_REG_D_MAP_STRIDE, job->map_stride);
  cnk_hal_write32(CNK_REG_D_HIST_BASE, job->hist_base);
  cnk_hal_write32(CNK_REG_D_WATCHDOG, job->watchdog);
  cnk_hal_write32(CNK_REG_D_SCRATCH_BASE, job->scratch_base);
  cnk_hal_write32(CNK_REG_D_SCRATCH_STRIDE, job->scratch_stride);
}

/* Pushes the staged descriptor, -1 when the queue was full */
int cnk_push(void) {
  cnk_hal_write32(CNK_REG_D_PUSH, 1u);
  return cnk_hal_last_error() ? -1 : 0;
}

int cnk_submit(const cnk_job_t *job) {
  cnk_stage(job);
  return cnk_push();
}

int cnk_status_pending(void) {
  uint32_t status = cnk_hal_read32(CNK_REG_STATUS);
  return (int)((status & CNK_STATUS_STAT_COUNT_MASK) >> CNK_STATUS_STAT_COUNT_SHIFT);
}

void cnk_decode_status(uint32_t word, cnk_status_t *status) {
  status->word = word;
  status->tag = (uint8_t)((word & CNK_S_WORD_TAG_MASK) >> CNK_S_WORD_TAG_SHIFT);
  status->cause = (uint8_t)((word & CNK_S_WORD_CAUSE_MASK) >> CNK_S_WORD_CAUSE_SHIFT);
  status->corrupt = (uint8_t)((word & CNK_S_WORD_CORRUPT_MASK) >> CNK_S_WORD_CORRUPT_SHIFT);
  status->aborted = (uint8_t)((word & CNK_S_WORD_ABORTED_MASK) >> CNK_S_WORD_ABORTED_SHIFT);
  status->rec_mismatch =
      (uint8_t)((word & CNK_S_WORD_REC_MISMATCH_MASK) >> CNK_S_WORD_REC_MISMATCH_SHIFT);
  status->eight_path = (uint8_t)((word & CNK_S_WORD_EIGHT_PATH_MASK) >> CNK_S_WORD_EIGHT_PATH_SHIFT);
  status->coarse_fine =
      (uint8_t)((word & CNK_S_WORD_COARSE_FINE_MASK) >> CNK_S_WORD_COARSE_FINE_SHIFT);
  status->guide_mismatch =
      (uint8_t)((word & CNK_S_WORD_GUIDE_MISMATCH_MASK) >> CNK_S_WORD_GUIDE_MISMATCH_SHIFT);
}

/* Reads the head entry and pops it, -1 when the queue is empty */
int cnk_pop_status(cnk_status_t *status) {
  uint32_t word = cnk_hal_read32(CNK_REG_S_WORD);

  if ((word & CNK_S_WORD_VALID_MASK) == 0u) {
    return -1;
  }
  cnk_decode_status(word, status);
  status->err_addr = cnk_hal_read32(CNK_REG_S_ERR_ADDR);
  status->crc_left = cnk_hal_read32(CNK_REG_S_CRC_LEFT);
  status->crc_right = cnk_hal_read32(CNK_REG_S_CRC_RIGHT);
  status->crc_map = cnk_hal_read32(CNK_REG_S_CRC_MAP);
  status->cycles = cnk_hal_read32(CNK_REG_S_CYCLES);
  cnk_hal_write32(CNK_REG_S_POP, 1u);
  return cnk_hal_last_error() ? -1 : 0;
}

void cnk_abort(uint8_t tag) {
  cnk_hal_write32(CNK_REG_ABORT, tag);
}

void cnk_stop(int on) {
  cnk_hal_write32(CNK_REG_CTRL, on ? CNK_CTRL_STOP_MASK : 0u);
}

int cnk_idle(void) {
  return (cnk_hal_read32(CNK_REG_STATUS) & CNK_STATUS_IDLE_MASK) != 0u;
}

int cnk_halted(void) {
  return (cnk_hal_read32(CNK_REG_STATUS) & CNK_STATUS_HALTED_MASK) != 0u;
}

int cnk_desc_count(void) {
  uint32_t status = cnk_hal_read32(CNK_REG_STATUS);
  return (int)((status & CNK_STATUS_DESC_COUNT_MASK) >> CNK_STATUS_DESC_COUNT_SHIFT);
}

/* Returns 1 and fills log when an entry is held */
int cnk_error_log_read(cnk_error_log_t *log) {
  uint32_t cause = cnk_hal_read32(CNK_REG_ERR_CAUSE);

  log->valid = (cause & CNK_ERR_CAUSE_VALID_MASK) != 0u;
  log->cause = (uint8_t)((cause & CNK_ERR_CAUSE_CAUSE_MASK) >> CNK_ERR_CAUSE_CAUSE_SHIFT);
  log->tag = (uint8_t)((cause & CNK_ERR_CAUSE_TAG_MASK) >> CNK_ERR_CAUSE_TAG_SHIFT);
  log->addr = cnk_hal_read32(CNK_REG_ERR_ADDR);
  return log->valid;
}

void cnk_error_log_clear(void) {
  cnk_hal_write32(CNK_REG_ERR_CLEAR, CNK_ERR_CLEAR_CLEAR_MASK);
}

uint16_t cnk_ecc_corrected(unsigned source) {
  return (uint16_t)(cnk_hal_read32(CNK_REG_ECC_CORR(source)) & CNK_ECC_COUNT_MASK);
}

uint16_t cnk_ecc_uncorrectable(unsigned source) {
  return (uint16_t)(cnk_hal_read32(CNK_REG_ECC_UNCORR(source)) & CNK_ECC_COUNT_MASK);
}

void cnk_ecc_clear(void) {
  cnk_hal_write32(CNK_REG_ECC_CLEAR, CNK_ECC_CLEAR_CLEAR_MASK);
}

uint32_t cnk_irq_status(void) {
  return cnk_hal_read32(CNK_REG_IRQ_STATUS);
}

void cnk_irq_enable(uint32_t mask) {
  cnk_hal_write32(CNK_REG_IRQ_ENABLE, mask & CNK_IRQ_ALL_MASK);
}

void cnk_irq_clear(uint32_t mask) {
  cnk_hal_write32(CNK_REG_IRQ_STATUS, mask & CNK_IRQ_ALL_MASK);
}
