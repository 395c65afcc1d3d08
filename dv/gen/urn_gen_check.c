/* ============================================================================
 * urn_gen_check.c
 * Self-check of the readback generator and the solver
 * ============================================================================
 */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "urn_gen.h"

static int failures;

static void check(int cond, const char *what)
{
    printf("%s %s\n", cond ? "ok  " : "FAIL", what);
    if (!cond) {
        failures++;
    }
}

static int lane(int64_t word, int l)
{
    int v = (int)((word >> (6 * l)) & 0x3f);
    return v > 31 ? v - 64 : v;
}

/* ============================================================================
 * Checks
 * ============================================================================
 */

static void check_determinism(void)
{
    void *a = urn_gen_create(3, 5);
    void *b = urn_gen_create(3, 5);
    int same = 1;
    for (int i = 0; i < 2; i++) {
        void *g = i ? b : a;
        urn_gen_set_channel(g, 0.83, 1.1, URN_GEN_ERF);
        urn_gen_set_noise(g, 1.5, 0.05);
        urn_gen_set_reader(g, 1, 17.3, 2.0, 0.1, 0.9, 0.2);
        urn_gen_add_sector(g, 16, 160, 0x5a5a5, 20, 2000);
    }
    for (int beat = 0; beat < 3000; beat++) {
        urn_gen_step(a);
        urn_gen_step(b);
        for (int r = 0; r < 3; r++) {
            same &= urn_gen_sample(a, r) == urn_gen_sample(b, r);
        }
    }
    check(same, "same seed and calls give the same samples");
    urn_gen_free(a);
    urn_gen_free(b);
}

/* an integer delay shifts the samples exactly when there is no noise */
static void check_delay(void)
{
    void *g = urn_gen_create(2, 9);
    int hist[2][4096];
    int ok = 1;
    urn_gen_set_channel(g, 0.61, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    urn_gen_set_reader(g, 1, 13.0, 0.0, 0.0, 1.0, 0.0);
    for (int beat = 0; beat < 512; beat++) {
        urn_gen_step(g);
        for (int l = 0; l < 8; l++) {
            hist[0][8 * beat + l] = lane(urn_gen_sample(g, 0), l);
            hist[1][8 * beat + l] = lane(urn_gen_sample(g, 1), l);
        }
    }
    for (int m = 200; m < 4096; m++) {
        ok &= hist[1][m - 13] == hist[0][m];
    }
    check(ok, "reader with 13 samples of delay leads reader 0 by 13 samples");
    urn_gen_free(g);
}

/* the preamble repeats every four bits */
static void check_preamble(void)
{
    void *g = urn_gen_create(1, 3);
    int s, first, last, ok = 1, cnt = 0;
    int x[8192];
    urn_gen_set_channel(g, 0.5, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    s = urn_gen_add_sector(g, 16, 160, 0xabcde, 20, 100);
    for (int beat = 0; beat < 1024; beat++) {
        urn_gen_step(g);
        for (int l = 0; l < 8; l++) {
            x[8 * beat + l] = lane(urn_gen_sample(g, 0), l);
        }
    }
    first = (int)ceil(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_PREAMBLE))) + 40;
    last = (int)floor(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_SYNC))) - 40;
    for (int m = first; m + 8 < last; m++) {
        ok &= x[m] == x[m + 8];
        cnt++;
    }
    check(ok && cnt > 100, "preamble at half the sample rate repeats every 8 samples");
    check(urn_gen_sector_beat(g, s, URN_GEN_SEC_RISE) == (int)floor(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_PREAMBLE)) / 8.0),
          "read gate rises on the beat of the first preamble bit");
    urn_gen_free(g);
}

static void check_clip(void)
{
    void *g = urn_gen_create(1, 4);
    int ovl = 0, inrange = 1;
    urn_gen_set_channel(g, 0.7, 1.0, URN_GEN_ERF);
    urn_gen_set_amplitude(g, 60.0);
    for (int beat = 0; beat < 256; beat++) {
        urn_gen_step(g);
        ovl += urn_gen_overload(g, 0);
        for (int l = 0; l < 8; l++) {
            int v = lane(urn_gen_sample(g, 0), l);
            inrange &= v >= -32 && v <= 31;
        }
    }
    check(ovl > 0 && inrange, "clipped samples stay in range and raise overload");
    urn_gen_free(g);
}

/* MSE falls with SNR and with the target length */
static void check_solver(void)
{
    void *g = urn_gen_create(3, 8);
    double clean, noisy, l3, l5;
    urn_gen_set_channel(g, 0.7, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.0, 0.0);
    clean = urn_gen_solve(g, 16, 5, 6000);
    urn_gen_set_noise(g, 3.0, 0.0);
    noisy = urn_gen_solve(g, 16, 5, 6000);
    l5 = noisy;
    l3 = urn_gen_solve(g, 16, 3, 6000);
    printf("     solver MSE: clean %.2f dB, noisy %.2f dB (L3 %.2f dB)\n", 10 * log10(clean),
           10 * log10(noisy), 10 * log10(l3));
    check(10 * log10(clean) < -25.0, "solver MSE under -25 dB without noise");
    check(noisy > clean, "noise raises the solver MSE");
    check(l5 <= l3 + 1e-9, "a 5-tap target does no worse than a 3-tap target");
    check(urn_gen_solve_target(g, 0) == 1.0, "target is monic");
    urn_gen_free(g);
}

int main(void)
{
    check_determinism();
    check_delay();
    check_preamble();
    check_clip();
    check_solver();
    printf("%s urn_gen_check: %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
