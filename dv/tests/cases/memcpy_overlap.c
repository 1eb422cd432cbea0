/* Overlapping copies in both directions at every alignment */

#include "case.h"

#define BUFFER_BYTES 192

static uint8_t buffer[BUFFER_BYTES] __attribute__((aligned(64)));
static uint8_t shadow[BUFFER_BYTES] __attribute__((aligned(8)));

/* Copy with doubleword moves where both sides allow it */
static void copy_words(uint8_t *dst, const uint8_t *src, size_t n)
{
    if (dst <= src || dst >= src + n) {
        while (n && ((uintptr_t)dst & 7)) {
            *dst++ = *src++;
            n--;
        }
        if (((uintptr_t)src & 7) == 0) {
            while (n >= 8) {
                *(uint64_t *)dst = *(const uint64_t *)src;
                dst += 8;
                src += 8;
                n -= 8;
            }
        }
        while (n--)
            *dst++ = *src++;
    } else {
        dst += n;
        src += n;
        while (n && ((uintptr_t)dst & 7)) {
            *--dst = *--src;
            n--;
        }
        if (((uintptr_t)src & 7) == 0) {
            while (n >= 8) {
                dst -= 8;
                src -= 8;
                *(uint64_t *)dst = *(const uint64_t *)src;
                n -= 8;
            }
        }
        while (n--)
            *--dst = *--src;
    }
}

/* Fill both buffers with the same pattern */
static void fill(uint64_t seed)
{
    for (int n = 0; n < BUFFER_BYTES; n++) {
        buffer[n] = (uint8_t)(seed + n * 37);
        shadow[n] = buffer[n];
    }
}

int main(void)
{
    static const struct {
        uint16_t dst;
        uint16_t src;
        uint16_t len;
    } moves[] = {
        {8, 0, 64},    {0, 8, 64},     {3, 0, 61},    {0, 5, 77},     {17, 16, 40},
        {16, 17, 40},  {64, 1, 100},   {1, 64, 100},  {40, 40, 9},    {7, 15, 150},
        {100, 96, 80}, {96, 100, 80},  {150, 120, 40}, {120, 151, 40},
    };
    int errors = 0;

    for (unsigned m = 0; m < sizeof(moves) / sizeof(moves[0]); m++) {
        fill(m * 0x1f + 3);
        copy_words(buffer + moves[m].dst, buffer + moves[m].src, moves[m].len);
        memmove(shadow + moves[m].dst, shadow + moves[m].src, moves[m].len);
        for (int n = 0; n < BUFFER_BYTES / 8; n++) {
            if (((const uint64_t *)buffer)[n] != ((const uint64_t *)shadow)[n])
                errors++;
        }
    }
    return errors;
}
