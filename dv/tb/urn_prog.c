/* ============================================================================
 * urn_prog.c
 * APB programming sequences for the testbench
 * ============================================================================
 */

#include "urn_prog.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "../gen/urn_gen.h"
#include "../../sw/urn_tdmr_regs.h"

#define PROG_ZONES        32
#define PROG_ZONE_WORDS   16
#define PROG_PRESETS      4
#define PROG_READERS      3
#define PROG_TAPS         16
#define PROG_TARGET_TAPS  5
#define PROG_QUEUE        8192

/* ============================================================================
 * Access queue
 * ============================================================================
 */

typedef struct {
    int op;
    int addr;
    int data;
    int strb;
    int expect_err;
} prog_access_t;

static prog_access_t queue[PROG_QUEUE];
static int queue_head;
static int queue_tail;

void urn_prog_clear(void)
{
    queue_head = 0;
    queue_tail = 0;
}

void urn_prog_raw(int op, int addr, int data, int strb, int expect_err)
{
    if (queue_tail == PROG_QUEUE) {
        if (queue_head == 0) {
            return;
        }
        memmove(queue, queue + queue_head, sizeof(prog_access_t) * (size_t)(queue_tail - queue_head));
        queue_tail -= queue_head;
        queue_head = 0;
    }
    prog_access_t *a = &queue[queue_tail++];
    a->op = op;
    a->addr = addr;
    a->data = data;
    a->strb = strb;
    a->expect_err = expect_err;
}

int urn_prog_next(int *op, int *addr, int *data, int *strb, int *expect_err)
{
    if (queue_head == queue_tail) {
        return 0;
    }
    prog_access_t *a = &queue[queue_head++];
    *op = a->op;
    *addr = a->addr;
    *data = a->data;
    *strb = a->strb;
    *expect_err = a->expect_err;
    return 1;
}

static void write_reg(int addr, uint32_t data)
{
    urn_prog_raw(URN_PROG_WRITE, addr, (int)data, 0xf, 0);
}

/* ============================================================================
 * Addresses and status bits
 * ============================================================================
 */

int urn_prog_addr(int reg)
{
    switch (reg) {
    case URN_PROG_REG_INFO:       return URN_INFO;
    case URN_PROG_REG_CTRL:       return URN_CTRL;
    case URN_PROG_REG_CMD:        return URN_CMD;
    case URN_PROG_REG_STATUS:     return URN_STATUS;
    case URN_PROG_REG_STICKY:     return URN_STICKY;
    case URN_PROG_REG_INT_STATUS: return URN_INT_STATUS;
    case URN_PROG_REG_INT_ENABLE: return URN_INT_ENABLE;
    case URN_PROG_REG_STAGE:      return URN_STAGE;
    case URN_PROG_REG_DROP_COUNT: return URN_DROP_COUNT;
    case URN_PROG_REG_TA_COUNT0:  return URN_TA_COUNT0;
    case URN_PROG_REG_ZONE0:      return URN_ZONE_ADDR(0, 0);
    default:
        /* the hole after the data-length register */
        return URN_DATA_LEN + 4;
    }
}

/* registers by name for the reader and capture tests, index as reader,
 * tap pair or word; -1 for an unknown name */
int urn_prog_addr_name(const char *name, int index)
{
    static const struct {
        const char *name;
        int         addr;
        int         stride;
    } map[] = {
        {"STATUS", URN_STATUS, 0},           {"STICKY", URN_STICKY, 0},
        {"INT_STATUS", URN_INT_STATUS, 0},   {"CTRL", URN_CTRL, 0},
        {"CMD", URN_CMD, 0},                 {"TA_COUNT", URN_TA_COUNT0, 4},
        {"DROP_COUNT", URN_DROP_COUNT, 0},   {"COMB_SAT_COUNT", URN_COMB_SAT_COUNT, 0},
        {"MON_MSE", URN_MON_MSE, 0},         {"MON_POWER", URN_MON_POWER, 0},
        {"MON_SNR", URN_MON_SNR, 0},         {"OFFSET", URN_OFFSET0, 4},
        {"COEF_SNAP", URN_COEF_SNAP_BASE, 4}, {"TARGET_SNAP", URN_TARGET_SNAP_BASE, 4},
        {"ZONE", URN_ZONE_BASE, 4},          {"CAP_CTRL", URN_CAP_CTRL, 0},
        {"CAP_STATUS", URN_CAP_STATUS, 0},   {"CAP_ADDR", URN_CAP_ADDR, 0},
        {"CAP_DATA", URN_CAP_DATA0, 4},
    };
    size_t i;
    for (i = 0; i < sizeof(map) / sizeof(map[0]); i++)
        if (strcmp(map[i].name, name) == 0)
            return map[i].addr + map[i].stride * index;
    return -1;
}

/* snapshot word p of branch r, or of the target for r below zero */
int urn_prog_snap_addr(int r, int p)
{
    if (r < 0) {
        return (int)URN_TARGET_SNAP_ADDR(p);
    }
    return (int)URN_COEF_SNAP_ADDR(r, p);
}

static int reader_bit(uint32_t mask, uint32_t shift, int reader)
{
    return (int)(mask & (1u << (shift + (uint32_t)reader)));
}

int urn_prog_event_mask(int event, int reader)
{
    switch (event) {
    case URN_PROG_EV_SECTOR_START: return URN_EV_SECTOR_START_MASK;
    case URN_PROG_EV_SYNC_FOUND:   return URN_EV_SYNC_FOUND_MASK;
    case URN_PROG_EV_SECTOR_DONE:  return URN_EV_SECTOR_DONE_MASK;
    case URN_PROG_EV_MON_DONE:     return URN_EV_MON_DONE_MASK;
    case URN_PROG_EV_ABORT:        return URN_EV_ABORT_MASK;
    case URN_PROG_EV_SERVO:        return URN_EV_SERVO_MASK;
    case URN_PROG_EV_NO_SYNC:      return URN_EV_NO_SYNC_MASK;
    case URN_PROG_EV_OVERFLOW:     return URN_EV_OVERFLOW_MASK;
    case URN_PROG_EV_ZONE_LATE:    return URN_EV_ZONE_LATE_MASK;
    case URN_PROG_EV_TARGET_SAT:   return URN_EV_TARGET_SAT_MASK;
    case URN_PROG_EV_COMB_SAT:     return URN_EV_COMB_SAT_MASK;
    case URN_PROG_EV_COEF_SAT:     return reader_bit(URN_EV_COEF_SAT_MASK, URN_EV_COEF_SAT_SHIFT, reader);
    case URN_PROG_EV_DEAD:         return reader_bit(URN_EV_DEAD_MASK, URN_EV_DEAD_SHIFT, reader);
    case URN_PROG_EV_TA:           return reader_bit(URN_EV_TA_MASK, URN_EV_TA_SHIFT, reader);
    default:                       return 0;
    }
}

/* ============================================================================
 * Global registers
 * ============================================================================
 */

#define FIELD(reg, field, value) \
    ((((uint32_t)(value)) << reg##_##field##_SHIFT) & reg##_##field##_MASK)

void urn_prog_ctrl(int enable, int freeze_mask, int mon_window)
{
    uint32_t v = FIELD(URN_CTRL, ENABLE, enable);
    v |= FIELD(URN_CTRL, FREEZE_DC, freeze_mask >> 0);
    v |= FIELD(URN_CTRL, FREEZE_GAIN, freeze_mask >> 1);
    v |= FIELD(URN_CTRL, FREEZE_TIMING, freeze_mask >> 2);
    v |= FIELD(URN_CTRL, FREEZE_ALIGN, freeze_mask >> 3);
    v |= FIELD(URN_CTRL, FREEZE_TARGET, freeze_mask >> 4);
    v |= FIELD(URN_CTRL, FREEZE_COEF, freeze_mask >> 5);
    v |= FIELD(URN_CTRL, MON_WINDOW, mon_window);
    write_reg(URN_CTRL, v);
}

void urn_prog_cmd(int commit, int snapshot, int preset_req, int clear_counters,
                  int discard)
{
    uint32_t v = FIELD(URN_CMD, COMMIT, commit != 0);
    v |= FIELD(URN_CMD, SNAPSHOT, snapshot != 0);
    v |= FIELD(URN_CMD, PRESET_REQ, preset_req != 0);
    v |= FIELD(URN_CMD, CLEAR_COUNTERS, clear_counters != 0);
    v |= FIELD(URN_CMD, DISCARD, discard != 0);
    write_reg(URN_CMD, v);
}

void urn_prog_commit(void)
{
    urn_prog_cmd(1, 0, 0, 0, 0);
}

void urn_prog_int_enable(int mask)
{
    write_reg(URN_INT_ENABLE, (uint32_t)mask);
}

void urn_prog_sector_fmt(int preamble_len, int sync_pattern, int sync_len,
                         int sync_tol, int sync_window, int data_len)
{
    uint32_t fmt = FIELD(URN_SECTOR_FMT, PREAMBLE_LEN, preamble_len);
    fmt |= FIELD(URN_SECTOR_FMT, SYNC_LEN, sync_len);
    fmt |= FIELD(URN_SECTOR_FMT, SYNC_TOL, sync_tol);
    write_reg(URN_SECTOR_FMT, fmt);
    write_reg(URN_SYNC_PATTERN, FIELD(URN_SYNC_PATTERN, SYNC_PATTERN, (uint32_t)sync_pattern));
    write_reg(URN_SYNC_WINDOW, FIELD(URN_SYNC_WINDOW, SYNC_WINDOW, sync_window));
    write_reg(URN_DATA_LEN, FIELD(URN_DATA_LEN, DATA_LEN, data_len));
}

/* ============================================================================
 * Zone entries
 * ============================================================================
 */

typedef struct {
    int64_t value[URN_PROG_ZF_COUNT][PROG_TARGET_TAPS];
} prog_zone_t;

static prog_zone_t zone_image[PROG_ZONES];

/* where each field lives in an entry */
typedef struct {
    int      field;
    int      arg;
    uint32_t word;
    uint32_t shift;
    uint32_t mask;
} prog_zone_map_t;

#define ZMAP(code, arg, name) \
    { code, arg, URN_ZW_##name##_WORD, URN_ZW_##name##_SHIFT, URN_ZW_##name##_MASK }

static const prog_zone_map_t zone_map[] = {
    ZMAP(URN_PROG_ZF_PERIOD,      0, PERIOD),
    ZMAP(URN_PROG_ZF_RATE,        0, RATE),
    ZMAP(URN_PROG_ZF_DELAY,       0, DELAY0),
    ZMAP(URN_PROG_ZF_DELAY,       1, DELAY1),
    ZMAP(URN_PROG_ZF_DELAY,       2, DELAY2),
    ZMAP(URN_PROG_ZF_READER_EN,   0, READER_EN),
    ZMAP(URN_PROG_ZF_PRESET_SEL,  0, PRESET_SEL),
    ZMAP(URN_PROG_ZF_TARGET_LEN,  0, TARGET_LEN),
    ZMAP(URN_PROG_ZF_FIR_TAPS,    0, FIR_TAPS0),
    ZMAP(URN_PROG_ZF_FIR_TAPS,    1, FIR_TAPS1),
    ZMAP(URN_PROG_ZF_FIR_TAPS,    2, FIR_TAPS2),
    ZMAP(URN_PROG_ZF_TARGET,      0, TARGET0),
    ZMAP(URN_PROG_ZF_TARGET,      1, TARGET1),
    ZMAP(URN_PROG_ZF_TARGET,      2, TARGET2),
    ZMAP(URN_PROG_ZF_TARGET,      3, TARGET3),
    ZMAP(URN_PROG_ZF_TARGET,      4, TARGET4),
    ZMAP(URN_PROG_ZF_COEF_MU,     0, COEF_MU),
    ZMAP(URN_PROG_ZF_TARGET_MU,   0, TARGET_MU),
    ZMAP(URN_PROG_ZF_ALIGN_MU,    0, ALIGN_MU),
    ZMAP(URN_PROG_ZF_TIMING_KP,   0, TIMING_KP),
    ZMAP(URN_PROG_ZF_TIMING_KI,   0, TIMING_KI),
    ZMAP(URN_PROG_ZF_DC_MU,       0, DC_MU),
    ZMAP(URN_PROG_ZF_GAIN_MU_ACQ, 0, GAIN_MU_ACQ),
    ZMAP(URN_PROG_ZF_GAIN_MU_TRK, 0, GAIN_MU_TRK),
    ZMAP(URN_PROG_ZF_GAIN_TARGET, 0, GAIN_TARGET),
    ZMAP(URN_PROG_ZF_ASYM,        0, ASYM0),
    ZMAP(URN_PROG_ZF_ASYM,        1, ASYM1),
    ZMAP(URN_PROG_ZF_ASYM,        2, ASYM2),
    ZMAP(URN_PROG_ZF_TA_SUM_THR,  0, TA_SUM_THR),
    ZMAP(URN_PROG_ZF_TA_OVL_THR,  0, TA_OVL_THR),
    ZMAP(URN_PROG_ZF_TA_HANG,     0, TA_HANG),
    ZMAP(URN_PROG_ZF_TA_MAX,      0, TA_MAX),
    ZMAP(URN_PROG_ZF_TA_DEAD,     0, TA_DEAD),
    ZMAP(URN_PROG_ZF_DEAD_LEVEL,  0, DEAD_LEVEL),
    ZMAP(URN_PROG_ZF_DEAD_BEATS,  0, DEAD_BEATS),
    ZMAP(URN_PROG_ZF_CORR_THR,    0, CORR_THR),
    ZMAP(URN_PROG_ZF_ZERO_PHASE,  0, ZERO_PHASE),
    ZMAP(URN_PROG_ZF_COEF_MU_TRK, 0, COEF_MU_TRK),
    ZMAP(URN_PROG_ZF_TARGET_MU_TRK, 0, TARGET_MU_TRK),
    ZMAP(URN_PROG_ZF_MU_SWITCH,   0, MU_SWITCH),
    ZMAP(URN_PROG_ZF_READER_RANK, 0, READER_RANK0),
    ZMAP(URN_PROG_ZF_READER_RANK, 1, READER_RANK1),
    ZMAP(URN_PROG_ZF_READER_RANK, 2, READER_RANK2),
};

#undef ZMAP

void urn_prog_zone_field(int zone, int field, int arg, int value)
{
    if (zone < 0 || zone >= PROG_ZONES || field < 0 || field >= URN_PROG_ZF_COUNT ||
        arg < 0 || arg >= PROG_TARGET_TAPS) {
        return;
    }
    zone_image[zone].value[field][arg] = value;
}

void urn_prog_zone_delay(int zone, int r, double samples)
{
    urn_prog_zone_field(zone, URN_PROG_ZF_DELAY, r, (int)lround(samples * 64.0));
}

/*
 * Timing shifts by rate band, upper band edge first. The bands and shifts
 * are those of the recommended gains of the timing recovery section. The
 * offset steps are the recommended ones of the offset tracking section, one
 * step above the lowest stable shift at the top of each band.
 */
typedef struct {
    double ratio_below;
    int    kp;
    int    ki;
    int    align_mu;
} prog_gain_band_t;

static const prog_gain_band_t gain_bands[] = {
    {0.56, 3, 4, 10},
    {0.79, 4, 5, 11},
    {9.99, 5, 6, 12},
};

static const prog_gain_band_t *gain_band(double ratio)
{
    size_t i;
    for (i = 0; i + 1 < sizeof(gain_bands) / sizeof(gain_bands[0]); i++) {
        if (ratio < gain_bands[i].ratio_below) {
            break;
        }
    }
    return &gain_bands[i];
}

/*
 * Step schedule, chosen on the model alone (dv/gen/urn_tune.c, 4 seeds of an
 * 8,192-bit sector at 40% and 70%): the acquisition steps for the first
 * 1,024 adapted bits, then two shifts smaller. Tracking shifts of 14 to 18
 * gave the same MSE over the second half of the data within 0.05 dB.
 */
#define PROG_COEF_MU       14
#define PROG_TARGET_MU     12
#define PROG_COEF_MU_TRK   16
#define PROG_TARGET_MU_TRK 14
#define PROG_MU_SWITCH     1024

/*
 * Every zone takes a zero_phase of -0.125 sample (Q2.10) to absorb the
 * channel's delay. Chosen on the model alone, it puts the mean phase at the
 * apply beat within 0.04 bit of the settled lock point at 40%, 70% and 97%.
 */
#define PROG_ZERO_PHASE    (-128)

/*
 * The gain target is the mean absolute level of the data, and the preamble's
 * level differs from it, so the preamble adapts the gain no faster than the
 * data. With a shift of 8 in the preamble the gain settled about 1% low at 40%.
 */
#define PROG_GAIN_MU_ACQ   12
#define PROG_GAIN_MU_TRK   12

void urn_prog_zone_defaults(int zone, double ratio, int num_readers)
{
    if (zone < 0 || zone >= PROG_ZONES) {
        return;
    }
    memset(&zone_image[zone], 0, sizeof(prog_zone_t));
    urn_prog_zone_field(zone, URN_PROG_ZF_PERIOD, 0, (int)lround(4194304.0 / ratio));
    urn_prog_zone_field(zone, URN_PROG_ZF_RATE, 0, (int)lround(16777216.0 * ratio));
    urn_prog_zone_field(zone, URN_PROG_ZF_READER_EN, 0, (1 << num_readers) - 1);
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET_LEN, 0, 3);
    for (int r = 0; r < num_readers; r++) {
        urn_prog_zone_field(zone, URN_PROG_ZF_FIR_TAPS, r, 16);
    }
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET, 0, 384);
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET, 1, 192);
    urn_prog_zone_field(zone, URN_PROG_ZF_COEF_MU, 0, PROG_COEF_MU);
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET_MU, 0, PROG_TARGET_MU);
    urn_prog_zone_field(zone, URN_PROG_ZF_COEF_MU_TRK, 0, PROG_COEF_MU_TRK);
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET_MU_TRK, 0, PROG_TARGET_MU_TRK);
    urn_prog_zone_field(zone, URN_PROG_ZF_MU_SWITCH, 0, PROG_MU_SWITCH);
    urn_prog_zone_field(zone, URN_PROG_ZF_ALIGN_MU, 0, gain_band(ratio)->align_mu);
    urn_prog_zone_field(zone, URN_PROG_ZF_TIMING_KP, 0, gain_band(ratio)->kp);
    urn_prog_zone_field(zone, URN_PROG_ZF_TIMING_KI, 0, gain_band(ratio)->ki);
    urn_prog_zone_field(zone, URN_PROG_ZF_DC_MU, 0, 10);
    urn_prog_zone_field(zone, URN_PROG_ZF_GAIN_MU_ACQ, 0, PROG_GAIN_MU_ACQ);
    urn_prog_zone_field(zone, URN_PROG_ZF_GAIN_MU_TRK, 0, PROG_GAIN_MU_TRK);
    urn_prog_zone_field(zone, URN_PROG_ZF_GAIN_TARGET, 0, 40);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_SUM_THR, 0, 120);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_OVL_THR, 0, 4);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_HANG, 0, 8);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_MAX, 0, 256);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_DEAD, 0, 2048);
    urn_prog_zone_field(zone, URN_PROG_ZF_DEAD_LEVEL, 0, 2);
    urn_prog_zone_field(zone, URN_PROG_ZF_DEAD_BEATS, 0, 1024);
    urn_prog_zone_field(zone, URN_PROG_ZF_CORR_THR, 0, 64);
    urn_prog_zone_field(zone, URN_PROG_ZF_ZERO_PHASE, 0, PROG_ZERO_PHASE);
}

int urn_prog_zone_word(int zone, int word)
{
    uint32_t v = 0;
    if (zone < 0 || zone >= PROG_ZONES) {
        return 0;
    }
    for (size_t i = 0; i < sizeof(zone_map) / sizeof(zone_map[0]); i++) {
        const prog_zone_map_t *f = &zone_map[i];
        if (f->word == (uint32_t)word) {
            uint32_t x = (uint32_t)zone_image[zone].value[f->field][f->arg];
            v |= (x << f->shift) & f->mask;
        }
    }
    return (int)v;
}

void urn_prog_zone_write(int zone)
{
    if (zone < 0 || zone >= PROG_ZONES) {
        return;
    }
    for (int word = 0; word < PROG_ZONE_WORDS; word++) {
        write_reg((int)URN_ZONE_ADDR(zone, word), (uint32_t)urn_prog_zone_word(zone, word));
    }
}

/* ============================================================================
 * Presets
 * ============================================================================
 */

static int preset_image[PROG_PRESETS][PROG_READERS][PROG_TAPS];

void urn_prog_preset(int set, int r, int tap, int value)
{
    if (set < 0 || set >= PROG_PRESETS || r < 0 || r >= PROG_READERS || tap < 0 || tap >= PROG_TAPS) {
        return;
    }
    preset_image[set][r][tap] = value;
}

int urn_prog_preset_value(int set, int r, int tap)
{
    if (set < 0 || set >= PROG_PRESETS || r < 0 || r >= PROG_READERS || tap < 0 || tap >= PROG_TAPS) {
        return 0;
    }
    return preset_image[set][r][tap];
}

int urn_prog_zone_value(int zone, int field, int arg)
{
    if (zone < 0 || zone >= PROG_ZONES || field < 0 || field >= URN_PROG_ZF_COUNT ||
        arg < 0 || arg >= PROG_TARGET_TAPS) {
        return 0;
    }
    return (int)zone_image[zone].value[field][arg];
}

void urn_prog_preset_write(int set)
{
    for (int r = 0; r < PROG_READERS; r++) {
        for (int p = 0; p < PROG_TAPS / 2; p++) {
            uint32_t v = FIELD(URN_COEF, EVEN, preset_image[set][r][2 * p]) |
                         FIELD(URN_COEF, ODD, preset_image[set][r][2 * p + 1]);
            write_reg((int)URN_PRESET_ADDR(set, r, p), v);
        }
    }
}

static int clamp(long v, long lo, long hi)
{
    return (int)(v < lo ? lo : (v > hi ? hi : v));
}

/*
 * The solver gives coefficients in main-tap units per ADC LSB. The front end
 * scales ADC LSBs by fe_gain, the interpolator adds two fraction bits and the
 * combiner divides by 512, so c = 512 * main * f / (4 * fe_gain).
 */
void urn_prog_preset_from_solver(void *gen, int set, int zone, double fe_gain)
{
    double main_tap = (double)zone_image[zone].value[URN_PROG_ZF_TARGET][0];
    for (int r = 0; r < PROG_READERS; r++) {
        for (int tap = 0; tap < PROG_TAPS; tap++) {
            double f = urn_gen_solve_coef(gen, r, tap);
            urn_prog_preset(set, r, tap, clamp(lround(128.0 * main_tap * f / fe_gain), -2048, 2047));
        }
    }
    for (int tap = 1; tap < PROG_TARGET_TAPS; tap++) {
        double t = urn_gen_solve_target(gen, tap);
        urn_prog_zone_field(zone, URN_PROG_ZF_TARGET, tap, clamp(lround(main_tap * t), -512, 511));
    }
    urn_prog_zone_field(zone, URN_PROG_ZF_PRESET_SEL, 0, set);
}
