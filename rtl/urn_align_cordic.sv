// =============================================================================
// urn_align_cordic.sv
// Pipelined vectoring CORDIC on a normalized word
// =============================================================================

`include "urn_assert.svh"

module urn_align_cordic
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned        IN_W    = 16,
  parameter int unsigned        SHIFT_W = 4,
  parameter int unsigned        MAG_W   = IN_W + 2,
  parameter int unsigned        STAGES  = 5,
  parameter logic        [19:0] SPLIT   = 20'h23221,  // iterations per stage, stage 0 lowest
  parameter bit                 TURNED  = 1'b0        // inputs arrive prerotated, with turn_i
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic signed [   IN_W-1:0] re_i,
  input  logic signed [   IN_W-1:0] im_i,
  // verilator lint_off UNUSEDSIGNAL
  input  logic                      turn_i,   // x and y were complemented
  // verilator lint_on UNUSEDSIGNAL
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
  if (TURNED) begin : g_turned
    assign x_in = xy_t'(re_i);
    assign y_in = xy_t'(im_i);
    assign z_in = turn_i ? 16'h8000 : '0;
  end else begin : g_prerotate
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
  end

  // ===========================================================================
  // Iterations, one to four per stage
  // ===========================================================================

  // first iteration of stage s
  function automatic int unsigned first_iter(input int unsigned s);
    int unsigned first;
    first = 0;
    for (int unsigned k = 0; k < s; k++) begin
      first += 32'(SPLIT[4*k+:4]);
    end
    return first;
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

    // Both directions are formed and the sign of y only selects between
    // them, which keeps its large fan-out beside the adders rather than
    // in front of them.
    always_comb begin
      xy_t x_up;
      xy_t x_down;
      xy_t y_up;
      xy_t y_down;
      x_d = x_q[s];
      y_d = y_q[s];
      z_d = z_q[s];
      for (int unsigned step = 0; step < Count; step++) begin
        x_up   = x_d + (y_d >>> (First + step));
        x_down = x_d - (y_d >>> (First + step));
        y_up   = y_d + (x_d >>> (First + step));
        y_down = y_d - (x_d >>> (First + step));
        if (y_d >= 0) begin
          x_d = x_up;
          y_d = y_down;
          z_d = z_d + Atan[First+step];
        end else begin
          x_d = x_down;
          y_d = y_up;
          z_d = z_d - Atan[First+step];
        end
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

  `URN_STATIC_ASSERT(iterations_fit, STAGES >= 3 && STAGES <= 5 && first_iter(STAGES) == ITERS)
  `URN_STATIC_ASSERT(magnitude_fits, MAG_W >= XY_W - 1)
  `URN_ASSERT(magnitude_positive, !x_q[STAGES][XY_W-1])
  `URN_ASSERT_KNOWN(phase_known, phase_o)

endmodule
