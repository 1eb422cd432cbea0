/* Counters, flags and bounds kept with AMOs of both widths */

#include "case.h"

#define ROUNDS 40

static uint64_t hits;
static uint32_t hits_w;
static uint64_t mask;
static uint32_t flags_w;
static int64_t low = 1000;
static int64_t high = -1000;
static uint32_t umin_w = 0xffffffffu;
static uint64_t umax;
static int32_t smin_w = 0x7fffffff;
static uint64_t last;

#define AMO(op, where, value) ({ uint64_t old_; \
    __asm__ volatile(op " %0, %2, (%1)" : "=r"(old_) : "r"(where), "r"(value) : "memory"); old_; })

int main(void)
{
    uint64_t state = 0x2545f4914f6cdd1dul;
    uint64_t sum = 0;
    int errors = 0;

    for (int n = 0; n < ROUNDS; n++) {
        uint64_t value = next_random(&state);
        int64_t signed_value = (int64_t)(value % 4000) - 2000;

        /* Count with adds and check each old value */
        if (AMO("amoadd.d", &hits, 1) != (uint64_t)n)
            errors++;
        if ((uint32_t)AMO("amoadd.w.aq", &hits_w, 0xffffffffu) != (uint32_t)-n)
            errors++;

        /* Set, toggle and clear bits */
        AMO("amoor.d", &mask, 1ul << (value & 63));
        AMO("amoxor.w.rl", &flags_w, (uint32_t)value);
        if (n % 5 == 4)
            AMO("amoand.w.aqrl", &flags_w, 0x0f0f0f0fu);

        /* Track bounds, signed and unsigned */
        AMO("amomin.d", &low, signed_value);
        AMO("amomax.d", &high, signed_value);
        AMO("amominu.w", &umin_w, (uint32_t)value);
        AMO("amomaxu.d", &umax, value);
        AMO("amomin.w", &smin_w, (int32_t)signed_value);

        /* Hand the last value over with a swap */
        uint64_t previous = AMO("amoswap.d", &last, value);
        sum = mix(sum, previous);
    }

    /* Check the bounds with plain loads */
    if (hits != ROUNDS || hits_w != (uint32_t)-ROUNDS)
        errors++;
    if (low > high || low < -2000 || high > 1999 || smin_w != (int32_t)low)
        errors++;
    if (umax == 0 || mask == 0)
        errors++;
    return errors + (sum == 0);
}
