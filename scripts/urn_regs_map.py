# =============================================================================
# urn_regs_map.py
# Register map and zone entry layout of the combiner
# =============================================================================

# Each register: (name, byte offset, access, fields). Each field: (name, msb, lsb).
# Ranges are (name, base, end, stride, description).

REGISTERS = [
    ("INFO", 0x000, "RO", [
        ("READERS", 3, 0),
        ("PRESETS", 7, 4),
        ("ZONES", 15, 8),
        ("VERSION", 31, 16),
    ]),
    ("CTRL", 0x004, "RW", [
        ("ENABLE", 0, 0),
        ("FREEZE_DC", 8, 8),
        ("FREEZE_GAIN", 9, 9),
        ("FREEZE_TIMING", 10, 10),
        ("FREEZE_ALIGN", 11, 11),
        ("FREEZE_TARGET", 12, 12),
        ("FREEZE_COEF", 13, 13),
        ("MON_WINDOW", 19, 16),
    ]),
    ("CMD", 0x008, "WO", [
        ("COMMIT", 0, 0),
        ("SNAPSHOT", 1, 1),
        ("PRESET_REQ", 2, 2),
        ("CLEAR_COUNTERS", 3, 3),
        ("DISCARD", 4, 4),
        ("CAP_ARM", 5, 5),
        ("CAP_STOP", 6, 6),
    ]),
    ("STATUS", 0x00C, "RO", [
        ("SEQ_STATE", 2, 0),
        ("ZONE_READY", 4, 4),
        ("COPY_VALID", 5, 5),
        ("RD_GATE", 6, 6),
        ("ENABLED", 7, 7),
        ("COPY_ZONE", 12, 8),
        ("ACTIVE_ZONE", 20, 16),
        ("PRESET_PENDING", 24, 24),
        ("ANCHOR", 29, 28),
        ("TRACK_ANCHOR", 31, 30),
    ]),
    ("STICKY", 0x010, "W1C", "EVENTS"),
    ("INT_STATUS", 0x014, "W1C", "EVENTS"),
    ("INT_ENABLE", 0x018, "RW", "EVENTS"),
    ("STAGE", 0x01C, "RO", [
        ("STAGE_ZONE", 4, 0),
        ("STAGE_MASK", 31, 16),
    ]),
    ("SECTOR_FMT", 0x020, "RW", [
        ("PREAMBLE_LEN", 11, 0),
        ("SYNC_LEN", 21, 16),
        ("SYNC_TOL", 28, 24),
    ]),
    ("SYNC_PATTERN", 0x024, "RW", [("SYNC_PATTERN", 31, 0)]),
    ("SYNC_WINDOW", 0x028, "RW", [("SYNC_WINDOW", 11, 0)]),
    ("DATA_LEN", 0x02C, "RW", [("DATA_LEN", 19, 0)]),
    ("TA_COUNT0", 0x040, "RO", [("COUNT", 15, 0)]),
    ("TA_COUNT1", 0x044, "RO", [("COUNT", 15, 0)]),
    ("TA_COUNT2", 0x048, "RO", [("COUNT", 15, 0)]),
    ("DROP_COUNT", 0x04C, "RO", [("COUNT", 31, 0)]),
    ("COMB_SAT_COUNT", 0x050, "RO", [("COUNT", 31, 0)]),
    ("MON_MSE", 0x060, "RO", [("MSE", 31, 0)]),
    ("MON_POWER", 0x064, "RO", [("POWER", 31, 0)]),
    ("MON_SNR", 0x068, "RO", [("SNR", 15, 0)]),
    ("OFFSET0", 0x070, "RO", [("OFFSET", 18, 0)]),
    ("OFFSET1", 0x074, "RO", [("OFFSET", 18, 0)]),
    ("OFFSET2", 0x078, "RO", [("OFFSET", 18, 0)]),
    ("CAP_CTRL", 0x080, "RW", [
        ("SOURCE", 0, 0),
        ("WRAP", 1, 1),
        ("ERR_SHIFT", 6, 4),
        ("START_SEL", 12, 8),
        ("START_EN", 15, 15),
        ("STOP_SEL", 20, 16),
        ("STOP_EN", 23, 23),
    ]),
    ("CAP_STATUS", 0x084, "RO", [
        ("STATE", 1, 0),
        ("WRAPPED", 3, 3),
        ("OLDEST", 14, 4),
        ("COUNT", 27, 16),
    ]),
    ("CAP_ADDR", 0x088, "RW", [("ADDR", 10, 0)]),
    ("CAP_DATA0", 0x08C, "RO", [("DATA", 31, 0)]),
    ("CAP_DATA1", 0x090, "RO", [("DATA", 31, 0)]),
    ("CAP_DATA2", 0x094, "RO", [("DATA", 31, 0)]),
    ("CAP_DATA3", 0x098, "RO", [("DATA", 31, 0)]),
    ("CAP_DATA4", 0x09C, "RO", [("DATA", 27, 0)]),
]

# bits shared by STICKY, INT_STATUS and INT_ENABLE; reader bits at lsb + r
EVENTS = [
    ("SECTOR_START", 0, 0),
    ("SYNC_FOUND", 1, 1),
    ("SECTOR_DONE", 2, 2),
    ("MON_DONE", 3, 3),
    ("ABORT", 4, 4),
    ("SERVO", 5, 5),
    ("NO_SYNC", 6, 6),
    ("OVERFLOW", 7, 7),
    ("ZONE_LATE", 8, 8),
    ("TARGET_SAT", 9, 9),
    ("COMB_SAT", 10, 10),
    ("ZONE_INVALID", 11, 11),
    ("COEF_SAT", 14, 12),
    ("PERIOD_HELD", 15, 15),
    ("DEAD", 18, 16),
    ("PHASE_UNQUAL", 19, 19),
    ("TA", 22, 20),
    ("OFS_LIMIT", 23, 23),
    ("NO_LOAD", 24, 24),
    ("SLIP", 25, 25),
]

RANGES = [
    ("PRESET", 0x400, 0x600, "RW", "set, reader, tap pair"),
    ("COEF_SNAP", 0x600, 0x660, "RO", "reader, tap pair"),
    ("TARGET_SNAP", 0x680, 0x68C, "RO", "tap pair"),
    ("ZONE", 0x800, 0x1000, "RW", "entry, word"),
]

PRESET_SET_STRIDE = 0x80
PRESET_READER_STRIDE = 0x20
ZONE_ENTRY_STRIDE = 0x40
ZONE_WORD_STRIDE = 0x4

# coefficient pair words: even tap low, odd tap high
COEF_FIELDS = [("COEF_EVEN", 11, 0), ("COEF_ODD", 27, 16)]
TAP_FIELDS = [("TAP_EVEN", 9, 0), ("TAP_ODD", 25, 16)]

# zone entry: (word, field, msb, lsb, signed, reader) with reader None when shared
ZONE_FIELDS = [
    (0, "PERIOD", 23, 0, False, None),
    (1, "RATE", 23, 0, False, None),
    (2, "DELAY0", 11, 0, False, 0),
    (2, "DELAY1", 27, 16, False, 1),
    (3, "DELAY2", 11, 0, False, 2),
    (3, "READER_EN", 18, 16, False, None),
    (3, "PRESET_SEL", 25, 24, False, None),
    (3, "TARGET_LEN", 30, 28, False, None),
    (4, "FIR_TAPS0", 4, 0, False, 0),
    (4, "FIR_TAPS1", 12, 8, False, 1),
    (4, "FIR_TAPS2", 20, 16, False, 2),
    (4, "READER_RANK0", 25, 24, False, 0),
    (4, "READER_RANK1", 27, 26, False, 1),
    (4, "READER_RANK2", 29, 28, False, 2),
    (5, "TARGET0", 9, 0, True, None),
    (5, "TARGET1", 25, 16, True, None),
    (6, "TARGET2", 9, 0, True, None),
    (6, "TARGET3", 25, 16, True, None),
    (7, "TARGET4", 9, 0, True, None),
    (8, "COEF_MU", 3, 0, False, None),
    (8, "TARGET_MU", 7, 4, False, None),
    (8, "ALIGN_MU", 11, 8, False, None),
    (8, "TIMING_KP", 19, 16, False, None),
    (8, "TIMING_KI", 23, 20, False, None),
    (9, "DC_MU", 3, 0, False, None),
    (9, "GAIN_MU_ACQ", 7, 4, False, None),
    (9, "GAIN_MU_TRK", 11, 8, False, None),
    (9, "GAIN_TARGET", 23, 16, False, None),
    (10, "ASYM0", 7, 0, True, 0),
    (10, "ASYM1", 15, 8, True, 1),
    (10, "ASYM2", 23, 16, True, 2),
    (11, "TA_SUM_THR", 9, 0, False, None),
    (11, "TA_OVL_THR", 19, 16, False, None),
    (11, "TA_HANG", 31, 24, False, None),
    (12, "TA_MAX", 11, 0, False, None),
    (12, "TA_DEAD", 27, 16, False, None),
    (13, "DEAD_LEVEL", 7, 0, False, None),
    (13, "DEAD_BEATS", 27, 16, False, None),
    (14, "CORR_THR", 11, 0, False, None),
    (14, "ZERO_PHASE", 27, 16, True, None),
    (15, "COEF_MU_TRK", 4, 0, False, None),
    (15, "TARGET_MU_TRK", 12, 8, False, None),
    (15, "MU_SWITCH", 31, 16, False, None),
]

ZONE_WORDS = 16
