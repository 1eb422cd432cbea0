/* Linked lists built, sorted, reversed and pruned in a node pool */

#include "case.h"

#define NODES 96

struct node {
    struct node *next;
    uint32_t key;
    uint16_t tag;
    uint8_t flags;
};

static struct node pool[NODES];

/* Insert in key order */
static struct node *insert_sorted(struct node *head, struct node *item)
{
    struct node **link = &head;
    while (*link && (*link)->key < item->key)
        link = &(*link)->next;
    item->next = *link;
    *link = item;
    return head;
}

static struct node *reverse(struct node *head)
{
    struct node *previous = 0;
    while (head) {
        struct node *next = head->next;
        head->next = previous;
        previous = head;
        head = next;
    }
    return previous;
}

/* Unlink every node whose key is a multiple of three */
static struct node *prune(struct node *head)
{
    struct node **link = &head;
    while (*link) {
        if ((*link)->key % 3 == 0) {
            (*link)->flags |= 1;
            *link = (*link)->next;
        } else {
            link = &(*link)->next;
        }
    }
    return head;
}

int main(void)
{
    uint64_t state = 0x2545f4914f6cdd1dul;
    struct node *head = 0;
    int errors = 0;
    int count = 0;
    uint32_t last = 0xffffffffu;

    /* Build the list from scattered pool slots */
    for (int n = 0; n < NODES; n++) {
        struct node *item = &pool[(n * 37) % NODES];
        item->key = (uint32_t)(next_random(&state) % 1000);
        item->tag = (uint16_t)n;
        item->flags = 0;
        head = insert_sorted(head, item);
    }

    /* Check descending order after the reversal */
    head = reverse(head);
    for (struct node *item = head; item; item = item->next) {
        if (item->key > last)
            errors++;
        last = item->key;
        count++;
    }
    if (count != NODES)
        errors++;

    /* Check the pruned nodes against the flags */
    head = prune(head);
    count = 0;
    for (struct node *item = head; item; item = item->next) {
        if (item->key % 3 == 0 || (item->flags & 1))
            errors++;
        count++;
    }
    for (int n = 0; n < NODES; n++) {
        if (pool[n].flags & 1)
            count++;
    }
    if (count != NODES)
        errors++;
    return errors;
}
