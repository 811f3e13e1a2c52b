/* Register HAL over a one-entry mailbox between a C sequence thread and the
 * SystemVerilog APB host. Exactly one side runs at a time: the C thread posts a
 * request and sleeps, the simulator performs it and hands the turn back. */
#include <pthread.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cnk_driver.h"
#include "cnk_tb_hal.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Imported by cnk_apb_host and the benches */
int cnk_hal_start(const char *name, const char *arg);
int cnk_hal_poll(int *kind, int *addr, int *data, int *strobe);
void cnk_hal_complete(int rdata, int slverr, long long cycle);
int cnk_hal_bench_poll(int *code, int *arg);
void cnk_hal_bench_complete(int result);
int cnk_hal_finish(void);

#ifdef __cplusplus
}
#endif

enum { KIND_READ = 1, KIND_WRITE = 2, KIND_WAIT = 3, KIND_BENCH = 4 };
enum { TURN_SV = 0, TURN_C = 1 };

static pthread_mutex_t hal_lock = PTHREAD_MUTEX_INITIALIZER;
static pthread_cond_t hal_cond = PTHREAD_COND_INITIALIZER;
static int hal_turn = TURN_SV;
static int hal_running;
static int hal_finished;
static int hal_errors;
static pthread_t hal_thread;
static char hal_name[128];
static char hal_arg[1024];

/* Mailbox */
static int hal_pending;
static int hal_kind;
static uint32_t hal_addr;
static uint32_t hal_data;
static uint32_t hal_strobe;
static uint32_t hal_rdata;
static int hal_slverr;
static uint64_t hal_cycle;

/* Gives the turn to the other side and sleeps until it comes back */
static void hand_over(int to) {
  int mine = (to == TURN_SV) ? TURN_C : TURN_SV;

  pthread_mutex_lock(&hal_lock);
  hal_turn = to;
  pthread_cond_broadcast(&hal_cond);
  while (hal_turn != mine) {
    pthread_cond_wait(&hal_cond, &hal_lock);
  }
  pthread_mutex_unlock(&hal_lock);
}

static void post(int kind, uint32_t addr, uint32_t data, uint32_t strobe) {
  if (!hal_running) {
    fprintf(stderr, "cnk_dpi_hal: register access outside a running sequence\n");
    abort();
  }
  hal_kind = kind;
  hal_addr = addr;
  hal_data = data;
  hal_strobe = strobe;
  hal_pending = 1;
  hand_over(TURN_SV);
}

/* HAL for the driver */
uint32_t cnk_hal_read32(uint32_t offset) {
  post(KIND_READ, offset, 0u, 0u);
  return hal_rdata;
}

void cnk_hal_write32(uint32_t offset, uint32_t value) {
  post(KIND_WRITE, offset, value, 0xFu);
}

int cnk_hal_last_error(void) {
  return hal_slverr;
}

/* Testbench extensions */
void cnk_tb_write_strobed(uint32_t offset, uint32_t value, uint32_t strobe) {
  post(KIND_WRITE, offset, value, strobe & 0xFu);
}

uint64_t cnk_tb_wait(uint32_t cycles) {
  post(KIND_WAIT, 0u, cycles, 0u);
  return hal_cycle;
}

uint32_t cnk_tb_bench(uint32_t code, uint32_t arg) {
  post(KIND_BENCH, code, arg, 0u);
  return hal_rdata;
}

static void *sequence_main(void *unused) {
  int errors;

  (void)unused;
  pthread_mutex_lock(&hal_lock);
  while (hal_turn != TURN_C) {
    pthread_cond_wait(&hal_cond, &hal_lock);
  }
  pthread_mutex_unlock(&hal_lock);

  errors = cnk_sequence_run(hal_name, hal_arg);
  fflush(stdout);

  pthread_mutex_lock(&hal_lock);
  hal_errors = errors;
  hal_finished = 1;
  hal_turn = TURN_SV;
  pthread_cond_broadcast(&hal_cond);
  pthread_mutex_unlock(&hal_lock);
  return NULL;
}

/* Simulator side */
int cnk_hal_start(const char *name, const char *arg) {
  if (hal_running) {
    return -1;
  }
  snprintf(hal_name, sizeof hal_name, "%s", name);
  snprintf(hal_arg, sizeof hal_arg, "%s", arg);
  hal_finished = 0;
  hal_pending = 0;
  hal_errors = 0;
  hal_slverr = 0;
  hal_turn = TURN_SV;
  if (pthread_create(&hal_thread, NULL, sequence_main, NULL) != 0) {
    return -1;
  }
  hal_running = 1;
  hand_over(TURN_C);
  return 0;
}

/* 1 with a bus or wait request, 0 with nothing for the host, -1 when done */
int cnk_hal_poll(int *kind, int *addr, int *data, int *strobe) {
  if (!hal_running || hal_finished) {
    return -1;
  }
  if (!hal_pending || hal_kind == KIND_BENCH) {
    return 0;
  }
  *kind = hal_kind;
  *addr = (int)hal_addr;
  *data = (int)hal_data;
  *strobe = (int)hal_strobe;
  return 1;
}

void cnk_hal_complete(int rdata, int slverr, long long cycle) {
  hal_rdata = (uint32_t)rdata;
  if (hal_kind != KIND_WAIT) {
    hal_slverr = slverr;
  }
  hal_cycle = (uint64_t)cycle;
  hal_pending = 0;
  hand_over(TURN_C);
}

int cnk_hal_bench_poll(int *code, int *arg) {
  if (!hal_running || hal_finished || !hal_pending || hal_kind != KIND_BENCH) {
    return 0;
  }
  *code = (int)hal_addr;
  *arg = (int)hal_data;
  return 1;
}

void cnk_hal_bench_complete(int result) {
  hal_rdata = (uint32_t)result;
  hal_pending = 0;
  hand_over(TURN_C);
}

/* Error count of the finished sequence */
int cnk_hal_finish(void) {
  if (!hal_running || !hal_finished) {
    return 1;
  }
  pthread_join(hal_thread, NULL);
  hal_running = 0;
  return hal_errors;
}
