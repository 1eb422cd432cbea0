/* Walks over a shuffled node ring that write every visited node */

#include "case.h"

#define NODES 128

struct node {
    struct node *next;
    uint64_t visits;
    uint64_t weight;
};

static struct node ring[NODES];
static uint32_t order[NODES];

/* Link the nodes in a shuffled order so that the walk strides irregularly */
static void build(uint64_t seed)
{
    for (int n = 0; n < NODES; n++)
        order[n] = (uint32_t)n;
    for (int n = NODES - 1; n > 0; n--) {
        int k = (int)(next_random(&seed) % (uint64_t)(n + 1));
        uint32_t t = order[n];
        order[n] = order[k];
        order[k] = t;
    }
    for (int n = 0; n < NODES; n++) {
        ring[order[n]].next = &ring[order[(n + 1) % NODES]];
        ring[order[n]].visits = 0;
        ring[order[n]].weight = (uint64_t)order[n] * 3;
    }
}

/* Short loops revisit nodes written a few steps earlier */
__attribute__((noinline)) static uint64_t walk(struct node *start, int steps, int loop)
{
    struct node *p = start;
    uint64_t total = 0;

    for (int n = 0; n < steps; n++) {
        p->visits++;
        p->weight += p->visits;
        total += p->weight;
        if (loop && (n % loop) == loop - 1) {
            for (int k = 0; k < loop - 1; k++)
                p = p->next;
        } else {
            p = p->next;
        }
    }
    return total;
}

int main(void)
{
    int errors = 0;
    uint64_t visits = 0;

    build(0x2b992ddfa23249d6ul);
    uint64_t first = walk(&ring[0], 600, 0);
    uint64_t second = walk(&ring[5], 600, 4);
    for (int n = 0; n < NODES; n++)
        visits += ring[n].visits;
    if (visits != 1200)
        errors++;
    if (first == 0 || second == 0)
        errors++;
    return errors;
}
