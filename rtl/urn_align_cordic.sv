// =============================================================================
// urn_align_cordic.sv
// Pipelined vectoring CORDIC on a normalized word
// =============================================================================

`include "urn_assert.svh"

module urn_align_cordic
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned IN_W    = 16,
  parameter int unsigned SHIFT_W = 4,
  parameter int unsigned MAG_W   = IN_W + 2,
  parameter int unsigned STAGES  = 5          // fewer puts the extra iterations in the first stages
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic signed [   IN_W-1:0] re_i,
  input  logic signed [   IN_W-1:0] im_i,
  input  logic        [SHIFT_W-1:0] shift_i,  // normalization shift, restored on the magnitude
  output logic        [       15:0] phase_o,
  output logic        [  MAG_W-1:0] mag_o
);

  localparam int unsigned ITERS = 10;
  localparam int unsigned XY_W = IN_W + 2;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic [15:0] angle_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // atan(2^-k) in units of 2^-16 cycle
  localparam angle_t [ITERS-1:0] Atan = {
    16'd20, 16'd41, 16'd81, 16'd163, 16'd326, 16'd651, 16'd1297, 16'd2555, 16'd4836, 16'd8192
  };

  // ===========================================================================
  // Prerotation
  // ===========================================================================

  xy_t    x_in;
  xy_t    y_in;
  angle_t z_in;

  // one's complement keeps the prerotation off the adder path
  always_comb begin
    x_in = xy_t'(re_i);
    y_in = xy_t'(im_i);
    z_in = '0;
    if (x_in < 0) begin
      x_in = ~x_in;
      y_in = ~y_in;
      z_in = 16'h8000;
    end
  end

  // ===========================================================================
  // Iterations, two to four per stage
  // ===========================================================================

  // first iteration of stage s
  function automatic int unsigned first_iter(input int unsigned s);
    int unsigned each;
    int unsigned extra;
    each  = ITERS / STAGES;
    extra = ITERS % STAGES;
    return each * s + ((s < extra) ? s : extra);
  endfunction

  xy_t    [  STAGES:0] x_q;
  // the residual y of the last stage is not needed
  // verilator lint_off UNUSEDSIGNAL
  xy_t    [  STAGES:0] y_q;
  // verilator lint_on UNUSEDSIGNAL
  angle_t [  STAGES:0] z_q;
  shift_t [STAGES-1:0] shift_q;
  logic   [ MAG_W-1:0] mag_q;

  assign x_q[0]     = x_in;
  assign y_q[0]     = y_in;
  assign z_q[0]     = z_in;
  assign shift_q[0] = shift_i;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    xy_t    x_d;
    xy_t    y_d;
    angle_t z_d;

    localparam int unsigned First = first_iter(s);
    localparam int unsigned Count = first_iter(s + 1) - First;

    always_comb begin
      xy_t x_next;
      x_d = x_q[s];
      y_d = y_q[s];
      z_d = z_q[s];
      for (int unsigned step = 0; step < Count; step++) begin
        if (y_d >= 0) begin
          x_next = x_d + (y_d >>> (First + step));
          y_d    = y_d - (x_d >>> (First + step));
          z_d    = z_d + Atan[First+step];
        end else begin
          x_next = x_d - (y_d >>> (First + step));
          y_d    = y_d + (x_d >>> (First + step));
          z_d    = z_d - Atan[First+step];
        end
        x_d = x_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        x_q[s+1] <= '0;
        y_q[s+1] <= '0;
        z_q[s+1] <= '0;
      end else begin
        x_q[s+1] <= x_d;
        y_q[s+1] <= y_d;
        z_q[s+1] <= z_d;
      end
    end

    if (s < STAGES - 1) begin : g_shift
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shift_q[s+1] <= '0;
        end else begin
          shift_q[s+1] <= shift_q[s];
        end
      end
    end else begin : g_mag
      logic [MAG_W-1:0] mag_d;

      // the magnitude takes its shift back in the last stage
      always_comb begin
        mag_d           = '0;
        mag_d[XY_W-1:0] = unsigned'(x_d);
        mag_d           = mag_d << shift_q[s];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          mag_q <= '0;
        end else begin
          mag_q <= mag_d;
        end
      end
    end
  end

  assign phase_o = z_q[STAGES];
  assign mag_o   = mag_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(iterations_fit, STAGES >= 3 && STAGES <= 5)
  `URN_STATIC_ASSERT(magnitude_fits, MAG_W >= XY_W - 1)
  `URN_ASSERT(magnitude_positive, !x_q[STAGES][XY_W-1])
  `URN_ASSERT_KNOWN(phase_known, phase_o)

endmodule
