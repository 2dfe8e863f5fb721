/* ==========================================================================
 * loop_nest.c : nested loops of a filter, a matrix product and a solve
 * ========================================================================== */

#define PASSES  100
#define ROWS    16
#define COLS    20
#define TAPS    3
#define ORDER   8
#define TRI     12

/* Sizes are read at run time so that the compiler keeps every loop. */
static volatile int rows  = ROWS;
static volatile int cols  = COLS;
static volatile int taps  = TAPS;
static volatile int order = ORDER;
static volatile int tri   = TRI;

static int image[ROWS][COLS + TAPS];
static int filtered[ROWS][COLS];
static int weight[TAPS] = {1, 2, 1};
static int mat_a[ORDER][ORDER];
static int mat_b[ORDER][ORDER];
static int mat_c[ORDER][ORDER];
static int lower[TRI][TRI];
static int rhs[TRI];
static int sol[TRI];

static unsigned     seed = 12345u;
static volatile int sink;

static int next_value(void)
{
    seed = seed * 1103515245u + 12345u;
    return (int)((seed >> 16) & 0xff) - 128;
}

/* --------------------------------------------------------------------------
 * Kernels
 * -------------------------------------------------------------------------- */

static void __attribute__((noinline)) filter(int h, int w, int t)
{
    for (int y = 0; y < h; y++)
        for (int x = 0; x < w; x++) {
            int sum = 0;
            for (int k = 0; k < t; k++)
                sum += image[y][x + k] * weight[k];
            filtered[y][x] = sum;
        }
}

static void __attribute__((noinline)) matmul(int n)
{
    for (int i = 0; i < n; i++)
        for (int j = 0; j < n; j++) {
            int sum = 0;
            for (int k = 0; k < n; k++)
                sum += mat_a[i][k] * mat_b[k][j];
            mat_c[i][j] = sum;
        }
}

/* Forward substitution, so the inner trip grows with the row */
static void __attribute__((noinline)) solve(int n)
{
    for (int i = 0; i < n; i++) {
        int sum = rhs[i];
        for (int j = 0; j < i; j++)
            sum -= lower[i][j] * sol[j];
        sol[i] = sum;
    }
}

/* Fresh operands on every pass, so the set-up loops run as often as the kernels */
static void __attribute__((noinline)) fill(void)
{
    for (int y = 0; y < ROWS; y++)
        for (int x = 0; x < COLS + TAPS; x++)
            image[y][x] = next_value();
    for (int i = 0; i < ORDER; i++)
        for (int j = 0; j < ORDER; j++) {
            mat_a[i][j] = next_value();
            mat_b[i][j] = next_value();
        }
    for (int i = 0; i < TRI; i++) {
        rhs[i] = next_value();
        for (int j = 0; j < TRI; j++)
            lower[i][j] = next_value() & 3;
    }
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */

int main(void)
{
    int check = 0;

    for (int pass = 0; pass < PASSES; pass++) {
        fill();
        filter(rows, cols, taps);
        matmul(order);
        solve(tri);
        check += filtered[pass % ROWS][pass % COLS] + mat_c[pass % ORDER][7 - pass % ORDER] + sol[pass % TRI];
    }
    sink = check;
    return 0;
}
