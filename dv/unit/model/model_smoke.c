/* ============================================================================
 * model_smoke.c
 * Stand-alone run of the reference model on one sector
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../model/urn_model.h"

int urn_model_smoke(int verbose);

#define BAUD_RATE       0.5          /* baud per sample */
#define PREAMBLE_BITS   160
#define SYNC_BITS       16
#define SYNC_PATTERN    0xA5C3u
#define DATA_BITS       1024
#define SECTOR_BEATS    700

/* ============================================================================
 * Readback signal: Lorentzian transitions of a bit sequence
 * ============================================================================
 */

#define TOTAL_BITS      (PREAMBLE_BITS + SYNC_BITS + DATA_BITS + 4096)

static uint8_t bits[TOTAL_BITS];

static void make_bits(void)
{
    unsigned lfsr = 0xACE1u;
    long k;
    for (k = 0; k < TOTAL_BITS; k++) {
        if (k < PREAMBLE_BITS) {
            bits[k] = ((k >> 1) & 1) == 0;
        } else if (k < PREAMBLE_BITS + SYNC_BITS) {
            bits[k] = (SYNC_PATTERN >> (PREAMBLE_BITS + SYNC_BITS - 1 - k)) & 1;
        } else {
            unsigned b = (lfsr ^ (lfsr >> 2) ^ (lfsr >> 3) ^ (lfsr >> 5)) & 1u;
            lfsr = (lfsr >> 1) | (b << 15);
            bits[k] = (uint8_t)(lfsr & 1u);
        }
    }
}

static int bit_at(long k)
{
    if (k < 0 || k >= TOTAL_BITS)
        return 0;
    return bits[k];
}

static double readback(double t_bits)
{
    double pw50 = 1.0, v = 0.0;
    long k0 = (long)floor(t_bits);
    long k;
    for (k = k0 - 12; k <= k0 + 12; k++) {
        double tr = (double)(2 * bit_at(k) - 1) - (double)(2 * bit_at(k - 1) - 1);
        double x = 2.0 * (t_bits - (double)k) / pw50;
        if (k < 0)
            continue;
        v += 0.5 * tr / (1.0 + x * x);
    }
    return v;
}

static int64_t adc_beat(long beat, double delay)
{
    int64_t w = 0;
    int l;
    for (l = 0; l < 8; l++) {
        double t = ((double)(8 * beat + l) - delay) * BAUD_RATE;
        long s = lround(24.0 * readback(t));
        if (s > 31) s = 31;
        if (s < -32) s = -32;
        w |= (int64_t)((uint64_t)(s & 63) << (6 * l));
    }
    return w;
}

/* ============================================================================
 * Configuration over APB
 * ============================================================================
 */

static void apb(void *m, int addr, uint32_t data)
{
    urn_model_apb_write(m, addr, (int)data, 0xF);
    urn_model_cycle(m, 0, 0, 0, 7, 0, 0, 0, 0, 1);
    urn_model_cycle(m, 0, 0, 0, 7, 0, 0, 0, 0, 1);
}

static void configure(void *m, int readers)
{
    uint32_t period = (uint32_t)lround((1.0 / BAUD_RATE) * 4194304.0);
    uint32_t rate = (uint32_t)lround(BAUD_RATE * 16777216.0);
    uint32_t zone[16] = { 0 };
    int w, r;

    zone[0] = period;
    zone[1] = rate;
    zone[2] = 0;
    zone[3] = (7u << 16) | (0u << 24) | (3u << 28);
    zone[4] = 12u | (12u << 8) | (12u << 16);
    zone[5] = 256u | ((uint32_t)(-256 & 0x3FF) << 16);
    zone[6] = 0;
    zone[8] = 12u | (10u << 4) | (8u << 8) | (6u << 16) | (9u << 20);
    zone[9] = 15u | (12u << 4) | (14u << 8) | (40u << 16);
    zone[11] = 1000u | (0u << 16) | (8u << 24);
    zone[14] = 1u;
    zone[15] = 12u | (10u << 8);
    for (w = 0; w < 16; w++)
        apb(m, 0x800 + 4 * w, zone[w]);

    /* presets: one centre tap per reader, summing to one */
    for (r = 0; r < readers; r++)
        apb(m, 0x400 + 32 * r + 4 * 4, readers == 3 ? 171u : 256u);

    apb(m, 0x020, PREAMBLE_BITS | (SYNC_BITS << 16) | (1u << 24));
    apb(m, 0x024, SYNC_PATTERN);
    apb(m, 0x028, 96);
    apb(m, 0x02C, DATA_BITS);
    apb(m, 0x004, 1u);
    apb(m, 0x018, 0xFFFFFFFFu);
    apb(m, 0x008, 1u);
}

/* ============================================================================
 * Sector runs
 * ============================================================================
 */

typedef struct {
    int  readers;
    long rg_beats;                   /* read gate high for this many beats */
    long stall_from;                 /* tready low from this beat ... */
    long stall_to;                   /* ... up to this beat */
    int  sectors;                    /* sectors back to back, 80 beats apart */
} run_cfg_t;

typedef struct {
    long    beats;
    long    samples;
    long    data;
    int     sos;
    int     sync;
    int     last;
    int     last_erase;
    int     markers;
    int     tkeep_bad;
    int64_t status;
    int64_t pending;
} run_res_t;

static void run(const run_cfg_t *c, run_res_t *res, int verbose)
{
    void *m = urn_model_create(c->readers);
    long beat, start = -1, span = c->rg_beats + 80;
    int i, in_data = 0;

    memset(res, 0, sizeof(*res));
    for (i = 0; i < 4; i++)
        urn_model_reset(m);
    for (i = 0; i < 2; i++)
        urn_model_cycle(m, 0, 0, 0, 7, 0, 0, 0, 0, 1);
    configure(m, c->readers);
    for (i = 0; i < 40; i++)
        urn_model_cycle(m, 0, 0, 0, 7, 0, 0, 0, 0, 1);

    for (beat = 0; beat < span * c->sectors + 400; beat++) {
        long in_span = beat % span;
        int rg = beat < span * c->sectors && in_span >= 1 && in_span <= c->rg_beats;
        int ready = (beat % 7) != 3 && !(beat >= c->stall_from && beat < c->stall_to);
        int64_t tdata, r0;
        int tkeep, tuser, tlast;
        long sb;
        if (rg && in_span == 1)
            start = beat;
        sb = start < 0 ? -1000 : beat - start;
        r0 = adc_beat(sb, 0.0);
        urn_model_cycle(m, r0, r0, r0, 7, 0, rg, 0, 0, ready);
        while (urn_model_out(m, &tdata, &tkeep, &tuser, &tlast)) {
            int k, cnt = 0;
            if (verbose) {
                printf("beat %5ld  tkeep %02x  tuser %x  tlast %d  data", beat, tkeep, tuser,
                       tlast);
                for (k = 0; k < 8; k++)
                    printf(" %4d", (int)(int8_t)((uint64_t)tdata >> (8 * k)));
                printf("\n");
            }
            for (k = 0; k < 8; k++)
                cnt += (tkeep >> k) & 1;
            if (tkeep != (1 << cnt) - 1)
                res->tkeep_bad++;
            if (tuser & 1)
                res->sos++;
            if (tkeep == 0 && tuser == 5 && tlast)
                res->markers++;
            if (tuser & 2) {
                res->sync++;
                in_data = 1;
            }
            if (in_data)
                res->data += cnt;
            if (tlast) {
                res->last++;
                res->last_erase += (tuser >> 2) & 1;
                in_data = 0;
            }
            res->beats++;
            res->samples += cnt;
        }
    }
    res->status = urn_model_probe(m, URN_PROBE_STATUS);
    res->pending = urn_model_probe(m, URN_PROBE_PENDING);
    if (verbose)
        printf("nco instants %lld  period 0x%llx  offsets %lld %lld %lld\n",
               (long long)urn_model_probe(m, URN_PROBE_NCO_INSTANTS),
               (long long)urn_model_probe(m, URN_PROBE_PERIOD),
               (long long)urn_model_probe(m, URN_PROBE_OFFSET | (0 << 8)),
               (long long)urn_model_probe(m, URN_PROBE_OFFSET | (1 << 8)),
               (long long)urn_model_probe(m, URN_PROBE_OFFSET | (2 << 8)));
    urn_model_free(m);
}

static int check(const char *name, int cond, int *errors)
{
    printf("  %-44s %s\n", name, cond ? "ok" : "WRONG");
    if (!cond)
        (*errors)++;
    return cond;
}

/* ============================================================================
 * Capture stop against the first stored beat, section 12.6
 * ============================================================================
 */

#define A_CMD           0x008
#define A_CTRL          0x004
#define A_CAP_CTRL      0x080
#define A_CAP_STATUS    0x084
#define A_CAP_DATA0     0x08C
#define CMD_COMMIT      (1u << 0)
#define CMD_CAP_ARM     (1u << 5)
#define CMD_CAP_STOP    (1u << 6)
#define ZONE_INVALID    11
#define CAP_START_EN    (1u << 15)

typedef struct {
    void   *m;
    long    cycle;
    int     rd_gate;
    int     zone;
    int64_t port[64];                /* reader 0 word driven on each cycle */
} cap_bench_t;

static void cap_step(cap_bench_t *b)
{
    int64_t w = (int64_t)(((uint64_t)b->cycle * 0x9E3779B97F4A7C15ull) >> 16);
    b->port[b->cycle % 64] = w;
    urn_model_cycle(b->m, w, 0, 0, 7, 0, b->rd_gate, 0, b->zone, 1);
    b->cycle++;
}

static void cap_write(cap_bench_t *b, int addr, uint32_t data)
{
    urn_model_apb_write(b->m, addr, (int)data, 0xF);
    cap_step(b);
}

static uint32_t cap_read(cap_bench_t *b, int addr)
{
    int d = 0;
    urn_model_apb_read(b->m, addr, &d);
    return (uint32_t)d;
}

/* model enabled, copy of never-committed zone 5 ready */
static void cap_open(cap_bench_t *b)
{
    int i;
    memset(b, 0, sizeof(*b));
    b->zone = 5;
    b->m = urn_model_create(3);
    for (i = 0; i < 4; i++)
        urn_model_reset(b->m);
    for (i = 0; i < 4; i++)
        cap_step(b);
    cap_write(b, A_CTRL, 1u);
    cap_write(b, A_CMD, CMD_COMMIT);
    for (i = 0; i < 30; i++)
        cap_step(b);
}

/* STATE, COUNT and reader 0 bits 31:0 of address 0 after a stop */
typedef struct {
    uint32_t state_at_stop;
    uint32_t state;
    uint32_t count;
    uint32_t wrapped;
    uint32_t oldest;
    uint32_t data0;
} cap_res_t;

static void cap_finish(cap_bench_t *b, cap_res_t *r)
{
    uint32_t st;
    cap_write(b, A_CMD, CMD_CAP_STOP);
    r->state_at_stop = cap_read(b, A_CAP_STATUS) & 3u;
    cap_step(b);
    st = cap_read(b, A_CAP_STATUS);
    r->state = st & 3u;
    r->wrapped = (st >> 3) & 1u;
    r->oldest = (st >> 4) & 0x7FFu;
    r->count = (st >> 16) & 0xFFFu;
    r->data0 = cap_read(b, A_CAP_DATA0);
    urn_model_free(b->m);
}

static void cap_checks(int *errors)
{
    cap_bench_t b;
    cap_res_t r;
    long c, t;
    int i;

    /* START_EN clear, stop on the cycle after the arm */
    cap_open(&b);
    cap_write(&b, A_CAP_CTRL, 0u);
    c = b.cycle;
    cap_write(&b, A_CMD, CMD_CAP_ARM);
    cap_finish(&b, &r);
    printf("capture stop at c + 1: state %u/%u count %u data0 %08x\n", r.state_at_stop,
           r.state, r.count, r.data0);
    check("stop at c + 1: STOPPED, COUNT 1",
          r.state_at_stop == 1 && r.state == 3 && r.count == 1 && !r.wrapped && r.oldest == 0,
          errors);
    check("stop at c + 1: the beat of cycle c at 0", r.data0 == (uint32_t)b.port[(c - 1) % 64],
          errors);

    /* start event on the cycle before the stop */
    cap_open(&b);
    cap_write(&b, A_CAP_CTRL, CAP_START_EN | (ZONE_INVALID << 8));
    cap_write(&b, A_CMD, CMD_CAP_ARM);
    b.rd_gate = 1;
    for (i = 0; i < 8 && !(urn_model_probe(b.m, URN_PROBE_STATUS) & (1 << ZONE_INVALID)); i++)
        cap_step(&b);
    t = b.cycle - 1;
    cap_finish(&b, &r);
    printf("capture start at c' - 1: state %u/%u count %u data0 %08x\n", r.state_at_stop,
           r.state, r.count, r.data0);
    check("start at c' - 1: ARMED on c', then COUNT 1",
          i < 8 && r.state_at_stop == 1 && r.state == 3 && r.count == 1, errors);
    check("start at c' - 1: beat of c' - 1 at 0",
          r.data0 == (uint32_t)b.port[(t - 1) % 64], errors);

    /* no start before the stop */
    cap_open(&b);
    cap_write(&b, A_CAP_CTRL, CAP_START_EN | (ZONE_INVALID << 8));
    cap_write(&b, A_CMD, CMD_CAP_ARM);
    for (i = 0; i < 3; i++)
        cap_step(&b);
    cap_finish(&b, &r);
    printf("capture without start: state %u/%u count %u\n", r.state_at_stop, r.state, r.count);
    check("no start: STOPPED, COUNT 0", r.state == 3 && r.count == 0, errors);
}

/* ============================================================================
 * Prefetch timing under table reads, section 2.6
 * ============================================================================
 */

#define A_STATUS        0x00C
#define A_ZONE          0x800
#define COPY_VALID      (1u << 5)

static void prefetch_checks(int *errors)
{
    cap_bench_t b;
    long r, first = -1;
    int i;

    /* zone change on cycle r, then a table read on every cycle */
    cap_open(&b);
    b.zone = 6;
    r = b.cycle;
    for (i = 0; i < 24 && first < 0; i++) {
        cap_step(&b);
        if (b.cycle - 1 > r && (cap_read(&b, A_STATUS) & COPY_VALID))
            first = b.cycle - 1;
        cap_read(&b, A_ZONE + 64 * 6 + 4 * (i % 16));
    }
    urn_model_free(b.m);
    printf("prefetch: zone change on %ld, COPY_VALID first on %ld\n", r, first);
    check("prefetch: COPY_VALID on r + 18 under reads", first == r + 18, errors);
}

/* COPY_VALID on cycles r to r + 59 after a zone change on r, with a commit
   burst decoded on r + lead (none when lead < 0) */
static void burst_run(int lead, uint8_t *valid, long *commit)
{
    cap_bench_t b;
    long r;
    int i;

    cap_open(&b);
    cap_write(&b, A_ZONE + 64 * 7, 0x1234u);
    cap_step(&b);
    b.zone = 6;
    r = b.cycle;
    *commit = lead < 0 ? -1 : r + lead + 17;
    for (i = 0; i < 60; i++) {
        if (b.cycle == *commit)
            urn_model_apb_write(b.m, A_CMD, CMD_COMMIT, 0xF);
        cap_step(&b);
        valid[i] = (cap_read(&b, A_STATUS) & COPY_VALID) != 0;
        if (b.cycle - 1 == r + lead)
            urn_model_apb_decode(b.m, A_CMD, CMD_COMMIT, 0xF);
    }
    urn_model_free(b.m);
    *commit -= r;
}

static int first_valid(const uint8_t *valid, int from)
{
    int i;
    for (i = from; i < 60; i++)
        if (valid[i])
            return i;
    return -1;
}

static void burst_checks(int *errors)
{
    uint8_t valid[60];
    long c;
    int i, kept = 1;

    /* burst on r + 5 to r + 20 cuts the copy */
    burst_run(4, valid, &c);
    printf("burst on r + 5: commit on r + %ld, COPY_VALID first on r + %d\n", c,
           first_valid(valid, 1));
    check("burst in the prefetch: copy on c + 18", first_valid(valid, 1) == c + 18, errors);

    /* burst after the copy completed keeps it until c */
    burst_run(20, valid, &c);
    for (i = 18; i <= c; i++)
        kept &= valid[i];
    printf("burst on r + 21: commit on r + %ld, COPY_VALID again on r + %d\n", c,
           first_valid(valid, (int)c + 2));
    check("burst after the copy: kept, again c + 18",
          kept && !valid[c + 1] && first_valid(valid, (int)c + 1) == c + 18, errors);
}

/* ============================================================================
 * Register readback, sections 2.3 and 2.6
 * ============================================================================
 */

static uint32_t write_read(int readers, int addr, uint32_t data, int commit)
{
    void *m = urn_model_create(readers);
    int d = 0, i;

    for (i = 0; i < 4; i++)
        urn_model_reset(m);
    for (i = 0; i < 2; i++)
        urn_model_cycle(m, 0, 0, 0, 7, 0, 0, 0, 0, 1);
    apb(m, addr, data);
    if (commit)
        apb(m, 0x008, 1u);
    urn_model_apb_read(m, addr, &d);
    urn_model_free(m);
    return (uint32_t)d;
}

static void readback_checks(int *errors)
{
    uint32_t w15_3 = write_read(3, 0x800 + 64 * 3 + 4 * 15, 0xFFFFFFFFu, 1);
    uint32_t w15_2 = write_read(2, 0x800 + 64 * 3 + 4 * 15, 0xFFFFFFFFu, 1);
    uint32_t ie_3 = write_read(3, 0x018, 0xFFFFFFFFu, 0);
    uint32_t ie_2 = write_read(2, 0x018, 0xFFFFFFFFu, 0);

    printf("readback: zone word 15 %08x %08x, INT_ENABLE %08x %08x\n", w15_3, w15_2, ie_3,
           ie_2);
    check("zone word 15 keeps 31:16, 12:8 and 4:0", w15_3 == 0xFFFF1F1Fu && w15_2 == 0xFFFF1F1Fu,
          errors);
    check("INT_ENABLE drops reader 2 in two readers", ie_3 == 0x03FFFFFFu && ie_2 == 0x03BBBFFFu,
          errors);
}

int urn_model_smoke(int verbose)
{
    run_cfg_t c;
    run_res_t r;
    int errors = 0;

    make_bits();

    /* whole sector, three readers */
    memset(&c, 0, sizeof(c));
    c.readers = 3;
    c.rg_beats = SECTOR_BEATS;
    c.sectors = 1;
    run(&c, &r, verbose);
    printf("three readers: beats %ld samples %ld data %ld status 0x%llx\n", r.beats,
           r.samples, r.data, (long long)r.status);
    check("one sector start, one sync, one tlast", r.sos == 1 && r.sync == 1 && r.last == 1,
          &errors);
    check("data samples equal the data length", r.data == DATA_BITS, &errors);
    check("no error status", r.status == 0, &errors);
    check("tkeep contiguous, nothing pending", r.tkeep_bad == 0 && r.pending == 0, &errors);

    /* same sector, two readers */
    c.readers = 2;
    run(&c, &r, 0);
    printf("two readers: beats %ld samples %ld data %ld status 0x%llx\n", r.beats, r.samples,
           r.data, (long long)r.status);
    check("two readers: data length and no error", r.data == DATA_BITS && r.status == 0,
          &errors);

    /* read gate falls in the data phase */
    c.readers = 3;
    c.rg_beats = 150;
    run(&c, &r, 0);
    printf("abort: beats %ld samples %ld data %ld status 0x%llx\n", r.beats, r.samples,
           r.data, (long long)r.status);
    check("abort: ABORT set, one tlast with erasure",
          (r.status & 0x10) && r.last == 1 && r.last_erase == 1, &errors);
    check("abort: fewer data samples than the length", r.data > 0 && r.data < DATA_BITS,
          &errors);

    /* long stall: overflow, then a lost sector behind it */
    c.rg_beats = SECTOR_BEATS;
    c.sectors = 2;
    c.stall_from = 20;
    c.stall_to = 5 * SECTOR_BEATS / 2;
    run(&c, &r, 0);
    printf("overflow: beats %ld samples %ld markers %d status 0x%llx\n", r.beats, r.samples,
           r.markers, (long long)r.status);
    check("overflow: OVERFLOW set", (r.status & 0x80) != 0, &errors);
    check("overflow: every sector closes with tlast", r.last == 2, &errors);
    check("overflow: lost sector sent as one marker", r.markers == 1, &errors);

    cap_checks(&errors);
    prefetch_checks(&errors);
    burst_checks(&errors);
    readback_checks(&errors);

    printf("%s model smoke, %d errors\n", errors ? "FAIL" : "PASS", errors);
    return errors;
}

#ifndef URN_SMOKE_NO_MAIN
int main(void)
{
    return urn_model_smoke(getenv("SMOKE_VERBOSE") != NULL) ? 1 : 0;
}
#endif
