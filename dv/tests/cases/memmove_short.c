/* Byte and word moves between overlapping buffers a few bytes apart */

#include "case.h"

#define BYTES 256

static uint8_t area[BYTES + 64] __attribute__((aligned(64)));
static uint8_t shadow[BYTES + 64] __attribute__((aligned(64)));

static void fill(uint64_t seed)
{
    for (int n = 0; n < BYTES + 64; n++) {
        seed = seed * 6364136223846793005ul + 1;
        area[n] = shadow[n] = (uint8_t)(seed >> 56);
    }
}

/* Move forward one byte at a time, so each load may read the previous store */
__attribute__((noinline)) static void move_bytes(uint8_t *dst, const uint8_t *src, int n)
{
    for (int k = 0; k < n; k++)
        dst[k] = src[k];
}

/* Move with 4-byte accesses at any alignment */
__attribute__((noinline)) static void move_words(uint8_t *dst, const uint8_t *src, int n)
{
    for (int k = 0; k + 4 <= n; k += 4)
        *(uint32_t *)(dst + k) = *(const uint32_t *)(src + k);
}

/* The same moves on the shadow copy with a temporary buffer */
static void model_bytes(int dst, int src, int n)
{
    for (int k = 0; k < n; k++)
        shadow[dst + k] = shadow[src + k];
}

static void model_words(int dst, int src, int n)
{
    uint8_t word[4];

    for (int k = 0; k + 4 <= n; k += 4) {
        for (int b = 0; b < 4; b++)
            word[b] = shadow[src + k + b];
        for (int b = 0; b < 4; b++)
            shadow[dst + k + b] = word[b];
    }
}

int main(void)
{
    uint64_t state = 0x5851f42d4c957f2dul;
    int errors = 0;

    fill(state);
    for (int round = 0; round < 40; round++) {
        int distance = 1 + (int)(next_random(&state) % 12);
        int src = (int)(next_random(&state) % 64);
        int n = 32 + (int)(next_random(&state) % 64);
        if (round & 1) {
            move_words(area + src + distance, area + src, n);
            model_words(src + distance, src, n);
        } else {
            move_bytes(area + src + distance, area + src, n);
            model_bytes(src + distance, src, n);
        }
    }
    for (int n = 0; n < BYTES + 64; n++)
        if (area[n] != shadow[n])
            errors++;
    return errors;
}
