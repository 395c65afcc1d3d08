/* =============================================================================
 * pdet_model.c
 * Beat-level model of the preliminary detector datasheet section
 * =============================================================================
 */

#include <stdint.h>
#include <string.h>

#define LANES 8
#define TAPS 5
#define METRIC_MOD 16384
#define METRIC_HALF 8192

/* =============================================================================
 * State
 * =============================================================================
 */

static int target_history[3][TAPS]; /* [0] this cycle, [2] two cycles ago */
static int length_taps = 3;
static int metric[4];
static int older[4];
static int start_context[4];
static int lane_bits[4][3]; /* latest, previous, oldest */

static int last_sample;            /* last lane of the latest beat with lanes */
static int last_taps[TAPS];
static int last_window;

static int out_fast_bits;
static int out_ted[LANES];
static int out_deep_bits;

void pdet_model_reset(void)
{
    memset(target_history, 0, sizeof(target_history));
    length_taps = 3;
    memset(metric, 0, sizeof(metric));
    memset(older, 0, sizeof(older));
    memset(start_context, 0, sizeof(start_context));
    memset(lane_bits, 0, sizeof(lane_bits));
    last_sample = 0;
    memset(last_taps, 0, sizeof(last_taps));
    last_window = 0;
    out_fast_bits = 0;
    memset(out_ted, 0, sizeof(out_ted));
    out_deep_bits = 0;
}

/* =============================================================================
 * Helpers
 * =============================================================================
 */

static int floor_shift(int value, int shift)
{
    /* arithmetic shift toward minus infinity */
    return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

static int reference(const int *taps, int window)
{
    int level = 0;
    for (int j = 0; j < TAPS; j++) {
        level += taps[j] * (((window >> j) & 1) ? 1 : -1);
    }
    return level;
}

/* candidate c2 better than c1 under the modulo compare */
static int modulo_better(int c2, int c1)
{
    int diff = ((c2 - c1) % METRIC_MOD + METRIC_MOD) % METRIC_MOD;
    return diff >= METRIC_HALF;
}

/* reachability of end state e from state s in a given number of steps */
static int reachable(int steps, int s, int e)
{
    if (steps == 0) {
        return e == s;
    }
    if (steps == 1) {
        return ((e >> 1) & 1) == (s & 1);
    }
    return 1;
}

/* =============================================================================
 * One half beat
 * =============================================================================
 */

struct half_entry {
    int metric;
    int older;
    int exists;
};

/* metric of the lanes of half h along path word x: context in bits 7..4, bits 3..0 new */
static int half_path_metric(int bm[LANES][32], int h, int x)
{
    int total = 0;
    /* lane 4h+i has the new bit at position 3-i of x, window from there upward */
    for (int i = 0; i < 4; i++) {
        int window = (x >> (3 - i)) & 31;
        total += bm[4 * h + i][window];
    }
    return total;
}

static void half_table(int bm[LANES][32], int h, int steps, struct half_entry table[16][4])
{
    for (int ctx = 0; ctx < 16; ctx++) {
        for (int e = 0; e < 4; e++) {
            struct half_entry *entry = &table[ctx][e];
            entry->exists = 1;
            switch (steps) {
            case 0:
                entry->metric = 0;
                entry->older = ctx >> 2;
                entry->exists = (e == (ctx & 3));
                break;
            case 1:
                entry->metric = half_path_metric(bm, h, 16 * ctx + 8 * (e & 1));
                entry->older = (ctx >> 1) & 3;
                entry->exists = ((e >> 1) & 1) == (ctx & 1);
                break;
            case 2:
                entry->metric = half_path_metric(bm, h, 16 * ctx + 4 * e);
                entry->older = ctx & 3;
                break;
            case 3: {
                int best = 0;
                int best_metric = half_path_metric(bm, h, 16 * ctx + 2 * e);
                int other = half_path_metric(bm, h, 16 * ctx + 8 + 2 * e);
                if (other < best_metric) {
                    best = 1;
                    best_metric = other;
                }
                entry->metric = best_metric;
                entry->older = 2 * (ctx & 1) + best;
                break;
            }
            default: {
                int best = 0;
                int best_metric = half_path_metric(bm, h, 16 * ctx + e);
                for (int j = 1; j < 4; j++) {
                    int candidate = half_path_metric(bm, h, 16 * ctx + 4 * j + e);
                    if (candidate < best_metric) {
                        best = j;
                        best_metric = candidate;
                    }
                }
                entry->metric = best_metric;
                entry->older = best;
                break;
            }
            }
        }
    }
}

/* bits decided by a half, lane i of the half in bit i */
static int half_lane_bits(int steps, int end_context)
{
    int bits = 0;
    for (int i = 0; i < steps; i++) {
        bits |= ((end_context >> (steps - 1 - i)) & 1) << i;
    }
    return bits;
}

/* =============================================================================
 * One beat
 * =============================================================================
 */

void pdet_model_beat(int n, int sos, int empty, int len_cfg, int x0, int x1, int x2, int x3,
                     int x4, int x5, int x6, int x7, int t0, int t1, int t2, int t3, int t4)
{
    const int sample[LANES] = {x0, x1, x2, x3, x4, x5, x6, x7};
    int taps[TAPS];
    int bm[LANES][32];
    struct half_entry first[16][4];
    struct half_entry second[16][4];
    int block_metric[16][4];
    int block_older[16][4];
    int block_bits[16][4];
    int steps_first = n < 4 ? n : 4;
    int steps_second = n > 4 ? n - 4 : 0;

    /* target two cycles back */
    memmove(&target_history[1], &target_history[0], 2 * sizeof(target_history[0]));
    target_history[0][0] = t0;
    target_history[0][1] = t1;
    target_history[0][2] = t2;
    target_history[0][3] = t3;
    target_history[0][4] = t4;

    if (sos) {
        length_taps = len_cfg <= 3 ? 3 : (len_cfg == 4 ? 4 : 5);
    }
    for (int j = 0; j < TAPS; j++) {
        taps[j] = j < length_taps ? target_history[2][j] : 0;
    }

    /* branch metrics */
    for (int k = 0; k < LANES; k++) {
        int y = floor_shift(sample[k], 2);
        for (int w = 0; w < 32; w++) {
            int q = floor_shift(reference(taps, w) + 2, 2);
            int d = y - q;
            int magnitude = d >= 0 ? d : -d - 1;
            bm[k][w] = magnitude > 255 ? 255 : magnitude;
            if (k >= n || ((empty >> k) & 1)) {
                bm[k][w] = 0;
            }
        }
    }

    /* half tables and block table */
    half_table(bm, 0, steps_first, first);
    half_table(bm, 1, steps_second, second);
    for (int ctx = 0; ctx < 16; ctx++) {
        for (int e = 0; e < 4; e++) {
            int best = -1;
            int best_metric = 0;
            for (int m = 0; m < 4; m++) {
                int middle = 4 * first[ctx][m].older + m;
                int exists = first[ctx][m].exists && second[middle][e].exists;
                int candidate = first[ctx][m].metric + second[middle][e].metric;
                if (exists && (best < 0 || candidate < best_metric)) {
                    best = m;
                    best_metric = candidate;
                }
            }
            if (best < 0) {
                block_metric[ctx][e] = -1;
                continue;
            }
            int middle = 4 * first[ctx][best].older + best;
            block_metric[ctx][e] = best_metric;
            block_older[ctx][e] = second[middle][e].older;
            block_bits[ctx][e] =
                half_lane_bits(steps_first, middle)
                | (half_lane_bits(steps_second, 4 * block_older[ctx][e] + e) << 4);
        }
    }

    /* best state of the metrics before this beat */
    int best_before = 0;
    for (int s = 1; s < 4; s++) {
        if (modulo_better(metric[s], metric[best_before])) {
            best_before = s;
        }
    }

    /* add-compare-select */
    int start_metric[4];
    int start_older[4];
    int new_metric[4];
    int new_older[4];
    int new_context[4];
    int new_bits[4][3];
    for (int s = 0; s < 4; s++) {
        start_metric[s] = sos ? 0 : metric[s];
        start_older[s] = sos ? 3 - s : older[s];
    }
    for (int e = 0; e < 4; e++) {
        int best = -1;
        int best_candidate = 0;
        for (int s = 0; s < 4; s++) {
            int ctx = 4 * start_older[s] + s;
            if (!reachable(n, s, e)) {
                continue;
            }
            int candidate = (start_metric[s] + block_metric[ctx][e]) % METRIC_MOD;
            if (best < 0 || modulo_better(candidate, best_candidate)) {
                best = s;
                best_candidate = candidate;
            }
        }
        int ctx = 4 * start_older[best] + best;
        new_metric[e] = best_candidate;
        new_older[e] = block_older[ctx][e];
        new_context[e] = ctx;
        new_bits[e][0] = block_bits[ctx][e];
        new_bits[e][1] = sos ? lane_bits[best_before][0] : lane_bits[best][0];
        new_bits[e][2] = sos ? lane_bits[best_before][1] : lane_bits[best][1];
    }
    memcpy(metric, new_metric, sizeof(metric));
    memcpy(older, new_older, sizeof(older));
    memcpy(start_context, new_context, sizeof(start_context));
    memcpy(lane_bits, new_bits, sizeof(lane_bits));

    /* decisions of the best state */
    int best = 0;
    for (int s = 1; s < 4; s++) {
        if (modulo_better(metric[s], metric[best])) {
            best = s;
        }
    }
    out_fast_bits = lane_bits[best][0];
    out_deep_bits = lane_bits[best][2];
    /* Mueller-Muller outputs on the path of the best state */
    int level_before = reference(last_taps, last_window);
    int sample_before = last_sample;
    int window = 0;
    for (int k = 0; k < LANES; k++) {
        int level;
        out_ted[k] = 0;
        if (k >= n) {
            continue;
        }
        window = 0;
        for (int j = 0; j < 5; j++) {
            int index = k - j;
            int bit = index >= 0 ? (out_fast_bits >> index) & 1
                                 : (start_context[best] >> (-index - 1)) & 1;
            window |= bit << j;
        }
        level = reference(taps, window);
        out_ted[k] = sample[k] * level_before - sample_before * level;
        level_before = level;
        sample_before = sample[k];
    }
    if (n > 0) {
        last_sample = sample[n - 1];
        memcpy(last_taps, taps, sizeof(last_taps));
        last_window = window;
    }
}

int pdet_model_fast_bits(void)
{
    return out_fast_bits;
}

int pdet_model_ted(int lane)
{
    return out_ted[lane & 7];
}

int pdet_model_deep_bits(void)
{
    return out_deep_bits;
}
