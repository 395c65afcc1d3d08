// =============================================================================
// urn_align_cordic.sv
// Pipelined vectoring CORDIC, magnitude and phase
// =============================================================================

`include "urn_assert.svh"

module urn_align_cordic
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned IN_W   = 24,
  parameter int unsigned STAGES = 5,   // 4 puts three iterations in the first two stages
  parameter bit          PRE_REG = 1'b0  // register the prerotation on its own
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic signed [IN_W-1:0] re_i,
  input  logic signed [IN_W-1:0] im_i,
  output logic        [15:0]     phase_o,
  output logic        [IN_W+1:0] mag_o
);

  localparam int unsigned ITERS = 10;
  localparam int unsigned XY_W  = IN_W + 2;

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
  // Iterations, two or three per stage
  // ===========================================================================

  // first iteration of stage s
  function automatic int unsigned first_iter(input int unsigned s);
    int unsigned extra;
    extra = ITERS - 2 * STAGES;
    return 2 * s + ((s < extra) ? s : extra);
  endfunction

  xy_t    [STAGES:0] x_q;
  // the residual y of the last stage is not needed
  // verilator lint_off UNUSEDSIGNAL
  xy_t    [STAGES:0] y_q;
  // verilator lint_on UNUSEDSIGNAL
  angle_t [STAGES:0] z_q;

  if (PRE_REG) begin : g_pre_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        x_q[0] <= '0;
        y_q[0] <= '0;
        z_q[0] <= '0;
      end else begin
        x_q[0] <= x_in;
        y_q[0] <= y_in;
        z_q[0] <= z_in;
      end
    end
  end else begin : g_pre_comb
    assign x_q[0] = x_in;
    assign y_q[0] = y_in;
    assign z_q[0] = z_in;
  end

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
  end

  assign phase_o = z_q[STAGES];
  assign mag_o   = unsigned'(x_q[STAGES]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(iterations_fit, STAGES >= 4 && STAGES <= 5)
  `URN_ASSERT(magnitude_positive, !x_q[STAGES][XY_W-1])
  `URN_ASSERT_KNOWN(phase_known, phase_o)

endmodule
