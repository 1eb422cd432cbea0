/* Work items taken under an LR/SC spinlock from a shared queue */

#include "case.h"

#define ITEMS 48
#define SLOTS 8

struct queue {
    uint32_t lock;
    uint32_t head;
    uint64_t owner;
    uint64_t items[ITEMS];
};

static struct queue queue;
static uint64_t totals[SLOTS];
static uint32_t small_lock;

/* Take a word lock with a constrained LR/SC loop and acquire order */
static void lock_word(uint32_t *lock)
{
    uint32_t seen, failed;
    __asm__ volatile(
        "1: lr.w.aq   %0, (%2)\n"
        "   bnez      %0, 1b\n"
        "   sc.w      %1, %3, (%2)\n"
        "   bnez      %1, 1b\n"
        : "=&r"(seen), "=&r"(failed)
        : "r"(lock), "r"(1)
        : "memory");
}

/* Release with a store after a release fence */
static void unlock_word(uint32_t *lock)
{
    __asm__ volatile("fence rw, w\n sw zero, 0(%0)\n" : : "r"(lock) : "memory");
}

/* Swap a doubleword only when it still holds the expected value */
static int compare_swap(uint64_t *where, uint64_t expected, uint64_t desired)
{
    uint64_t seen;
    uint64_t failed;
    __asm__ volatile(
        "1: lr.d.aqrl %0, (%2)\n"
        "   bne       %0, %3, 2f\n"
        "   sc.d.rl   %1, %4, (%2)\n"
        "   bnez      %1, 1b\n"
        "2:\n"
        : "=&r"(seen), "=&r"(failed)
        : "r"(where), "r"(expected), "r"(desired)
        : "memory");
    return seen == expected;
}

int main(void)
{
    uint64_t state = 0x9e3779b97f4a7c15ul;
    int errors = 0;

    /* Fill the queue */
    for (int n = 0; n < ITEMS; n++)
        queue.items[n] = next_random(&state) % 1000;

    /* Take every item under the lock and add it to a slot total */
    uint64_t expected = 0;
    for (int n = 0; n < ITEMS; n++) {
        lock_word(&queue.lock);
        uint32_t index = queue.head++;
        uint64_t item = queue.items[index];
        queue.owner = index;
        unlock_word(&queue.lock);

        lock_word(&small_lock);
        totals[item % SLOTS] += item;
        unlock_word(&small_lock);
        expected += item;
    }

    /* Claim the owner word with compare-and-swap, once right and once wrong */
    if (!compare_swap(&queue.owner, ITEMS - 1, 0x5a5a))
        errors++;
    if (compare_swap(&queue.owner, ITEMS - 1, 0xa5a5))
        errors++;
    if (queue.owner != 0x5a5a)
        errors++;

    /* Check the totals and that both locks are free */
    uint64_t sum = 0;
    for (int n = 0; n < SLOTS; n++)
        sum += totals[n];
    if (sum != expected || queue.head != ITEMS || queue.lock || small_lock)
        errors++;
    return errors;
}
