#include <stddef.h>

/* HIGH TOWERS AND CLUSTERS OF ONE CROSSING */

#define COLUMNS 16
#define THRESHOLDS 3
#define MULT_BITS 4

static int wrap_column(int c)
{
    return ((c % COLUMNS) + COLUMNS) % COLUMNS;
}

static int tower(const int *towers, int r, int c)
{
    return towers[r * COLUMNS + wrap_column(c)];
}

static int cluster_sum(const int *towers, int r, int c)
{
    return tower(towers, r, c) + tower(towers, r + 1, c) + tower(towers, r, c + 1) +
           tower(towers, r + 1, c + 1);
}

/* Neighbours below and to the right must be beaten, the others only matched. */
static int is_cluster(const int *towers, int rows, int r, int c, int seed)
{
    int own = cluster_sum(towers, r, c);
    if (own < seed)
        return 0;
    for (int dr = -1; dr <= 1; dr++) {
        if (r + dr < 0 || r + dr > rows - 2)
            continue;
        for (int dc = -1; dc <= 1; dc++) {
            if (dr == 0 && dc == 0)
                continue;
            int other = cluster_sum(towers, r + dr, c + dc);
            int strict = dr == 1 || (dr == 0 && dc == 1);
            if (strict ? own <= other : own < other)
                return 0;
        }
    }
    return 1;
}

static int thermometer(int count)
{
    int bits = 0;
    for (int j = 0; j < MULT_BITS; j++)
        if (count >= j + 1)
            bits |= 1 << j;
    return bits;
}

/* Verilator compiles this file as C++, so the DPI entry keeps C linkage. */
#ifdef __cplusplus
extern "C"
#endif
/* towers holds tower (r, c) at 16r+c. mult holds CT0 in bits 3:0, CT1 in 7:4, CT2 in 11:8. */
void tt_calo_cluster_ref(int rows, const int *towers, const int *ht, int seed, const int *ct,
                         int *max_tower, int *ht_flags, int *mult)
{
    int largest = 0;
    for (int t = 0; t < rows * COLUMNS; t++)
        if (towers[t] > largest)
            largest = towers[t];
    *max_tower = largest;

    int counts[THRESHOLDS] = {0, 0, 0};
    for (int r = 0; r <= rows - 2; r++) {
        for (int c = 0; c < COLUMNS; c++) {
            if (!is_cluster(towers, rows, r, c, seed))
                continue;
            int sum = cluster_sum(towers, r, c);
            for (int i = 0; i < THRESHOLDS; i++)
                if (sum >= ct[i])
                    counts[i]++;
        }
    }

    *ht_flags = 0;
    *mult = 0;
    for (int i = 0; i < THRESHOLDS; i++) {
        if (largest >= ht[i])
            *ht_flags |= 1 << i;
        *mult |= thermometer(counts[i]) << (MULT_BITS * i);
    }
}
