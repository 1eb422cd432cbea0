/* Deep calls that spill and reload many live values */

#include "case.h"

static volatile uint64_t sink;

/* Keep many values live across a call so the compiler must spill them */
__attribute__((noinline)) static uint64_t churn(uint64_t seed, int depth)
{
    uint64_t a = seed * 3 + 1, b = seed ^ 0x55, c = seed + 7, d = seed << 3;
    uint64_t e = seed >> 1, f = ~seed, g = seed * seed, h = seed | 0x100;
    uint64_t i = a + b, j = c - d, k = e ^ f, l = g + h;
    int8_t small[13];
    int16_t half[7];
    int32_t word[5];

    for (int n = 0; n < 13; n++)
        small[n] = (int8_t)(seed >> n) - 64;
    for (int n = 0; n < 7; n++)
        half[n] = (int16_t)(seed * (n + 1)) - 1000;
    for (int n = 0; n < 5; n++)
        word[n] = (int32_t)(seed ^ (uint64_t)n << 29);

    if (depth > 0)
        sink = churn(seed * 6364136223846793005ul + 1442695040888963407ul, depth - 1);

    uint64_t sum = a + b + c + d + e + f + g + h + i + j + k + l;
    for (int n = 0; n < 13; n++)
        sum = mix(sum, (uint64_t)(int64_t)small[n]);
    for (int n = 0; n < 7; n++)
        sum = mix(sum, (uint64_t)(int64_t)half[n]);
    for (int n = 0; n < 5; n++)
        sum = mix(sum, (uint64_t)(int64_t)word[n]);
    return sum + sink;
}

/* Recompute the same sum without recursion to check the result */
static uint64_t churn_flat(uint64_t seed, int depth)
{
    uint64_t seeds[16];
    uint64_t inner = 0;

    for (int n = 0; n <= depth; n++) {
        seeds[n] = seed;
        seed = seed * 6364136223846793005ul + 1442695040888963407ul;
    }
    for (int n = depth; n >= 0; n--) {
        uint64_t s = seeds[n];
        uint64_t a = s * 3 + 1, b = s ^ 0x55, c = s + 7, d = s << 3;
        uint64_t e = s >> 1, f = ~s, g = s * s, h = s | 0x100;
        uint64_t sum = a + b + c + d + e + f + g + h + (a + b) + (c - d) + (e ^ f) + (g + h);
        for (int m = 0; m < 13; m++)
            sum = mix(sum, (uint64_t)(int64_t)(int8_t)((int8_t)(s >> m) - 64));
        for (int m = 0; m < 7; m++)
            sum = mix(sum, (uint64_t)(int64_t)(int16_t)((int16_t)(s * (m + 1)) - 1000));
        for (int m = 0; m < 5; m++)
            sum = mix(sum, (uint64_t)(int64_t)(int32_t)(s ^ (uint64_t)m << 29));
        inner = (n == depth) ? sum : sum + inner;
    }
    return inner;
}

int main(void)
{
    int errors = 0;

    for (int depth = 0; depth < 6; depth++) {
        sink = 0;
        uint64_t got = churn(0x1234567ul + depth, depth);
        if (got != churn_flat(0x1234567ul + depth, depth))
            errors++;
    }
    return errors;
}
