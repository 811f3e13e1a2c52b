/* Chinook-SGM driver over a two-function register HAL */
#ifndef CNK_DRIVER_H
#define CNK_DRIVER_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Provided by the platform */
uint32_t cnk_hal_read32(uint32_t offset);
void cnk_hal_write32(uint32_t offset, uint32_t value);
int cnk_hal_last_error(void);

typedef struct cnk_job {
  uint8_t tag;
  uint16_t width;
  uint16_t height;
  uint8_t dmin;
  uint8_t groups;
  uint8_t subpix_en;
  uint8_t uniq_en;
  uint8_t lr_en;
  uint8_t median_en;
  uint8_t conf_en;
  uint8_t eight_path;
  uint8_t coarse_fine;
  uint8_t default_start;
  uint8_t uniq_ratio;
  uint8_t lr_thresh;
  uint8_t conf_shift;
  uint8_t weight_census;
  uint8_t weight_sad;
  uint8_t cost_shift;
  uint8_t p1;
  uint8_t p2[16];
  uint32_t left_base;
  uint32_t left_stride;
  uint32_t right_base;
  uint32_t right_stride;
  uint32_t lmesh_base;
  uint32_t lmesh_stride;
  uint32_t rmesh_base;
  uint32_t rmesh_stride;
  uint32_t map_base;
  uint32_t map_stride;
  uint32_t hist_base;
  uint32_t watchdog;
  uint32_t scratch_base;
  uint32_t scratch_stride;
} cnk_job_t;

typedef struct cnk_status {
  uint32_t word;
  uint8_t tag;
  uint8_t cause;
  uint8_t corrupt;
  uint8_t aborted;
  uint8_t rec_mismatch;
  uint8_t eight_path;
  uint8_t coarse_fine;
  uint8_t guide_mismatch;
  uint32_t err_addr;
  uint32_t crc_left;
  uint32_t crc_right;
  uint32_t crc_map;
  uint32_t cycles;
} cnk_status_t;

typedef struct cnk_error_log {
  int valid;
  uint8_t cause;
  uint8_t tag;
  uint32_t addr;
} cnk_error_log_t;

/* Jobs and statuses */
void cnk_stage(const cnk_job_t *job);
int cnk_push(void);
int cnk_submit(const cnk_job_t *job);
int cnk_status_pending(void);
int cnk_pop_status(cnk_status_t *status);
void cnk_decode_status(uint32_t word, cnk_status_t *status);

/* Engine control and state */
void cnk_abort(uint8_t tag);
void cnk_stop(int on);
int cnk_idle(void);
int cnk_halted(void);
int cnk_desc_count(void);

/* Error log */
int cnk_error_log_read(cnk_error_log_t *log);
void cnk_error_log_clear(void);

/* ECC counters */
uint16_t cnk_ecc_corrected(unsigned source);
uint16_t cnk_ecc_uncorrectable(unsigned source);
void cnk_ecc_clear(void);

/* Interrupts */
uint32_t cnk_irq_status(void);
void cnk_irq_enable(uint32_t mask);
void cnk_irq_clear(uint32_t mask);

#ifdef __cplusplus
}
#endif

#endif
