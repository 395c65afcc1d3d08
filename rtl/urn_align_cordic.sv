// =============================================================================
// urn_align_cordic.sv
// Pipelined vectoring CORDIC, magnitude and phase
// =============================================================================

`include "urn_assert.svh"

module urn_align_cordic
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned IN_W = 20
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   valid_i,
  input  logic                   tag_i,
  input  logic signed [IN_W-1:0] re_i,
  input  logic signed [IN_W-1:0] im_i,
  output logic                   valid_o,
  output logic                   tag_o,
  output logic        [15:0]     phase_o,
  output logic        [IN_W+1:0] mag_o
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned ITERS  = 2 * STAGES;
  localparam int unsigned XY_W   = IN_W + 2;

  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic [15:0] angle_t;

  // atan(2^-k) in units of 2^-16 cycle
  localparam angle_t [ITERS-1:0] Atan = {
    16'd20, 16'd41, 16'd81, 16'd163, 16'd326,
    16'd651, 16'd1297, 16'd2555, 16'd4836, 16'd8192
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
  // Iterations, two per stage
  // ===========================================================================

  xy_t    [STAGES:0] x_q;
  // the residual y of the last stage is not needed
  // verilator lint_off UNUSEDSIGNAL
  xy_t    [STAGES:0] y_q;
  // verilator lint_on UNUSEDSIGNAL
  angle_t [STAGES:0] z_q;
  logic   [STAGES:0] valid_q;
  logic   [STAGES:0] tag_q;

  assign x_q[0]     = x_in;
  assign y_q[0]     = y_in;
  assign z_q[0]     = z_in;
  assign valid_q[0] = valid_i;
  assign tag_q[0]   = tag_i;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    xy_t    x_d;
    xy_t    y_d;
    angle_t z_d;

    always_comb begin
      xy_t x_next;
      x_d = x_q[s];
      y_d = y_q[s];
      z_d = z_q[s];
      for (int step = 0; step < 2; step++) begin
        if (y_d >= 0) begin
          x_next = x_d + (y_d >>> (2 * s + step));
          y_d    = y_d - (x_d >>> (2 * s + step));
          z_d    = z_d + Atan[2*s+step];
        end else begin
          x_next = x_d - (y_d >>> (2 * s + step));
          y_d    = y_d + (x_d >>> (2 * s + step));
          z_d    = z_d - Atan[2*s+step];
        end
        x_d = x_next;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        x_q[s+1]     <= '0;
        y_q[s+1]     <= '0;
        z_q[s+1]     <= '0;
        valid_q[s+1] <= 1'b0;
        tag_q[s+1]   <= 1'b0;
      end else begin
        x_q[s+1]     <= x_d;
        y_q[s+1]     <= y_d;
        z_q[s+1]     <= z_d;
        valid_q[s+1] <= valid_q[s];
        tag_q[s+1]   <= tag_q[s];
      end
    end
  end

  assign valid_o = valid_q[STAGES];
  assign tag_o   = tag_q[STAGES];
  assign phase_o = z_q[STAGES];
  assign mag_o   = unsigned'(x_q[STAGES]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(magnitude_positive, valid_o |-> !x_q[STAGES][XY_W-1])
  `URN_ASSERT_KNOWN(valid_known, valid_o)

endmodule
