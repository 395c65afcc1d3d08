// =============================================================================
// urn_prog_dpi.sv
// APB programming sequences over DPI
// =============================================================================

package urn_prog_dpi_pkg;

  // ===========================================================================
  // Codes shared with urn_prog.h
  // ===========================================================================

  localparam int PROG_WRITE = 0;
  localparam int PROG_READ  = 1;

  localparam int REG_INFO       = 0;
  localparam int REG_CTRL       = 1;
  localparam int REG_CMD        = 2;
  localparam int REG_STATUS     = 3;
  localparam int REG_STICKY     = 4;
  localparam int REG_INT_STATUS = 5;
  localparam int REG_INT_ENABLE = 6;
  localparam int REG_STAGE      = 7;
  localparam int REG_DROP_COUNT = 8;
  localparam int REG_TA_COUNT0  = 9;
  localparam int REG_UNMAPPED   = 10;
  localparam int REG_ZONE0      = 11;

  localparam int EV_SECTOR_START = 0;
  localparam int EV_SYNC_FOUND   = 1;
  localparam int EV_SECTOR_DONE  = 2;
  localparam int EV_MON_DONE     = 3;
  localparam int EV_ABORT        = 4;
  localparam int EV_SERVO        = 5;
  localparam int EV_NO_SYNC      = 6;
  localparam int EV_OVERFLOW     = 7;
  localparam int EV_ZONE_LATE    = 8;
  localparam int EV_TARGET_SAT   = 9;
  localparam int EV_COMB_SAT     = 10;
  localparam int EV_COEF_SAT     = 11;
  localparam int EV_DEAD         = 12;
  localparam int EV_TA           = 13;

  localparam int ZF_PERIOD      = 0;
  localparam int ZF_RATE        = 1;
  localparam int ZF_DELAY       = 2;
  localparam int ZF_READER_EN   = 3;
  localparam int ZF_PRESET_SEL  = 4;
  localparam int ZF_TARGET_LEN  = 5;
  localparam int ZF_FIR_TAPS    = 6;
  localparam int ZF_TARGET      = 7;
  localparam int ZF_COEF_MU     = 8;
  localparam int ZF_TARGET_MU   = 9;
  localparam int ZF_ALIGN_MU    = 10;
  localparam int ZF_TIMING_KP   = 11;
  localparam int ZF_TIMING_KI   = 12;
  localparam int ZF_DC_MU       = 13;
  localparam int ZF_GAIN_MU_ACQ = 14;
  localparam int ZF_GAIN_MU_TRK = 15;
  localparam int ZF_GAIN_TARGET = 16;
  localparam int ZF_ASYM        = 17;
  localparam int ZF_TA_SUM_THR  = 18;
  localparam int ZF_TA_OVL_THR  = 19;
  localparam int ZF_TA_HANG     = 20;
  localparam int ZF_TA_MAX      = 21;
  localparam int ZF_TA_DEAD     = 22;
  localparam int ZF_DEAD_LEVEL  = 23;
  localparam int ZF_DEAD_BEATS  = 24;
  localparam int ZF_CORR_THR    = 25;
  localparam int ZF_ZERO_PHASE  = 26;
  localparam int ZF_COEF_MU_TRK = 27;
  localparam int ZF_TARGET_MU_TRK = 28;
  localparam int ZF_MU_SWITCH   = 29;
  localparam int ZF_READER_RANK = 30;

  // freeze bits of urn_prog_ctrl, in CTRL order from bit 8
  localparam int FREEZE_DC     = 1 << 0;
  localparam int FREEZE_GAIN   = 1 << 1;
  localparam int FREEZE_TIMING = 1 << 2;
  localparam int FREEZE_ALIGN  = 1 << 3;
  localparam int FREEZE_TARGET = 1 << 4;
  localparam int FREEZE_COEF   = 1 << 5;

  // ===========================================================================
  // Queue
  // ===========================================================================

  import "DPI-C" function void urn_prog_clear();
  import "DPI-C" function int urn_prog_next(
    output int op,
    output int addr,
    output int data,
    output int strb,
    output int expect_err
  );
  import "DPI-C" function void urn_prog_raw(
    input int op,
    input int addr,
    input int data,
    input int strb,
    input int expect_err
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  import "DPI-C" function int urn_prog_addr(input int reg_code);
  import "DPI-C" function int urn_prog_event_mask(
    input int event_code,
    input int reader
  );
  import "DPI-C" function int urn_prog_snap_addr(
    input int r,
    input int p
  );
  import "DPI-C" function void urn_prog_ctrl(
    input int enable,
    input int freeze_mask,
    input int mon_window
  );
  import "DPI-C" function void urn_prog_cmd(
    input int commit,
    input int snapshot,
    input int preset_req,
    input int clear_counters,
    input int discard
  );
  import "DPI-C" function void urn_prog_commit();
  import "DPI-C" function void urn_prog_int_enable(input int mask);
  import "DPI-C" function void urn_prog_sector_fmt(
    input int preamble_len,
    input int sync_pattern,
    input int sync_len,
    input int sync_tol,
    input int sync_window,
    input int data_len
  );

  // ===========================================================================
  // Zone entries and presets
  // ===========================================================================

  import "DPI-C" function void urn_prog_zone_defaults(
    input int  zone,
    input real ratio,
    input int  num_readers
  );
  import "DPI-C" function void urn_prog_zone_field(
    input int zone,
    input int field,
    input int arg,
    input int value
  );
  import "DPI-C" function void urn_prog_zone_delay(
    input int  zone,
    input int  r,
    input real samples
  );
  import "DPI-C" function void urn_prog_zone_write(input int zone);
  import "DPI-C" function int urn_prog_zone_word(
    input int zone,
    input int word
  );
  import "DPI-C" function void urn_prog_preset(
    input int set,
    input int r,
    input int tap,
    input int value
  );
  import "DPI-C" function void urn_prog_preset_write(input int set);
  import "DPI-C" function int urn_prog_preset_value(
    input int set,
    input int r,
    input int tap
  );
  import "DPI-C" function int urn_prog_zone_value(
    input int zone,
    input int field,
    input int arg
  );
  import "DPI-C" function void urn_prog_preset_from_solver(
    input chandle gen,
    input int     set,
    input int     zone,
    input real    fe_gain
  );

endpackage
