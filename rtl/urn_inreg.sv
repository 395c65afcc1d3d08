// =============================================================================
// urn_inreg.sv
// Input registers and sector markers
// =============================================================================

`include "urn_assert.svh"

module urn_inreg
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  urn_adc_beat_t [NUM_READERS-1:0] adc_i,
  input  logic                            rd_gate_i,
  input  logic                            servo_gate_i,
  input  logic                            enable_i,
  input  logic                            zone_ready_i,
  input  logic                            zone_valid_i,
  output urn_adc_beat_t [NUM_READERS-1:0] adc_o,
  output urn_mark_t                       mark_o,
  output logic                            start_o,
  output logic                            zone_late_o,
  output logic                            zone_invalid_o
);

  localparam int unsigned ClearW = $clog2(PIPE_CLEAR);

  // ===========================================================================
  // Gate history and sector state
  // ===========================================================================

  logic                   rd_gate_q;
  logic                   in_sector_q;
  logic                   in_sector_d;
  logic                   pending_q;
  logic                   pending_d;
  logic      [ClearW-1:0] clear_cnt_q;
  logic      [ClearW-1:0] clear_cnt_d;
  urn_mark_t              mark_d;
  logic                   rise;
  logic                   start_ok;
  logic                   start_now;
  logic                   zone_late_d;
  logic                   refuse;

  // a rise counts only while enabled, so a gate already high at enable waits
  assign rise      = enable_i && rd_gate_i && !rd_gate_q;
  assign start_ok  = rd_gate_i && !servo_gate_i && enable_i && zone_ready_i && (clear_cnt_q == '0);
  assign start_now = (pending_q || rise) && start_ok;

  // an entry never committed since reset refuses the start
  assign refuse = !in_sector_q && start_now && !zone_valid_i;

  always_comb begin
    mark_d       = '0;
    mark_d.servo = servo_gate_i;
    in_sector_d  = in_sector_q;
    pending_d    = pending_q;
    clear_cnt_d  = (clear_cnt_q == '0) ? '0 : clear_cnt_q - 1'b1;
    zone_late_d  = 1'b0;

    if (in_sector_q) begin
      if (rd_gate_i && !servo_gate_i && enable_i) begin
        mark_d.in_sector = 1'b1;
      end else begin
        mark_d.eos       = 1'b1;
        mark_d.eos_servo = servo_gate_i && rd_gate_i && enable_i;
        in_sector_d      = 1'b0;
        pending_d        = 1'b0;
      end
    end else begin
      // pending start
      if (rise) begin
        pending_d = 1'b1;
      end
      if (!rd_gate_i || !enable_i) begin
        pending_d = 1'b0;
      end

      if (refuse) begin
        pending_d = 1'b0;
      end else if (start_now) begin
        mark_d.sos       = 1'b1;
        mark_d.in_sector = 1'b1;
        in_sector_d      = 1'b1;
        pending_d        = 1'b0;
        clear_cnt_d      = ClearW'(PIPE_CLEAR - 1);
      end else if (rise && !zone_ready_i) begin
        zone_late_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_gate_q   <= 1'b1;
      in_sector_q <= 1'b0;
      pending_q   <= 1'b0;
      clear_cnt_q <= '0;
      mark_o      <= '0;
      zone_late_o <= 1'b0;
    end else begin
      rd_gate_q   <= rd_gate_i;
      in_sector_q <= in_sector_d;
      pending_q   <= pending_d;
      clear_cnt_q <= clear_cnt_d;
      mark_o      <= mark_d;
      zone_late_o <= zone_late_d;
    end
  end

  // refused start, registered like the late event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_invalid_o <= 1'b0;
    end else begin
      zone_invalid_o <= refuse;
    end
  end

  // decided start, one cycle ahead of its sos marker
  assign start_o = mark_d.sos;

  // ===========================================================================
  // Reader samples
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_o <= '0;
    end else begin
      adc_o <= adc_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(start_marks_sos, start_o |=> mark_o.sos)
  `URN_ASSERT(sos_only_outside, mark_o.sos |-> mark_o.in_sector && !mark_o.eos)
  `URN_ASSERT(eos_only_after, mark_o.eos |-> !mark_o.in_sector)
  `URN_ASSERT(servo_close_flag, mark_o.eos_servo |-> mark_o.eos)
  `URN_ASSERT(starts_spaced, mark_o.sos |=> !mark_o.sos [* (PIPE_CLEAR - 1)])
  `URN_ASSERT(sector_continuous, $past(mark_o.in_sector) && !mark_o.in_sector |-> mark_o.eos)
  `URN_ASSERT(refused_without_sos, refuse |-> !start_o && !pending_d)
  `URN_ASSERT_KNOWN(mark_known, mark_o)

endmodule
