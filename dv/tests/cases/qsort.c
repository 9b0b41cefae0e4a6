/* Recursive quicksort of pseudo-random 64-bit keys */
#define COUNT 180

static long keys[COUNT];

static void sort(long *a, long lo, long hi)
{
    while (lo < hi) {
        long pivot = a[lo + (hi - lo) / 2];
        long i = lo;
        long j = hi;

        while (i <= j) {
            while (a[i] < pivot)
                i++;
            while (a[j] > pivot)
                j--;
            if (i <= j) {
                long t = a[i];
                a[i] = a[j];
                a[j] = t;
                i++;
                j--;
            }
        }

        /* recurse on the smaller side to bound the stack */
        if (j - lo < hi - i) {
            sort(a, lo, j);
            lo = i;
        } else {
            sort(a, i, hi);
            hi = j;
        }
    }
}

int main(void)
{
    unsigned long seed = 0x2545f4914f6cdd1dul;
    long sum_before = 0;
    long sum_after = 0;

    for (long i = 0; i < COUNT; i++) {
        seed = seed * 6364136223846793005ul + 1442695040888963407ul;
        keys[i] = (long)seed >> 20;
        sum_before += keys[i];
    }

    sort(keys, 0, COUNT - 1);

    for (long i = 0; i < COUNT; i++) {
        if (i > 0 && keys[i - 1] > keys[i])
            return 1;
        sum_after += keys[i];
    }
    return sum_before != sum_after ? 2 : 0;
}
