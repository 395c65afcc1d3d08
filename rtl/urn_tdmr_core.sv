// =============================================================================
// urn_tdmr_core.sv
// Combiner core for two or three readers
// =============================================================================

`include "urn_assert.svh"

module urn_tdmr_core
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input logic clk_i,
  input logic rst_ni,

  // readers
  input urn_adc_beat_t [NUM_READERS-1:0] adc_i,

  // drive controller
  input logic              rd_gate_i,
  input logic              servo_gate_i,
  input logic [ZONE_W-1:0] zone_i,

  // APB4
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  // AXI4-Stream
  output logic        m_axis_tvalid_o,
  input  logic        m_axis_tready_i,
  output logic [63:0] m_axis_tdata_o,
  output logic [ 7:0] m_axis_tkeep_o,
  output logic [ 2:0] m_axis_tuser_o,
  output logic        m_axis_tlast_o,

  output logic irq_o
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  urn_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ===========================================================================
  // Nets between units
  // ===========================================================================

  // configuration and status
  urn_sector_cfg_t                                 sector_cfg;
  logic                                            enable;
  logic                                            zone_ready;
  logic                                            zone_late;
  logic                                            zone_valid;
  logic                                            zone_invalid;
  logic            [NUM_READERS-1:0]               reader_mask;
  coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef;
  urn_event_t                                      events;
  urn_mon_result_t                                 mon_result;
  logic                                            mon_slip;
  urn_cap_ctl_t                                    cap_ctl;
  urn_cap_status_t                                 cap_status;
  logic            [      CAP_W-1:0]               cap_rdata;

  // input stage
  urn_adc_beat_t [NUM_READERS-1:0] adc_q;
  urn_mark_t                       mark_in;
  logic                            sector_start;

  // front ends and skew buffers
  urn_fe_beat_t [NUM_READERS-1:0] fe_beat;
  urn_mark_t    [NUM_READERS-1:0] fe_mark;
  logic         [NUM_READERS-1:0] fe_ta;
  logic         [NUM_READERS-1:0] fe_ta_start;
  logic         [NUM_READERS-1:0] fe_dead;
  urn_win_t     [NUM_READERS-1:0] win;
  urn_mark_t                      win_mark;
  ofs_t         [NUM_READERS-1:0] reader_ofs;

  // baud domain
  urn_nco_beat_t                               nco_beat;
  urn_baud_ctl_t                               interp_ctl;
  interp_sample_t [NUM_READERS-1:0][LANES-1:0] interp_sample;
  logic           [NUM_READERS-1:0]            interp_erase;
  urn_comb_beat_t                              comb_beat;
  logic           [      LANES-1:0]            comb_empty;
  logic                                        comb_sat;
  urn_fast_dec_t                               fast_dec;
  urn_deep_dec_t                               deep_dec;
  interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_deep;
  urn_err_beat_t                               err_beat;
  urn_out_beat_t                               out_beat;
  urn_seq_state_e                              seq_state;

  // loops
  coef_t        [       NUM_READERS-1:0][   FIR_TAPS-1:0] coef;
  share_scale_t [(1 << NUM_READERS)-1:0]                  share_scale;
  logic         [       NUM_READERS-1:0]                  share_mask;
  tap_t         [       TARGET_TAPS-1:0]                  target;
  logic         [       NUM_READERS-1:0]                  coef_sat;
  logic                                                   target_sat;
  logic                                                   acq_load;
  phase_t                                                 acq_phase;
  period_t                                                acq_period;
  logic                                                   ref_load;
  logic signed  [                  24:0]                  ref_period;
  logic signed  [                  21:0]                  ref_phase;
  logic                                                   anchor_load;
  logic         [          READER_W-1:0]                  acq_anchor;
  logic         [          READER_W-1:0]                  home;
  logic         [          READER_W-1:0]                  track_anchor;
  logic                                                   ofs_limit;
  logic         [       NUM_READERS-1:0]                  qual;
  logic         [       NUM_READERS-1:0]                  qual_back;
  logic         [       NUM_READERS-1:0]                  qual_known;
  logic         [       NUM_READERS-1:0][NUM_READERS-1:0] qual_better;
  logic         [       NUM_READERS-1:0][NUM_READERS-1:0] qual_near;
  logic         [       NUM_READERS-1:0][NUM_READERS-1:0] qual_nearer;
  period_t                                                timing_period;
  logic                                                   period_held;
  logic                                                   phase_unqual;
  logic                                                   no_load;

  // sequencer and output events
  logic ev_sync_found;
  logic ev_sector_done;
  logic ev_abort;
  logic ev_servo;
  logic ev_no_sync;
  logic ev_overflow;
  logic ev_drop;

  // ===========================================================================
  // Input registers and sector markers
  // ===========================================================================

  urn_inreg #(
    .NUM_READERS(NUM_READERS)
  ) u_inreg (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .adc_i         (adc_i),
    .rd_gate_i     (rd_gate_i),
    .servo_gate_i  (servo_gate_i),
    .enable_i      (enable),
    .zone_ready_i  (zone_ready),
    .zone_valid_i  (zone_valid),
    .adc_o         (adc_q),
    .mark_o        (mark_in),
    .start_o       (sector_start),
    .zone_late_o   (zone_late),
    .zone_invalid_o(zone_invalid)
  );

  // ===========================================================================
  // Register block and zone table
  // ===========================================================================

  always_comb begin
    events                           = '0;
    events.sector_start              = mark_in.sos;
    events.sync_found                = ev_sync_found;
    events.sector_done               = ev_sector_done;
    events.aborted                   = ev_abort;
    events.servo                     = ev_servo;
    events.no_sync                   = ev_no_sync;
    events.overflow                  = ev_overflow;
    events.drop                      = ev_drop;
    events.zone_late                 = zone_late;
    events.zone_invalid              = zone_invalid;
    events.comb_sat                  = comb_sat;
    events.target_sat                = target_sat;
    events.ta_start[NUM_READERS-1:0] = fe_ta_start;
    events.dead[NUM_READERS-1:0]     = fe_dead;
    events.coef_sat[NUM_READERS-1:0] = coef_sat;
    events.ofs_limit                 = ofs_limit;
    events.period_held               = period_held;
    events.phase_unqual              = phase_unqual;
    events.no_load                   = no_load;
    events.slip                      = mon_slip;
  end

  urn_regs #(
    .NUM_READERS(NUM_READERS)
  ) u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .zone_i        (zone_i),
    .rd_gate_i     (rd_gate_i),
    .start_i       (sector_start),
    .sos_i         (mark_in.sos),
    .events_i      (events),
    .seq_state_i   (seq_state),
    .mon_i         (mon_result),
    .coef_i        (coef),
    .target_i      (target),
    .ofs_i         (reader_ofs),
    .home_i        (home),
    .track_anchor_i(track_anchor),
    .cap_status_i  (cap_status),
    .cap_rdata_i   (cap_rdata),
    .cap_ctl_o     (cap_ctl),
    .sector_cfg_o  (sector_cfg),
    .enable_o      (enable),
    .zone_ready_o  (zone_ready),
    .zone_valid_o  (zone_valid),
    .reader_mask_o (reader_mask),
    .preset_coef_o (preset_coef),
    .irq_o         (irq_o)
  );

  // ===========================================================================
  // Front ends and skew buffers
  // ===========================================================================

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader

    urn_fe #(
      .READER(r)
    ) u_fe (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .adc_i     (adc_q[r]),
      .mark_i    (mark_in),
      .cfg_i     (sector_cfg),
      .mask_i    (reader_mask[r]),
      .fe_o      (fe_beat[r]),
      .mark_o    (fe_mark[r]),
      .ta_o      (fe_ta[r]),
      .ta_start_o(fe_ta_start[r]),
      .dead_o    (fe_dead[r])
    );

    urn_skew u_skew (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .fe_i  (fe_beat[r]),
      .ofs_i (reader_ofs[r]),
      .win_o (win[r])
    );

  end

  // markers follow the skew buffer's fixed latency
  urn_mark_t [LAT_SKEW-1:0] skew_mark_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      skew_mark_q <= '0;
    end else begin
      skew_mark_q <= {skew_mark_q[LAT_SKEW-2:0], fe_mark[0]};
    end
  end

  assign win_mark = skew_mark_q[LAT_SKEW-1];

  // ===========================================================================
  // Alignment estimator
  // ===========================================================================

  ofs_t [NUM_READERS-1:0]                                   align_step;
  logic [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] track_resp;
  logic                                                     track_resp_valid;

  urn_align_track #(
    .NUM_READERS(NUM_READERS)
  ) u_align_track (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cfg_i        (sector_cfg),
    .mask_i       (reader_mask),
    .ta_i         (fe_ta),
    .fe_sos_i     (fe_mark[0].sos),
    .seq_state_i  (seq_state),
    .deep_i       (deep_dec),
    .x_deep_i     (x_deep),
    .anchor_load_i(anchor_load),
    .anchor_i     (acq_anchor),
    .step_o       (align_step),
    .anchor_o     (track_anchor),
    .qual_o       (qual),
    .qual_back_o  (qual_back),
    .qual_known_o (qual_known),
    .qual_better_o(qual_better),
    .qual_near_o  (qual_near),
    .qual_nearer_o(qual_nearer),
    .resp_o       (track_resp),
    .resp_valid_o (track_resp_valid)
  );

  urn_align #(
    .NUM_READERS(NUM_READERS)
  ) u_align (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .adc_i         (adc_q),
    .mark_i        (mark_in),
    .cfg_i         (sector_cfg),
    .ta_i          (fe_ta),
    .mask_i        (reader_mask),
    .step_i        (align_step),
    .qual_i        (qual),
    .qual_back_i   (qual_back),
    .qual_known_i  (qual_known),
    .qual_better_i (qual_better),
    .qual_near_i   (qual_near),
    .qual_nearer_i (qual_nearer),
    .period_i      (timing_period),
    .ofs_o         (reader_ofs),
    .acq_load_o    (acq_load),
    .acq_phase_o   (acq_phase),
    .acq_period_o  (acq_period),
    .anchor_load_o (anchor_load),
    .anchor_o      (acq_anchor),
    .home_o        (home),
    .period_held_o (period_held),
    .phase_unqual_o(phase_unqual),
    .no_load_o     (no_load),
    .ofs_limit_o   (ofs_limit),
    .ref_load_o    (ref_load),
    .ref_period_o  (ref_period),
    .ref_phase_o   (ref_phase)
  );

  // ===========================================================================
  // Timing recovery and interpolator
  // ===========================================================================

  urn_timing u_timing (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .mark_i      (win_mark),
    .cfg_i       (sector_cfg),
    .fast_i      (fast_dec),
    .acq_load_i  (acq_load),
    .acq_phase_i (acq_phase),
    .acq_period_i(acq_period),
    .ref_load_i  (ref_load),
    .ref_period_i(ref_period),
    .ref_phase_i (ref_phase),
    .nco_o       (nco_beat),
    .period_o    (timing_period)
  );

  urn_interp #(
    .NUM_READERS(NUM_READERS)
  ) u_interp (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
    .win_i   (win),
    .mark_i  (win_mark),
    .nco_i   (nco_beat),
    .ctl_o   (interp_ctl),
    .sample_o(interp_sample),
    .erase_o (interp_erase)
  );

  // ===========================================================================
  // Combiner, detector and adaptation
  // ===========================================================================

  urn_comb #(
    .NUM_READERS(NUM_READERS)
  ) u_comb (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (sector_cfg),
    .ctl_i       (interp_ctl),
    .sample_i    (interp_sample),
    .erase_i     (interp_erase),
    .mask_i      (reader_mask),
    .coef_i      (coef),
    .scale_i     (share_scale),
    .scale_mask_i(share_mask),
    .comb_o      (comb_beat),
    .empty_o     (comb_empty),
    .sat_o       (comb_sat)
  );

  urn_pdet u_pdet (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
    .cfg_i   (sector_cfg),
    .comb_i  (comb_beat),
    .empty_i (comb_empty),
    .target_i(target),
    .fast_o  (fast_dec),
    .deep_o  (deep_dec)
  );

  urn_adapt #(
    .NUM_READERS(NUM_READERS)
  ) u_adapt (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (sector_cfg),
    .preset_coef_i (preset_coef),
    .mask_i        (reader_mask),
    .win_mark_i    (win_mark),
    .interp_ctl_i  (interp_ctl),
    .interp_i      (interp_sample),
    .interp_erase_i(interp_erase),
    .comb_i        (comb_beat),
    .deep_i        (deep_dec),
    .seq_state_i   (seq_state),
    .resp_i        (track_resp),
    .resp_valid_i  (track_resp_valid),
    .coef_o        (coef),
    .target_o      (target),
    .err_o         (err_beat),
    .x_deep_o      (x_deep),
    .coef_sat_o    (coef_sat),
    .target_sat_o  (target_sat),
    .scale_o       (share_scale),
    .scale_mask_o  (share_mask)
  );

  // ===========================================================================
  // Sequencer, output buffer and monitor
  // ===========================================================================

  urn_seq u_seq (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .cfg_i        (sector_cfg),
    .comb_i       (comb_beat),
    .deep_i       (deep_dec),
    .any_reader_i (|reader_mask),
    .out_o        (out_beat),
    .state_o      (seq_state),
    .sync_found_o (ev_sync_found),
    .sector_done_o(ev_sector_done),
    .abort_o      (ev_abort),
    .servo_o      (ev_servo),
    .no_sync_o    (ev_no_sync)
  );

  urn_obuf u_obuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .out_i          (out_beat),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .overflow_o     (ev_overflow),
    .drop_o         (ev_drop)
  );

  urn_mon #(
    .NUM_READERS(NUM_READERS)
  ) u_mon (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (sector_cfg),
    .err_i       (err_beat),
    .result_o    (mon_result),
    .slip_o      (mon_slip),
    .adc_i       (adc_q),
    .rd_gate_i   (rd_gate_i),
    .servo_gate_i(servo_gate_i),
    .deep_i      (deep_dec),
    .cap_ctl_i   (cap_ctl),
    .cap_status_o(cap_status),
    .cap_rdata_o (cap_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Budgets in cycles. The output buffer adds at most six cycles after the
  // sequencer: packer wait, packer, skid, FIFO and output register.
  localparam int unsigned LatObufMax = 6;
  localparam int unsigned LatAdcToOut = LAT_IN + LAT_FE + LAT_SKEW + LAT_INTERP + LAT_COMB
                                        + LAT_SEQ + LatObufMax;

  `URN_STATIC_ASSERT(timing_loop_budget, LAT_TIMING_LOOP <= 14)
  `URN_STATIC_ASSERT(adc_to_out_budget, LatAdcToOut <= 48)

  // every front end carries the same marker
  for (genvar r = 1; r < NUM_READERS; r++) begin : g_mark_check
    `URN_ASSERT(fe_marks_agree, fe_mark[r] == fe_mark[0], clk_i, rst_n)
  end

endmodule
