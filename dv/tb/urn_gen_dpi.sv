// =============================================================================
// urn_gen_dpi.sv
// Readback generator and MMSE solver calls over DPI
// =============================================================================

package urn_gen_dpi_pkg;

  // ===========================================================================
  // Codes shared with urn_gen.h
  // ===========================================================================

  localparam int GEN_LORENTZ = 0;
  localparam int GEN_ERF     = 1;

  localparam int GEN_ALIVE     = 0;
  localparam int GEN_NO_SIGNAL = 1;
  localparam int GEN_NO_VALID  = 2;

  localparam int SEC_LEAD     = 0;
  localparam int SEC_PREAMBLE = 1;
  localparam int SEC_SYNC     = 2;
  localparam int SEC_DATA     = 3;
  localparam int SEC_END      = 4;
  localparam int SEC_RISE     = 5;
  localparam int SEC_FALL     = 6;

  // analog low-pass of the generator's default channel
  localparam int  GEN_CTF_ORDER  = 8;
  localparam real GEN_CTF_CUTOFF = 0.5;
  localparam real GEN_CTF_CAP    = 0.37;

  // skew drift of a long sector, samples per 1,000 beats
  localparam real GEN_SKEW_DRIFT = 0.25;

  // ===========================================================================
  // Generator
  // ===========================================================================

  import "DPI-C" function chandle urn_gen_create(
    input int num_readers,
    input int seed
  );
  import "DPI-C" function void urn_gen_free(input chandle g);
  import "DPI-C" function void urn_gen_set_channel(
    input chandle g,
    input real    ratio,
    input real    pw50,
    input int     shape
  );
  import "DPI-C" function void urn_gen_set_amplitude(
    input chandle g,
    input real    peak_lsb
  );
  import "DPI-C" function void urn_gen_set_noise(
    input chandle g,
    input real    sigma_lsb,
    input real    jitter_bits
  );
  import "DPI-C" function void urn_gen_set_reader(
    input chandle g,
    input int     r,
    input real    delay,
    input real    drift,
    input real    w_left,
    input real    w_centre,
    input real    w_right
  );
  import "DPI-C" function void urn_gen_set_reader_pw50(
    input chandle g,
    input int     r,
    input real    pw50
  );
  import "DPI-C" function void urn_gen_set_reader_sir(
    input chandle g,
    input int     r,
    input real    sir_db
  );
  import "DPI-C" function void urn_gen_set_delay_step(
    input chandle g,
    input int     r,
    input int     beat,
    input real    step
  );
  import "DPI-C" function void urn_gen_set_reader_noise(
    input chandle g,
    input int     r,
    input real    scale
  );
  import "DPI-C" function void urn_gen_set_side_preamble(
    input chandle g,
    input int     r,
    input real    weight
  );
  import "DPI-C" function real urn_gen_side_phase(
    input chandle g,
    input int     sector
  );
  import "DPI-C" function void urn_gen_set_filter(
    input chandle g,
    input int     order,
    input real    cutoff_baud,
    input real    cap_sample
  );
  import "DPI-C" function real urn_gen_filter_cutoff(input chandle g);
  import "DPI-C" function void urn_gen_add_ta(
    input chandle g,
    input int     r,
    input int     beat,
    input real    amp_lsb,
    input real    tau_beats
  );
  import "DPI-C" function void urn_gen_add_offset(
    input chandle g,
    input int     r,
    input int     first_beat,
    input int     last_beat,
    input real    lsb
  );
  import "DPI-C" function void urn_gen_set_dead(
    input chandle g,
    input int     r,
    input int     beat,
    input int     mode
  );
  import "DPI-C" function int urn_gen_add_gap(
    input chandle g,
    input int     bits
  );
  import "DPI-C" function int urn_gen_add_sector(
    input chandle g,
    input int     lead_bits,
    input int     preamble_bits,
    input int     sync_pattern,
    input int     sync_len,
    input int     data_bits
  );
  import "DPI-C" function int urn_gen_add_sector_ext(
    input chandle g,
    input int     lead_bits,
    input int     preamble_bits,
    input int     decoy_pattern,
    input int     decoy_len,
    input int     decoy_gap,
    input int     sync_pattern,
    input int     sync_len,
    input int     data_bits
  );
  import "DPI-C" function int urn_gen_add_pattern(
    input chandle g,
    input int     pattern,
    input int     len
  );
  import "DPI-C" function void urn_gen_set_gate_margin(
    input chandle g,
    input int     rise_beats,
    input int     fall_beats
  );
  import "DPI-C" function longint urn_gen_sector_bit(
    input chandle g,
    input int     sector,
    input int     what
  );
  import "DPI-C" function int urn_gen_sector_beat(
    input chandle g,
    input int     sector,
    input int     what
  );
  import "DPI-C" function void urn_gen_step(input chandle g);
  import "DPI-C" function longint urn_gen_beat(input chandle g);
  import "DPI-C" function longint urn_gen_sample(
    input chandle g,
    input int     r
  );
  import "DPI-C" function int urn_gen_valid(
    input chandle g,
    input int     r
  );
  import "DPI-C" function int urn_gen_overload(
    input chandle g,
    input int     r
  );
  import "DPI-C" function int urn_gen_gate(input chandle g);
  import "DPI-C" function real urn_gen_delay(
    input chandle g,
    input int     r
  );
  import "DPI-C" function int urn_gen_bits_in_beat(
    input  chandle g,
    output longint first
  );
  import "DPI-C" function int urn_gen_bit(
    input chandle g,
    input longint k
  );
  import "DPI-C" function real urn_gen_instant(
    input chandle g,
    input longint k
  );
  import "DPI-C" function real urn_gen_reader_instant(
    input chandle g,
    input int     r,
    input longint k
  );
  import "DPI-C" function real urn_gen_clean(
    input chandle g,
    input int     r,
    input real    m
  );
  import "DPI-C" function real urn_gen_filter_noise_rms(input chandle g);

  // ===========================================================================
  // Solver
  // ===========================================================================

  import "DPI-C" function real urn_gen_solve(
    input chandle g,
    input int     taps,
    input int     target_len,
    input int     nbits
  );
  import "DPI-C" function real urn_gen_solve_sector(
    input chandle g,
    input int     sector,
    input int     taps,
    input int     target_len
  );
  import "DPI-C" function real urn_gen_solve_fixed(
    input chandle g,
    input int     taps,
    input int     nbits,
    input real    t1,
    input real    t2
  );
  import "DPI-C" function real urn_gen_solve_sector_fixed(
    input chandle g,
    input int     sector,
    input int     taps,
    input real    t1,
    input real    t2
  );
  import "DPI-C" function real urn_gen_solve_bits(
    input chandle g,
    input longint first_bit,
    input int     nbits,
    input int     taps,
    input int     target_len
  );
  import "DPI-C" function real urn_gen_solve_coef(
    input chandle g,
    input int     r,
    input int     tap
  );
  import "DPI-C" function real urn_gen_solve_target(
    input chandle g,
    input int     tap
  );
  import "DPI-C" function int urn_gen_solve_centre(input chandle g);
  import "DPI-C" function real urn_gen_solve_mean_abs(input chandle g);

endpackage
