#include <string.h>

#include "pls_model.h"
#include "pls_stats.h"

#define SATURATED 0xFFFFFFFFu
#define WEIGHT_MASK 0xFFFFu

typedef struct {
    uint32_t count;
    uint32_t sum;
    uint32_t raw_sum; /* a 2 KiB codeword adds its weight twice */
    uint32_t least;
    uint32_t greatest;
    uint32_t hist[PLS_STATS_BINS];
} interval_figures;

static interval_figures running;
static interval_figures snapshot;
static uint32_t sequence;
static int bin_shift;
static int interval_shift;
static int circulant = 256;

typedef struct {
    interval_figures running;
    interval_figures snapshot;
    uint32_t sequence;
    int bin_shift;
    int interval_shift;
} stats_state;

static stats_state saved;

static uint32_t add_saturating(uint32_t a, uint32_t b)
{
    uint64_t total = (uint64_t)a + b;
    return total > SATURATED ? SATURATED : (uint32_t)total;
}

/* DERIVED FIGURES */
static uint32_t quotient_saturating(unsigned __int128 numerator, unsigned __int128 denominator)
{
    unsigned __int128 quotient;
    if (denominator == 0)
        return 0;
    quotient = numerator / denominator;
    return quotient > SATURATED ? SATURATED : (uint32_t)quotient;
}

unsigned pls_stats_mean(unsigned sum, unsigned count)
{
    return quotient_saturating((unsigned __int128)sum << 8, count);
}

unsigned pls_stats_raw_ber(unsigned raw_sum, unsigned count, int z)
{
    return quotient_saturating((unsigned __int128)raw_sum << 32,
                               (unsigned __int128)count * PLS_STATS_CODEWORD_COLUMNS * (unsigned)z);
}

void pls_stats_set_z(int z)
{
    circulant = z;
}

void pls_stats_reset(void)
{
    memset(&running, 0, sizeof running);
    memset(&snapshot, 0, sizeof snapshot);
    sequence = 0;
    bin_shift = PLS_STATS_CONTROL_RESET & 0xF;
    interval_shift = (PLS_STATS_CONTROL_RESET >> 8) & 0x1F;
}

void pls_stats_control(int value)
{
    bin_shift = value & 0xF;
    interval_shift = (value >> 8) & 0x1F;
    memset(&running, 0, sizeof running);
}

int pls_stats_count(int weight)
{
    return pls_stats_count_format(weight, 0);
}

int pls_stats_count_format(int weight, int format)
{
    uint32_t w = (uint32_t)weight & WEIGHT_MASK;
    uint32_t bin = w >> bin_shift;
    if (bin > PLS_STATS_BINS - 1)
        bin = PLS_STATS_BINS - 1;

    if (running.count == 0) {
        running.least = w;
        running.greatest = w;
    } else {
        if (w < running.least)
            running.least = w;
        if (w > running.greatest)
            running.greatest = w;
    }
    running.count = add_saturating(running.count, 1);
    running.sum = add_saturating(running.sum, w);
    running.raw_sum = add_saturating(running.raw_sum, format == PLS_FMT_2K ? 2 * w : w);
    running.hist[bin] = add_saturating(running.hist[bin], 1);

    if ((uint64_t)running.count == (1ull << interval_shift)) {
        snapshot = running;
        sequence++;
        memset(&running, 0, sizeof running);
        return 1;
    }
    return 0;
}

int pls_stats_read(int address)
{
    int offset = address & 0xFFC;
    if (offset >= PLS_STATS_HIST_BASE && offset < PLS_STATS_HIST_BASE + 4 * PLS_STATS_BINS)
        return (int)snapshot.hist[(offset - PLS_STATS_HIST_BASE) / 4];
    switch (offset) {
    case PLS_STATS_CONTROL:
        return (interval_shift << 8) | bin_shift;
    case PLS_STATS_SEQUENCE:
        return (int)sequence;
    case PLS_STATS_COUNT:
        return (int)snapshot.count;
    case PLS_STATS_MIN:
        return (int)snapshot.least;
    case PLS_STATS_MAX:
        return (int)snapshot.greatest;
    case PLS_STATS_SUM:
        return (int)snapshot.sum;
    case PLS_STATS_MEAN:
        return (int)pls_stats_mean(snapshot.sum, snapshot.count);
    case PLS_STATS_RAW_BER:
        return (int)pls_stats_raw_ber(snapshot.raw_sum, snapshot.count, circulant);
    default:
        return 0;
    }
}

int pls_stats_running_count(void)
{
    return (int)running.count;
}

void pls_stats_save(void)
{
    saved.running = running;
    saved.snapshot = snapshot;
    saved.sequence = sequence;
    saved.bin_shift = bin_shift;
    saved.interval_shift = interval_shift;
}

void pls_stats_restore(void)
{
    running = saved.running;
    snapshot = saved.snapshot;
    sequence = saved.sequence;
    bin_shift = saved.bin_shift;
    interval_shift = saved.interval_shift;
}
