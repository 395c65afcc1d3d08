// =============================================================================
// urn_inreg_props.sv
// Sector start and end rules, bound into urn_inreg
// =============================================================================

module urn_inreg_props
  import urn_tdmr_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      rd_gate_i,
  input logic      servo_gate_i,
  input logic      enable_i,
  input logic      zone_ready_i,
  input urn_mark_t mark_o,
  input logic      start_o,
  input logic      zone_late_o
);

  `include "urn_assert.svh"

  localparam int unsigned SinceW = $clog2(PIPE_CLEAR) + 1;

  // ===========================================================================
  // Reference state from the gate rules
  // ===========================================================================

  // gates of the beat that mark_o belongs to
  logic                   beat_rd_q;
  logic                   beat_servo_q;
  logic                   beat_enable_q;
  logic                   beat_ready_q;
  logic                   beat_rise_q;
  logic                   beat_armed_q;
  logic                   start_q;
  urn_mark_t              prev_mark_q;
  logic                   prev_valid_q;
  logic      [SinceW-1:0] since_sos_q;

  // A start is armed by a rise while enabled and disarmed by a low gate, a
  // disabled block or an issued start.
  logic                   prev_rd_q;
  logic                   armed_q;
  logic                   rise;

  assign rise = enable_i && rd_gate_i && !prev_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_rd_q     <= 1'b1;
      armed_q       <= 1'b0;
      beat_rd_q     <= 1'b0;
      beat_servo_q  <= 1'b0;
      beat_enable_q <= 1'b0;
      beat_ready_q  <= 1'b0;
      beat_rise_q   <= 1'b0;
      beat_armed_q  <= 1'b0;
      start_q       <= 1'b0;
      prev_mark_q   <= '0;
      prev_valid_q  <= 1'b0;
      since_sos_q   <= SinceW'(PIPE_CLEAR);
    end else begin
      prev_rd_q     <= rd_gate_i;
      beat_rd_q     <= rd_gate_i;
      beat_servo_q  <= servo_gate_i;
      beat_enable_q <= enable_i;
      beat_ready_q  <= zone_ready_i;
      beat_rise_q   <= rise;
      beat_armed_q  <= armed_q;
      start_q       <= start_o;
      prev_mark_q   <= mark_o;
      prev_valid_q  <= 1'b1;

      if (!rd_gate_i || !enable_i || start_o) begin
        armed_q <= 1'b0;
      end else if (rise) begin
        armed_q <= 1'b1;
      end

      if (mark_o.sos) begin
        since_sos_q <= SinceW'(1);
      end else if (since_sos_q != SinceW'(PIPE_CLEAR)) begin
        since_sos_q <= since_sos_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic p_spaced;
  logic p_sos_opens;
  logic p_sos_gates;
  logic p_sos_armed;
  logic p_start_marks;
  logic p_in_sector_gates;
  logic p_continuous;
  logic p_opens_with_sos;
  logic p_eos_closes;
  logic p_eos_servo;
  logic p_servo;
  logic p_zone_late;

  assign p_spaced = !mark_o.sos || (since_sos_q == SinceW'(PIPE_CLEAR));
  assign p_sos_opens = !mark_o.sos || (mark_o.in_sector && !mark_o.eos);
  assign p_sos_gates = !mark_o.sos || (beat_rd_q && !beat_servo_q && beat_enable_q && beat_ready_q);
  assign p_sos_armed = !mark_o.sos || beat_armed_q || beat_rise_q;
  assign p_start_marks = !prev_valid_q || (start_q == mark_o.sos);
  assign p_in_sector_gates = !mark_o.in_sector || (beat_rd_q && !beat_servo_q && beat_enable_q);
  assign p_continuous = !prev_valid_q || !prev_mark_q.in_sector || mark_o.in_sector || mark_o.eos;
  assign p_opens_with_sos  = !prev_valid_q || !mark_o.in_sector || prev_mark_q.in_sector
                             || mark_o.sos;
  assign p_eos_closes = !mark_o.eos || (!mark_o.in_sector && prev_valid_q && prev_mark_q.in_sector);
  assign p_eos_servo       = mark_o.eos_servo == (mark_o.eos && beat_servo_q && beat_rd_q
                                                  && beat_enable_q);
  assign p_servo = !prev_valid_q || (mark_o.servo == beat_servo_q);
  assign p_zone_late = !zone_late_o || (beat_rise_q && !beat_ready_q);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      f_spaced : assert (p_spaced);
      f_sos_opens : assert (p_sos_opens);
      f_sos_gates : assert (p_sos_gates);
      f_sos_armed : assert (p_sos_armed);
      f_start_marks : assert (p_start_marks);
      f_in_sector_gates : assert (p_in_sector_gates);
      f_continuous : assert (p_continuous);
      f_opens_with_sos : assert (p_opens_with_sos);
      f_eos_closes : assert (p_eos_closes);
      f_eos_servo : assert (p_eos_servo);
      f_servo : assert (p_servo);
      f_zone_late : assert (p_zone_late);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      c_back_to_back : cover (mark_o.sos && since_sos_q == SinceW'(PIPE_CLEAR) && prev_mark_q.eos);
    end
  end
`else
  `URN_ASSERT(s_spaced, mark_o.sos |=> !mark_o.sos [* (PIPE_CLEAR - 1)])
  `URN_ASSERT(s_sos_opens, mark_o.sos |-> mark_o.in_sector && !mark_o.eos)
  `URN_ASSERT(s_sos_gates,
              mark_o.sos |-> beat_rd_q && !beat_servo_q && beat_enable_q && beat_ready_q)
  `URN_ASSERT(s_sos_armed, mark_o.sos |-> beat_armed_q || beat_rise_q)
  `URN_ASSERT(s_start_marks, start_o |=> mark_o.sos)
  `URN_ASSERT(s_in_sector_gates, mark_o.in_sector |-> beat_rd_q && !beat_servo_q && beat_enable_q)
  `URN_ASSERT(s_continuous, mark_o.in_sector ##1 !mark_o.in_sector |-> mark_o.eos)
  `URN_ASSERT(s_opens_with_sos, !mark_o.in_sector ##1 mark_o.in_sector |-> mark_o.sos)
  `URN_ASSERT(s_eos_closes, mark_o.eos |-> !mark_o.in_sector && $past(mark_o.in_sector))
  `URN_ASSERT(s_eos_servo,
              mark_o.eos_servo == (mark_o.eos && beat_servo_q && beat_rd_q && beat_enable_q))
  `URN_ASSERT(s_servo, prev_valid_q |-> mark_o.servo == beat_servo_q)
  `URN_ASSERT(s_zone_late, zone_late_o |-> beat_rise_q && !beat_ready_q)
`endif

endmodule
