/* ============================================================================
 * urn_prog.h
 * APB programming sequences for the testbench
 * ============================================================================
 */

#ifndef URN_PROG_H
#define URN_PROG_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* kinds of queued accesses */
enum urn_prog_op_e {
    URN_PROG_WRITE = 0,
    URN_PROG_READ  = 1
};

/* registers a test may name */
enum urn_prog_reg_e {
    URN_PROG_REG_INFO       = 0,
    URN_PROG_REG_CTRL       = 1,
    URN_PROG_REG_CMD        = 2,
    URN_PROG_REG_STATUS     = 3,
    URN_PROG_REG_STICKY     = 4,
    URN_PROG_REG_INT_STATUS = 5,
    URN_PROG_REG_INT_ENABLE = 6,
    URN_PROG_REG_STAGE      = 7,
    URN_PROG_REG_DROP_COUNT = 8,
    URN_PROG_REG_TA_COUNT0  = 9,
    URN_PROG_REG_UNMAPPED   = 10, /* an address outside the map */
    URN_PROG_REG_ZONE0      = 11  /* word 0 of zone entry 0 */
};

/* sticky and interrupt status bits */
enum urn_prog_event_e {
    URN_PROG_EV_SECTOR_START = 0,
    URN_PROG_EV_SYNC_FOUND   = 1,
    URN_PROG_EV_SECTOR_DONE  = 2,
    URN_PROG_EV_MON_DONE     = 3,
    URN_PROG_EV_ABORT        = 4,
    URN_PROG_EV_SERVO        = 5,
    URN_PROG_EV_NO_SYNC      = 6,
    URN_PROG_EV_OVERFLOW     = 7,
    URN_PROG_EV_ZONE_LATE    = 8,
    URN_PROG_EV_TARGET_SAT   = 9,
    URN_PROG_EV_COMB_SAT     = 10,
    URN_PROG_EV_COEF_SAT     = 11, /* reader in the argument */
    URN_PROG_EV_DEAD         = 12,
    URN_PROG_EV_TA           = 13
};

/* zone entry fields; reader fields take the reader as the argument */
enum urn_prog_zone_field_e {
    URN_PROG_ZF_PERIOD = 0,
    URN_PROG_ZF_RATE,
    URN_PROG_ZF_DELAY,
    URN_PROG_ZF_READER_EN,
    URN_PROG_ZF_PRESET_SEL,
    URN_PROG_ZF_TARGET_LEN,
    URN_PROG_ZF_FIR_TAPS,
    URN_PROG_ZF_TARGET,
    URN_PROG_ZF_COEF_MU,
    URN_PROG_ZF_TARGET_MU,
    URN_PROG_ZF_ALIGN_MU,
    URN_PROG_ZF_TIMING_KP,
    URN_PROG_ZF_TIMING_KI,
    URN_PROG_ZF_DC_MU,
    URN_PROG_ZF_GAIN_MU_ACQ,
    URN_PROG_ZF_GAIN_MU_TRK,
    URN_PROG_ZF_GAIN_TARGET,
    URN_PROG_ZF_ASYM,
    URN_PROG_ZF_TA_SUM_THR,
    URN_PROG_ZF_TA_OVL_THR,
    URN_PROG_ZF_TA_HANG,
    URN_PROG_ZF_TA_MAX,
    URN_PROG_ZF_TA_DEAD,
    URN_PROG_ZF_DEAD_LEVEL,
    URN_PROG_ZF_DEAD_BEATS,
    URN_PROG_ZF_CORR_THR,
    URN_PROG_ZF_ZERO_PHASE,
    URN_PROG_ZF_COEF_MU_TRK,
    URN_PROG_ZF_TARGET_MU_TRK,
    URN_PROG_ZF_MU_SWITCH,
    URN_PROG_ZF_READER_RANK,
    URN_PROG_ZF_COUNT
};

/* queue */
void urn_prog_clear(void);
int  urn_prog_next(int *op, int *addr, int *data, int *strb, int *expect_err);
void urn_prog_raw(int op, int addr, int data, int strb, int expect_err);

/* addresses and bits */
int  urn_prog_addr(int reg);
int  urn_prog_event_mask(int event, int reader);
int  urn_prog_snap_addr(int r, int p);
int  urn_prog_addr_name(const char *name, int index);

/* global registers */
void urn_prog_ctrl(int enable, int freeze_mask, int mon_window);
void urn_prog_cmd(int commit, int snapshot, int preset_req, int clear_counters,
                  int discard);
void urn_prog_commit(void);
void urn_prog_int_enable(int mask);
void urn_prog_sector_fmt(int preamble_len, int sync_pattern, int sync_len,
                         int sync_tol, int sync_window, int data_len);

/* zone entries: defaults, fields, then the writes of one entry */
void urn_prog_zone_defaults(int zone, double ratio, int num_readers);
void urn_prog_zone_field(int zone, int field, int arg, int value);
void urn_prog_zone_delay(int zone, int r, double samples);
void urn_prog_zone_write(int zone);
int  urn_prog_zone_word(int zone, int word);
int  urn_prog_zone_value(int zone, int field, int arg);

/* presets */
void urn_prog_preset(int set, int r, int tap, int value);
void urn_prog_preset_write(int set);
int  urn_prog_preset_value(int set, int r, int tap);
void urn_prog_preset_from_solver(void *gen, int set, int zone, double fe_gain);

#ifdef __cplusplus
}
#endif

#endif
