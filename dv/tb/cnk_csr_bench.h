/* Stand-in job behaviour of the csr bench, coded in the descriptor's P2 table */
#ifndef CNK_CSR_BENCH_H
#define CNK_CSR_BENCH_H

#include <stdint.h>

#include "cnk_driver.h"

/* P2 bytes */
#define CSR_P2_RUN_LO 0
#define CSR_P2_RUN_HI 1
#define CSR_P2_MODE 2
#define CSR_P2_EVENT_LO 3
#define CSR_P2_EVENT_HI 4
#define CSR_P2_DRAIN 5
#define CSR_P2_MEET 6
#define CSR_P2_EIGHT 7
#define CSR_P2_ADDR 8
#define CSR_P2_SECOND_ERROR 12
#define CSR_P2_ECC_SOURCE 13
#define CSR_P2_ECC_CORR 14
#define CSR_P2_ECC_UNCORR 15

/* Modes */
#define CSR_MODE_NORMAL 0
#define CSR_MODE_RD_SLVERR 1
#define CSR_MODE_RD_DECERR 2
#define CSR_MODE_WR_SLVERR 3
#define CSR_MODE_WR_DECERR 4
#define CSR_MODE_HANG 5
#define CSR_MODE_STUCK 6
#define CSR_MODE_MEET_ABORT 7
#define CSR_MODE_ECC 8

/* Eight-path options in CSR_P2_EIGHT: record mismatch, the pass of the event
 * or hang, and a switch 16 times the drain that an abort or a release ends */
#define CSR_EIGHT_REC_MISMATCH 0x01u
#define CSR_EIGHT_PASS_SHIFT 1
#define CSR_EIGHT_LONG_SWITCH 0x08u
#define CSR_PASS_FORWARD 0u
#define CSR_PASS_REVERSE 1u
#define CSR_PASS_SWITCH 2u

/* Where the last job ended */
#define CSR_END_REVERSE 1u
#define CSR_END_SWITCH 2u
#define CSR_END_FORWARD 3u

/* Meet offsets */
#define CSR_MEET_SETUP 0xFF
#define CSR_MEET_ACCESS 0
#define CSR_MEET_AFTER 1
#define CSR_MEET_COMMAND 2

/* Bench commands */
#define CSR_CMD_RESET 1
#define CSR_CMD_IRQ 2
#define CSR_CMD_CYCLE 3
#define CSR_CMD_RESET_ACCESS 4
#define CSR_CMD_ABORT_AT_PUSH 5
#define CSR_CMD_ABORT_AT_POP 6
#define CSR_CMD_PUSHES 7
#define CSR_CMD_RELEASE 8
#define CSR_CMD_END_PHASE 9

/* Bench sequences */
int csr_seq_stop(const char *arg);
int csr_seq_irq_errlog(const char *arg);
int csr_seq_abort(const char *arg);
int csr_seq_watchdog(const char *arg);
int csr_seq_drain_timeout(const char *arg);
int csr_seq_reset(const char *arg);
int csr_seq_queue_jobs(const char *arg);
int csr_seq_two_pass(const char *arg);
int csr_seq_drain_timeout_two_pass(const char *arg);

#endif
