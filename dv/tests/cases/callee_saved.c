/* Short calls in hot loops that save and restore callee-saved registers */

#include "case.h"

#define ROUNDS 48

static volatile uint64_t side;

/* Use enough values across the inner call that most of s0 to s11 are saved */
__attribute__((noinline)) static uint64_t leaf(uint64_t x, uint64_t y)
{
    side = x ^ y;
    return (x << 3) + (y >> 2) + side;
}

__attribute__((noinline)) static uint64_t middle(uint64_t seed)
{
    uint64_t a = seed + 1, b = seed * 5, c = seed ^ 0x3c3c, d = seed >> 3;
    uint64_t e = seed | 0x81, f = ~seed, g = seed * seed, h = seed - 77;
    uint64_t i = a ^ h, j = b + g, k = c - f;

    uint64_t r = leaf(a, b);
    r = mix(r, leaf(c, d));
    r = mix(r, leaf(e, f));
    return r + a + b + c + d + e + f + g + h + i + j + k;
}

/* The same arithmetic with no call, to check the result */
static uint64_t middle_flat(uint64_t seed)
{
    uint64_t a = seed + 1, b = seed * 5, c = seed ^ 0x3c3c, d = seed >> 3;
    uint64_t e = seed | 0x81, f = ~seed, g = seed * seed, h = seed - 77;
    uint64_t i = a ^ h, j = b + g, k = c - f;

    uint64_t r = (a << 3) + (b >> 2) + (a ^ b);
    r = mix(r, (c << 3) + (d >> 2) + (c ^ d));
    r = mix(r, (e << 3) + (f >> 2) + (e ^ f));
    return r + a + b + c + d + e + f + g + h + i + j + k;
}

/* Vary the stack depth so that frames of different calls share addresses */
__attribute__((noinline)) static uint64_t outer(uint64_t seed, int depth)
{
    volatile uint64_t pad[4];

    pad[0] = seed;
    pad[1] = seed + depth;
    pad[2] = pad[0] ^ pad[1];
    pad[3] = depth;
    if (depth > 0)
        return outer(seed + pad[2], depth - 1) + pad[3];
    return middle(seed);
}

static uint64_t outer_flat(uint64_t seed, int depth)
{
    uint64_t sum = 0;

    for (int n = depth; n > 0; n--) {
        sum += (uint64_t)n;
        seed = seed + (seed ^ (seed + (uint64_t)n));
    }
    return sum + middle_flat(seed);
}

int main(void)
{
    uint64_t state = 0x9e3779b97f4a7c15ul;
    int errors = 0;

    for (int round = 0; round < ROUNDS; round++) {
        uint64_t seed = next_random(&state);
        int depth = round % 4;
        if (outer(seed, depth) != outer_flat(seed, depth))
            errors++;
    }
    return errors;
}
