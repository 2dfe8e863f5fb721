/* ==========================================================================
 * tg_corr.c : branch pairs whose second outcome follows from the first
 * ========================================================================== */

#define COUNT    256
#define PASSES   20
#define SHORT    3
#define LONG     22

static volatile int count = COUNT;
static volatile int sink;

/* Flags are written and read back through volatile arrays, so the compiler
 * keeps every test of a pair as a branch of its own. */
static volatile unsigned char flag_a[COUNT];
static volatile unsigned char flag_b[COUNT];
static unsigned               value[COUNT];
static unsigned               seed = 0xC0FFEEu;

static unsigned next_value(void)
{
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
}

/* --------------------------------------------------------------------------
 * Pairs
 * -------------------------------------------------------------------------- */

/* The second test repeats the first after a short loop, within reach of
 * a short global history */
static int __attribute__((noinline)) pair_near(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int sum = 0;

        if (flag_a[i])
            total += 3;
        for (int k = 0; k < SHORT; k++)
            sum += (int)(value[i] >> k) & 1;
        if (flag_a[i])
            total += sum;
        else
            total -= sum;
    }
    return total;
}

/* The same pair after a loop of LONG trips, which pushes the first
 * outcome out of a 14-bit history */
static int __attribute__((noinline)) pair_far(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int sum = 0;

        if (flag_b[i])
            total += 5;
        for (int k = 0; k < LONG; k++)
            sum += (int)(value[i] >> k) & 1;
        if (flag_b[i])
            total += sum;
        else
            total -= 1;
    }
    return total;
}

/* The third test is the exclusive or of the two before it */
static int __attribute__((noinline)) pair_xor(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int a = flag_a[i];
        int b = flag_b[i];

        if (a)
            total++;
        if (b)
            total += 2;
        if (flag_a[i] != flag_b[i])
            total += 4;
    }
    return total;
}

/* --------------------------------------------------------------------------
 * Reference sums without the pairs
 * -------------------------------------------------------------------------- */

static int expected_near(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int sum = __builtin_popcount(value[i] & ((1u << SHORT) - 1));

        total += (value[i] & 1) ? 3 + sum : -sum;
    }
    return total;
}

static int expected_far(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int sum = __builtin_popcount(value[i] & ((1u << LONG) - 1));

        total += (value[i] & 2) ? 5 + sum : -1;
    }
    return total;
}

static int expected_xor(int n)
{
    int total = 0;

    for (int i = 0; i < n; i++) {
        int a = value[i] & 1;
        int b = (value[i] >> 1) & 1;

        total += a + 2 * b + 4 * (a ^ b);
    }
    return total;
}

/* --------------------------------------------------------------------------
 * Main
 * -------------------------------------------------------------------------- */

int main(void)
{
    int n      = count;
    int errors = 0;
    int total  = 0;

    for (int pass = 0; pass < PASSES; pass++) {
        for (int i = 0; i < n; i++) {
            value[i]  = next_value();
            flag_a[i] = value[i] & 1;
            flag_b[i] = (value[i] >> 1) & 1;
        }
        int near = pair_near(n);
        int far  = pair_far(n);
        int both = pair_xor(n);

        errors += near != expected_near(n);
        errors += far != expected_far(n);
        errors += both != expected_xor(n);
        total  += near + far + both;
    }
    sink = total;
    return errors != 0;
}
