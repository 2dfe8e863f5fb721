/* ==========================================================================
 * loop_break.c : loops that leave early through a break or a return
 * ========================================================================== */

#define PASSES  100
#define ROWS    24
#define COLS    32
#define TABLE   48
#define KEYS    16

static volatile int rows       = ROWS;
static volatile int cols       = COLS;
static volatile int table_size = TABLE;
static volatile int sink;

static int grid[ROWS][COLS];
static int table[TABLE];
static int keys[KEYS];

/* --------------------------------------------------------------------------
 * Kernels
 * -------------------------------------------------------------------------- */

/* Column of the first negative value in each row, or the row length */
static int __attribute__((noinline)) scan_rows(int h, int w)
{
    int total = 0;

    for (int r = 0; r < h; r++) {
        int c;
        for (c = 0; c < w; c++)
            if (grid[r][c] < 0)
                break;
        total += c;
    }
    return total;
}

static int __attribute__((noinline)) find(int n, int key)
{
    for (int i = 0; i < n; i++)
        if (table[i] == key)
            return i;
    return -1;
}

/* The loop bound is only a safety limit when the budget is small */
static int __attribute__((noinline)) budget_sum(int n, int budget)
{
    int sum = 0;

    for (int i = 0; i < n; i++) {
        sum += table[i] & 15;
        if (sum > budget)
            break;
    }
    return sum;
}

/* One row in six holds a negative value, and one key in four is absent
 * from a table of distinct values. Set up again on every pass. */
static void __attribute__((noinline)) fill(void)
{
    for (int r = 0; r < ROWS; r++)
        for (int c = 0; c < COLS; c++)
            grid[r][c] = (r % 6 == 5 && c == (r * 5) % COLS) ? -1 : r + c;
    for (int i = 0; i < TABLE; i++)
        table[i] = (i * 29) % TABLE;
    for (int k = 0; k < KEYS; k++)
        keys[k] = (k % 4 == 3) ? TABLE + k : (k * 7) % TABLE;
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */

int main(void)
{
    int check = 0;

    for (int pass = 0; pass < PASSES; pass++) {
        fill();
        check += scan_rows(rows, cols);
        for (int k = 0; k < KEYS; k++)
            check += find(table_size, keys[k]);
        check += budget_sum(table_size, pass % 4 == 3 ? 100 : 10000);
    }
    sink = check;
    return 0;
}
