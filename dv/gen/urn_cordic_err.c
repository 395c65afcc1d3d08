/* ============================================================================
 * urn_cordic_err.c
 * Phase error of the model's normalized reader CORDIC
 * ============================================================================
 */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

/* The CORDIC of the model is file-local, so its source is compiled in here
 * rather than copied. */
#include "../model/urn_m_align.c"

#define DRAWS       200000
#define WIDE_W      27
#define FIRST_LOG2  13
#define LAST_LOG2   24
#define TURN        65536.0
#define TWO_PI      6.283185307179586

/* error in units of 2^-16 cycle, wrapped to half a turn */
static double angle_error(uint32_t got, double truth)
{
    double e = fmod((double)got - truth, TURN);
    if (e > TURN / 2)
        e -= TURN;
    if (e < -TURN / 2)
        e += TURN;
    return e;
}

int main(void)
{
    int failures = 0;

    srand(1);
    printf("CORDIC error in units of 2^-16 cycle, %d uniform phases per octave\n", DRAWS);
    printf("CORDIC magnitude    full sums RMS  largest   normalized RMS  largest\n");
    for (int lg = FIRST_LOG2; lg <= LAST_LOG2; lg++) {
        double sq_wide = 0.0, sq_norm = 0.0, top_wide = 0.0, top_norm = 0.0;
        for (int k = 0; k < DRAWS; k++) {
            double mag = pow(2.0, lg + rand() / (double)RAND_MAX);
            double ph = rand() / (double)RAND_MAX * TWO_PI;
            int64_t i = (int64_t)floor(mag * cos(ph)), q = (int64_t)floor(mag * sin(ph));
            double truth = atan2((double)q, (double)i) / TWO_PI * TURN;
            uint32_t psi_wide, psi_norm;
            uint64_t m_wide, m_norm;
            double e_wide, e_norm;

            /* the shift taken from the complete sums, as for a last beat
             * that adds nothing */
            cordic(i, q, WIDE_W, &psi_wide, &m_wide);
            norm_cordic(i, q, i, q, &psi_norm, &m_norm);
            e_wide = angle_error(psi_wide, truth);
            e_norm = angle_error(psi_norm, truth);
            sq_wide += e_wide * e_wide;
            sq_norm += e_norm * e_norm;
            top_wide = fabs(e_wide) > top_wide ? fabs(e_wide) : top_wide;
            top_norm = fabs(e_norm) > top_norm ? fabs(e_norm) : top_norm;
        }
        printf("CORDIC 2^%-2d to 2^%-2d  %13.2f  %7.2f   %14.2f  %7.2f\n", lg, lg + 1,
               sqrt(sq_wide / DRAWS), top_wide, sqrt(sq_norm / DRAWS), top_norm);
        /* every clean reader's sums lie above 2^17 */
        if (lg >= 17 && (sqrt(sq_norm / DRAWS) > 12.5 || top_norm > 30.0))
            failures++;
    }
    printf("%s cordic error\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
