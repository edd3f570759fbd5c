#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "pls_model_internal.h"

/* Sense s reads at offset + d(s) * SOFT_DELTA. */
static const int sense_step[PLS_MODEL_SENSES] = {0, -1, 1, -2, 2, -3, 3};

int pls_sense_offset(int sense, int centre, int soft_delta)
{
    int value = centre + sense_step[sense] * soft_delta;
    return value > 127 ? 127 : (value < -128 ? -128 : value);
}

/* BINS */
void pls_bins_build(const pls_code *code, pls_binset *b)
{
    int c, j, s;
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < code->z; j++) {
            int count = 0;
            for (s = 0; s < PLS_MODEL_SENSES; s++)
                count += pls_word_bit(&b->sense[s], c, j);
            b->bin[c][j] = (uint8_t)count;
        }
}

void pls_bins_hard(const pls_code *code, pls_binset *b, const pls_word *w)
{
    int s, c, j;
    for (s = 0; s < PLS_MODEL_SENSES; s++)
        b->sense[s] = *w;
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < code->z; j++)
            b->bin[c][j] = (uint8_t)(pls_word_bit(w, c, j) ? 7 : 0);
}

/* TWO-LEVEL GAUSSIAN CHANNEL
 * Bit 0 sits at +32 DAC steps and bit 1 at -32, and a sense reads 1 below its
 * threshold, so the centre read has exactly the requested raw BER. */
#define TWO_LEVEL_MEAN 32.0

static double q_function(double x)
{
    return 0.5 * erfc(x / sqrt(2.0));
}

double pls_soft_sigma(double raw_ber)
{
    double low = 0.0, high = 40.0;
    int i;
    for (i = 0; i < 200; i++) {
        double mid = 0.5 * (low + high);
        if (q_function(mid) > raw_ber)
            low = mid;
        else
            high = mid;
    }
    return TWO_LEVEL_MEAN / (0.5 * (low + high));
}

double pls_hard_llr(double raw_ber)
{
    return log((1.0 - raw_ber) / raw_ber);
}

void pls_soft_llr_table(double raw_ber, int soft_delta, double llr[8])
{
    double sigma = pls_soft_sigma(raw_ber);
    double threshold[9];
    int i, b;
    threshold[0] = -1e9;
    for (i = 1; i <= 7; i++)
        threshold[i] = (double)((i - 4) * soft_delta);
    threshold[8] = 1e9;
    for (b = 0; b < 8; b++) {
        double low = threshold[7 - b], high = threshold[8 - b];
        double p0 = q_function((low - TWO_LEVEL_MEAN) / sigma) - q_function((high - TWO_LEVEL_MEAN) / sigma);
        double p1 = q_function((low + TWO_LEVEL_MEAN) / sigma) - q_function((high + TWO_LEVEL_MEAN) / sigma);
        if (p0 < 1e-300)
            p0 = 1e-300;
        if (p1 < 1e-300)
            p1 = 1e-300;
        llr[b] = log(p0 / p1);
        if (soft_delta == 0)
            llr[b] = b < 4 ? pls_hard_llr(raw_ber) : -pls_hard_llr(raw_ber);
    }
}

void pls_bins_soft(const pls_code *code, pls_binset *b, const pls_word *w, double raw_ber, int soft_delta,
                   pls_rng *rng)
{
    double sigma = pls_soft_sigma(raw_ber);
    int c, j, s;
    memset(b->sense, 0, sizeof b->sense);
    for (c = 0; c < code->cols; c++)
        for (j = 0; j < code->z; j++) {
            double voltage = (pls_word_bit(w, c, j) ? -TWO_LEVEL_MEAN : TWO_LEVEL_MEAN) + sigma * pls_rng_gauss(rng);
            int count = 0;
            for (s = 0; s < PLS_MODEL_SENSES; s++)
                if (voltage < (double)pls_sense_offset(s, 0, soft_delta)) {
                    b->sense[s].col[c][j >> 6] |= 1ull << (j & 63);
                    count++;
                }
            b->bin[c][j] = (uint8_t)count;
        }
}
