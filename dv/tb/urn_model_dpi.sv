// =============================================================================
// urn_model_dpi.sv
// Reference model calls over DPI
// =============================================================================

package urn_model_dpi_pkg;

  // ===========================================================================
  // Model calls
  // ===========================================================================

  import "DPI-C" function chandle urn_model_create(input int num_readers);
  import "DPI-C" function void urn_model_reset(input chandle m);
  import "DPI-C" function void urn_model_apb_write(
    input chandle m,
    input int     addr,
    input int     data,
    input int     strb
  );
  import "DPI-C" function void urn_model_apb_decode(
    input chandle m,
    input int     addr,
    input int     data,
    input int     strb
  );
  import "DPI-C" function int urn_model_apb_read(
    input  chandle m,
    input  int     addr,
    output int     data
  );
  import "DPI-C" function void urn_model_cycle(
    input chandle m,
    input longint rdr0,
    input longint rdr1,
    input longint rdr2,
    input int     valid_mask,
    input int     overload_mask,
    input int     rd_gate,
    input int     servo_gate,
    input int     zone,
    input int     tready
  );
  import "DPI-C" function int urn_model_out(
    input  chandle m,
    output longint tdata,
    output int     tkeep,
    output int     tuser,
    output int     tlast
  );
  import "DPI-C" function longint urn_model_probe(
    input chandle m,
    input int     what
  );

  // ===========================================================================
  // Probe codes
  // ===========================================================================

  localparam int PROBE_NCO_INSTANTS = 0;
  localparam int PROBE_OFFSET       = 1;
  localparam int PROBE_PHASE        = 2;
  localparam int PROBE_PERIOD       = 3;
  localparam int PROBE_SEQ_STATE    = 4;
  localparam int PROBE_OUT_BEATS    = 5;
  localparam int PROBE_FIFO_LEVEL   = 6;
  localparam int PROBE_SECTORS      = 7;
  localparam int PROBE_STATUS       = 8;
  localparam int PROBE_COEF         = 9;
  localparam int PROBE_TARGET       = 10;
  localparam int PROBE_MASK         = 11;
  localparam int PROBE_DROPPED      = 12;
  localparam int PROBE_OUT_SAMPLES  = 13;
  localparam int PROBE_COMB_SAMPLES = 14;
  localparam int PROBE_PENDING      = 15;
  localparam int PROBE_CYCLES       = 16;
  localparam int PROBE_IRQ          = 19;
  localparam int PROBE_QUAL         = 20;
  localparam int PROBE_FIGURE       = 21;
  localparam int PROBE_WEIGHT       = 22;
  localparam int PROBE_REFINE       = 23;
  localparam int PROBE_REF_PERIOD   = 24;
  localparam int PROBE_REF_PHASE    = 25;
  localparam int PROBE_SLIP         = 26;
  localparam int PROBE_COMB_IN      = 27;
  localparam int PROBE_COMB_LANES   = 28;

  // reader number of a per-reader probe
  function automatic int probe_reader(int what, int reader);
    return what | (reader << 8);
  endfunction

endpackage
