/* ==========================================================================
 * tg_search.c : binary search and tree lookups of a repeating key order
 * ========================================================================== */

#define SIZE     512
#define QUERIES  40
#define PASSES   64
#define NONE     (-1)

typedef struct {
    int key;
    int left;
    int right;
} node_t;

static volatile int size    = SIZE;
static volatile int queries = QUERIES;
static volatile int sink;

static int      sorted[SIZE];
static node_t   tree[SIZE];
static int      query[QUERIES];
static unsigned seed = 0x1234567u;

static unsigned next_value(void)
{
    seed = seed * 1103515245u + 12345u;
    return seed >> 10;
}

/* --------------------------------------------------------------------------
 * Searches
 * -------------------------------------------------------------------------- */

/* Lower bound, so the compare count is the same for a hit and a miss */
static int __attribute__((noinline)) bsearch_index(const int *a, int n, int key)
{
    int low  = 0;
    int high = n;

    while (low < high) {
        int mid = (low + high) >> 1;

        if (a[mid] < key)
            low = mid + 1;
        else
            high = mid;
    }
    return low < n && a[low] == key ? low : NONE;
}

static int __attribute__((noinline)) tree_find(int root, int key)
{
    int depth = 0;

    while (root != NONE) {
        const node_t *node = &tree[root];

        if (key == node->key)
            return depth;
        root = key < node->key ? node->left : node->right;
        depth++;
    }
    return NONE;
}

static void __attribute__((noinline)) tree_insert(int count, int key)
{
    int at = 0;

    tree[count].key   = key;
    tree[count].left  = NONE;
    tree[count].right = NONE;
    if (count == 0)
        return;
    for (;;) {
        int *link = key < tree[at].key ? &tree[at].left : &tree[at].right;

        if (*link == NONE) {
            *link = count;
            return;
        }
        at = *link;
    }
}

/* --------------------------------------------------------------------------
 * Set-up
 * -------------------------------------------------------------------------- */

/* Even keys with random gaps, inserted into the tree in a shuffled order,
 * and queries of which one in four is an odd key and so absent */
static void __attribute__((noinline)) build(int n, int q)
{
    static int order[SIZE];
    int        key = 0;

    for (int i = 0; i < n; i++) {
        key += 2 + 2 * (int)(next_value() % 4);
        sorted[i] = key;
        order[i]  = i;
    }
    for (int i = n - 1; i > 0; i--) {
        int j    = (int)(next_value() % (unsigned)(i + 1));
        int swap = order[i];

        order[i] = order[j];
        order[j] = swap;
    }
    for (int i = 0; i < n; i++)
        tree_insert(i, sorted[order[i]]);
    for (int i = 0; i < q; i++) {
        int pick = (int)(next_value() % (unsigned)n);

        query[i] = sorted[pick] + (i % 4 == 3);
    }
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */

int main(void)
{
    int n      = size;
    int q      = queries;
    int errors = 0;
    int found  = 0;
    int depth  = 0;

    build(n, q);
    for (int pass = 0; pass < PASSES; pass++)
        for (int i = 0; i < q; i++) {
            int index = bsearch_index(sorted, n, query[i]);
            int level = tree_find(0, query[i]);

            if ((index == NONE) != (level == NONE) || (index == NONE) != (i % 4 == 3))
                errors++;
            if (index != NONE && sorted[index] != query[i])
                errors++;
            found += index != NONE;
            depth += level;
        }
    if (found != PASSES * (q - q / 4))
        errors++;
    sink = depth;
    return errors != 0;
}
