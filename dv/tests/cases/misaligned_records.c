/* Packed records at odd offsets, across word, line and page boundaries */

#include "case.h"

struct __attribute__((packed)) record {
    uint8_t kind;
    uint64_t stamp;
    int16_t delta;
    uint32_t count;
    int32_t level;
    uint16_t code;
    int64_t total;
};

#define RECORDS 40

/* Place the records so that some of them straddle the page boundary */
static uint8_t area[8192] __attribute__((aligned(4096)));

static struct record *slot(int n)
{
    return (struct record *)(area + 4096 - 11 * 31 + n * 31);
}

int main(void)
{
    uint64_t state = 0x9e3779b97f4a7c15ul;
    uint64_t expected[RECORDS];
    int errors = 0;

    /* Write every field through unaligned stores */
    for (int n = 0; n < RECORDS; n++) {
        struct record *r = slot(n);
        uint64_t x = next_random(&state);
        r->kind = (uint8_t)n;
        r->stamp = x;
        r->delta = (int16_t)(x >> 7) - 2000;
        r->count = (uint32_t)(x >> 19);
        r->level = -(int32_t)(x >> 40);
        r->code = (uint16_t)(x >> 3);
        r->total = (int64_t)x - 12345;
        expected[n] = mix(mix(mix(x, (uint64_t)(int64_t)r->delta), (uint64_t)(int64_t)r->level),
                          (uint64_t)r->code);
    }

    /* Read them back through unaligned loads of every size and sign */
    for (int n = 0; n < RECORDS; n++) {
        struct record *r = slot(n);
        uint64_t got = mix(mix(mix(r->stamp, (uint64_t)(int64_t)r->delta), (uint64_t)(int64_t)r->level),
                           (uint64_t)r->code);
        if (got != expected[n] || r->kind != (uint8_t)n || r->total != (int64_t)r->stamp - 12345)
            errors++;
        if (r->count != (uint32_t)(r->stamp >> 19))
            errors++;
    }

    /* Update records in place with read-modify-write */
    for (int n = 0; n < RECORDS; n += 3) {
        struct record *r = slot(n);
        r->count += 1;
        r->delta = (int16_t)(r->delta ^ 0x5a5a);
        r->total += r->level;
    }
    for (int n = 0; n < RECORDS; n += 3) {
        struct record *r = slot(n);
        if (r->count != (uint32_t)(r->stamp >> 19) + 1)
            errors++;
        if (r->total != (int64_t)r->stamp - 12345 + r->level)
            errors++;
    }
    return errors;
}
