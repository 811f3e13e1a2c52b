/* Testbench extensions of the register HAL and the sequence registry */
#ifndef CNK_TB_HAL_H
#define CNK_TB_HAL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Register write with explicit byte strobes */
void cnk_tb_write_strobed(uint32_t offset, uint32_t value, uint32_t strobe);

/* Lets the bench run for cycles clock cycles, returns the host's cycle count */
uint64_t cnk_tb_wait(uint32_t cycles);

/* Command for the bench that runs the sequence, returns its answer */
uint32_t cnk_tb_bench(uint32_t code, uint32_t arg);

/* Checks print one line each and return 1 on a mismatch */
int cnk_check(const char *what, uint32_t expected, uint32_t got);
int cnk_check_read(uint32_t offset, const char *name, uint32_t expected);

/* Named sequences return their error count */
typedef int (*cnk_sequence_fn)(const char *arg);
int cnk_sequence_register(const char *name, cnk_sequence_fn fn);
int cnk_sequence_run(const char *name, const char *arg);

#ifdef __cplusplus
}
#endif

#endif
