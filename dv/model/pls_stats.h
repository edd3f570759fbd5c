#ifndef PLS_STATS_H
#define PLS_STATS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* STATISTICS REGISTERS, byte addresses */
#define PLS_STATS_CONTROL 0x800
#define PLS_STATS_SEQUENCE 0x804
#define PLS_STATS_COUNT 0x808
#define PLS_STATS_MIN 0x80C
#define PLS_STATS_MAX 0x810
#define PLS_STATS_SUM 0x814
#define PLS_STATS_MEAN 0x818
#define PLS_STATS_RAW_BER 0x81C
#define PLS_STATS_HIST_BASE 0x840
#define PLS_STATS_BINS 16
#define PLS_STATS_CONTROL_RESET 0x00000A02
#define PLS_STATS_CODEWORD_COLUMNS 146

/* STATISTICS REFERENCE
 * One instance, kept in the order in which the block counts codewords. */
void pls_stats_reset(void);                 /* block reset */
void pls_stats_control(int value);          /* STATS_CONTROL write, empties the running interval */
int pls_stats_count(int weight);            /* one counted 4 KiB codeword, 1 when it closed an interval */
int pls_stats_count_format(int weight, int format); /* a 2 KiB codeword adds its weight twice to the BER sum */
int pls_stats_read(int address);            /* register value at a byte address of the statistics space */
int pls_stats_running_count(void);          /* codewords in the running interval */
void pls_stats_save(void);                  /* keep the whole state, to try an order of events */
void pls_stats_restore(void);               /* go back to the kept state */
void pls_stats_set_z(int z);                /* circulant size of the build, 256 until set */

/* DERIVED FIGURES
 * Exact quotients rounded down, held at 0xFFFFFFFF when they do not fit, 0 for a count of 0. */
unsigned pls_stats_mean(unsigned sum, unsigned count);
unsigned pls_stats_raw_ber(unsigned raw_sum, unsigned count, int z); /* raw_sum counts 2 KiB codewords twice */

/* CODEWORDS COUNTED BY THE LADDER
 * Corrected bits of read `index` of the last pls_policy_run when its codeword passed the release
 * check and was used (released or added to the accumulator), else -1. */
int pls_policy_get_read_flips(int index);

#ifdef __cplusplus
}
#endif

#endif
