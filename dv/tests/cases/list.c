/* Walk a singly linked list whose nodes are scattered through a pool */
#define NODES 200
#define WALKS 5

struct node {
    struct node *next;
    long value;
};

static struct node pool[NODES];
static unsigned short order[NODES];

int main(void)
{
    unsigned long seed = 12345;
    long expect = 0;
    long total = 0;

    for (long i = 0; i < NODES; i++) {
        order[i] = (unsigned short)i;
        pool[i].value = (long)(i * 2654435761ul) - 0x40000000l;
    }

    /* Fisher-Yates shuffle of the link order */
    for (long i = NODES - 1; i > 0; i--) {
        seed = seed * 1103515245ul + 12345ul;
        long j = (long)((seed >> 16) % (unsigned long)(i + 1));
        unsigned short t = order[i];
        order[i] = order[j];
        order[j] = t;
    }

    for (long i = 0; i < NODES - 1; i++)
        pool[order[i]].next = &pool[order[i + 1]];
    pool[order[NODES - 1]].next = 0;

    for (long walk = 0; walk < WALKS; walk++) {
        long count = 0;
        for (struct node *p = &pool[order[0]]; p; p = p->next) {
            total += p->value ^ walk;
            count++;
        }
        if (count != NODES)
            return 1;
    }

    /* same sum in pool order */
    for (long walk = 0; walk < WALKS; walk++)
        for (long i = 0; i < NODES; i++)
            expect += pool[i].value ^ walk;
    return total != expect ? 2 : 0;
}
