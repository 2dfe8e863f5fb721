/* ==========================================================================
 * tg_sort.c : insertion sort of runs, then merges, over keyed records
 * ========================================================================== */

#define COUNT   1024
#define RUN     16
#define KEYS    48
#define PASSES  6

typedef struct {
    int key;
    int tag;
} record_t;

static volatile int count = COUNT;
static volatile int sink;

static record_t data[COUNT];
static record_t spare[COUNT];
static unsigned seed;

static unsigned next_value(void)
{
    seed = seed * 1664525u + 1013904223u;
    return seed >> 8;
}

/* --------------------------------------------------------------------------
 * Order
 * -------------------------------------------------------------------------- */

/* Keys come from a small range, so equal keys are common and the tag
 * compare follows the outcome of the key compare before it. */
static inline int before(const record_t *a, const record_t *b)
{
    if (a->key != b->key)
        return a->key < b->key;
    return a->tag <= b->tag;
}

static void __attribute__((noinline)) sort_runs(record_t *a, int n)
{
    for (int start = 0; start < n; start += RUN) {
        int end = start + RUN < n ? start + RUN : n;

        for (int i = start + 1; i < end; i++) {
            record_t v = a[i];
            int      j = i;

            while (j > start && !before(&a[j - 1], &v)) {
                a[j] = a[j - 1];
                j--;
            }
            a[j] = v;
        }
    }
}

static void __attribute__((noinline)) merge(const record_t *src, record_t *dst, int lo, int mid, int hi)
{
    int i = lo;
    int j = mid;
    int k = lo;

    while (i < mid && j < hi) {
        if (before(&src[i], &src[j]))
            dst[k++] = src[i++];
        else
            dst[k++] = src[j++];
    }
    while (i < mid)
        dst[k++] = src[i++];
    while (j < hi)
        dst[k++] = src[j++];
}

/* Bottom-up merges, so the result lies in data or spare by the level count */
static record_t *__attribute__((noinline)) merge_all(int n)
{
    record_t *src = data;
    record_t *dst = spare;

    for (int width = RUN; width < n; width *= 2) {
        record_t *swap;

        for (int lo = 0; lo < n; lo += 2 * width) {
            int mid = lo + width < n ? lo + width : n;
            int hi  = lo + 2 * width < n ? lo + 2 * width : n;

            merge(src, dst, lo, mid, hi);
        }
        swap = src;
        src  = dst;
        dst  = swap;
    }
    return src;
}

/* --------------------------------------------------------------------------
 * Data and check
 * -------------------------------------------------------------------------- */

/* Every third pass repeats the data of the pass before it */
static void __attribute__((noinline)) fill(int pass, int n)
{
    seed = 0x2545F491u + (unsigned)(pass - (pass % 3 == 2)) * 7919u;
    for (int i = 0; i < n; i++) {
        data[i].key = (int)(next_value() % KEYS);
        data[i].tag = i;
    }
}

/* Sorted by key and tag, and every tag seen once */
static int __attribute__((noinline)) check(const record_t *a, int n)
{
    static unsigned char seen[COUNT];
    int errors = 0;

    for (int i = 0; i < n; i++)
        seen[i] = 0;
    for (int i = 0; i < n; i++) {
        if (a[i].tag < 0 || a[i].tag >= n || seen[a[i].tag])
            errors++;
        else
            seen[a[i].tag] = 1;
        if (i > 0 && !before(&a[i - 1], &a[i]))
            errors++;
    }
    return errors;
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */

int main(void)
{
    int errors = 0;
    int total  = 0;

    for (int pass = 0; pass < PASSES; pass++) {
        record_t *sorted;

        fill(pass, count);
        sort_runs(data, count);
        sorted = merge_all(count);
        errors += check(sorted, count);
        total  += sorted[count / 2].key;
    }
    sink = total;
    return errors != 0;
}
