/* Byte histograms with repeated bins and two counters updated per element */

#include "case.h"

#define SAMPLES 640
#define BINS 32

static uint8_t samples[SAMPLES];
static uint32_t counts[BINS];
static uint32_t pairs[BINS];
static uint64_t sums[BINS];

static void make_samples(uint64_t seed)
{
    for (int n = 0; n < SAMPLES; n++) {
        uint64_t r = next_random(&seed);

        /* Runs of one bin give true aliases between neighbouring updates */
        if ((r & 7) < 3 && n > 0)
            samples[n] = samples[n - 1];
        else
            samples[n] = (uint8_t)(r >> 17) % BINS;
    }
}

__attribute__((noinline)) static void count_single(void)
{
    for (int n = 0; n < SAMPLES; n++) {
        counts[samples[n]]++;
        sums[samples[n]] += (uint64_t)n;
    }
}

/* Two stores of one kind per element: the bin of this sample and the bin of the next */
__attribute__((noinline)) static void count_pairs(void)
{
    for (int n = 0; n + 1 < SAMPLES; n++) {
        pairs[samples[n]]++;
        pairs[samples[n + 1]] += 2;
    }
}

int main(void)
{
    uint32_t expect[BINS];
    uint32_t expect_pairs[BINS];
    int errors = 0;

    make_samples(0xda942042e4dd58b5ul);
    for (int b = 0; b < BINS; b++)
        expect[b] = expect_pairs[b] = 0;
    for (int n = 0; n < SAMPLES; n++)
        expect[samples[n]]++;
    for (int n = 0; n + 1 < SAMPLES; n++) {
        expect_pairs[samples[n]]++;
        expect_pairs[samples[n + 1]] += 2;
    }
    count_single();
    count_pairs();
    for (int b = 0; b < BINS; b++) {
        if (counts[b] != expect[b] || pairs[b] != expect_pairs[b])
            errors++;
    }
    return errors;
}
