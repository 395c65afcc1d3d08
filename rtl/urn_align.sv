// =============================================================================
// urn_align.sv
// Preamble acquisition of reader offsets, phase and period
// =============================================================================

`include "urn_assert.svh"

module urn_align
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  // overload flags, most of the configuration and the tracking inputs are unused
  // verilator lint_off UNUSEDSIGNAL
  input  urn_adc_beat_t [NUM_READERS-1:0]             adc_i,
  input  urn_mark_t                                   mark_i,
  input  urn_sector_cfg_t                             cfg_i,
  input  logic          [NUM_READERS-1:0]             ta_i,
  input  logic          [NUM_READERS-1:0]             mask_i,
  input  comb_sample_t  [NUM_READERS-1:0][LANES-1:0]  branch_i,
  input  urn_err_beat_t                               err_i,
  input  urn_deep_dec_t                               deep_i,
  // verilator lint_on UNUSEDSIGNAL
  output ofs_t          [NUM_READERS-1:0]             ofs_o,
  output logic                                        acq_load_o,
  output phase_t                                      acq_phase_o,
  output period_t                                     acq_period_o
);

  // ===========================================================================
  // Schedule and word lengths
  // ===========================================================================

  localparam int unsigned REF_W      = 7;
  localparam int unsigned HALF_W     = 20;
  localparam int unsigned MAG_W      = HALF_W + 2;
  localparam int unsigned WIN_END    = 56;     // window start at zero delay
  localparam int unsigned D_MAX      = 52;
  localparam int unsigned APPLY_BASE = 137;    // 8 x apply beat 18 - skew base 7
  localparam int unsigned K_BASE     = 16768;  // 65.5 samples in Q7.8
  localparam int unsigned CYC_P1     = 18;     // second half leaves the CORDIC
  localparam int unsigned OFS_LOAD   = LAT_FE - 1;
  localparam int unsigned BEAT_LAST  = 15;
  localparam int unsigned CYC_LAST   = 31;

  typedef logic [15:0] angle_t;
  typedef logic signed [15:0] sangle_t;
  typedef logic [MAG_W:0] mag_sum_t;
  typedef logic signed [REF_W-1:0] ref_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic [LANES-1:0][REF_W-1:0] ref_bus_t;
  typedef logic [5:0] shift_t;
  typedef logic signed [15:0] corr_t;
  typedef logic signed [23:0] tdelta_t;
  typedef logic signed [16:0] avg_t;
  typedef logic signed [17:0] avg_sum_t;

  localparam ofs_t OfsMin = ofs_t'(-(2 <<< OFS_FRAC_W));
  localparam ofs_t OfsMax = ofs_t'(D_MAX <<< OFS_FRAC_W);
  localparam int   Third  = 21846;  // 2^16 / 3, rounded up

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // quarter wave of 63 cos(2 pi (j + 0.5) / 256), entry j = 0 last
  localparam ref_t [63:0] Quarter = {
    7'sd1, 7'sd2, 7'sd4, 7'sd5, 7'sd7, 7'sd8, 7'sd10, 7'sd12,
    7'sd13, 7'sd15, 7'sd16, 7'sd18, 7'sd19, 7'sd20, 7'sd22, 7'sd23,
    7'sd25, 7'sd26, 7'sd28, 7'sd29, 7'sd30, 7'sd32, 7'sd33, 7'sd34,
    7'sd36, 7'sd37, 7'sd38, 7'sd39, 7'sd41, 7'sd42, 7'sd43, 7'sd44,
    7'sd45, 7'sd46, 7'sd47, 7'sd48, 7'sd49, 7'sd50, 7'sd51, 7'sd52,
    7'sd53, 7'sd54, 7'sd54, 7'sd55, 7'sd56, 7'sd57, 7'sd57, 7'sd58,
    7'sd58, 7'sd59, 7'sd60, 7'sd60, 7'sd61, 7'sd61, 7'sd61, 7'sd62,
    7'sd62, 7'sd62, 7'sd62, 7'sd63, 7'sd63, 7'sd63, 7'sd63, 7'sd63
  };

  // 63 cos(2 pi (k + 0.5) / 256) by quarter-wave symmetry
  function automatic ref_t cos_table(input logic [7:0] k);
    ref_t value;
    value = Quarter[k[6] ? ~k[5:0] : k[5:0]];
    // quadrants 1 and 2 are negative
    return (k[7] ^ k[6]) ? -value : value;
  endfunction

  // ===========================================================================
  // Sector counters
  // ===========================================================================

  logic [3:0] beat_q;   // beat in the product stage
  logic [4:0] cyc_q;    // cycles since sector start
  logic [OFS_LOAD-1:0] sos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 4'(BEAT_LAST);
      cyc_q  <= 5'(CYC_LAST);
      sos_q  <= '0;
    end else begin
      sos_q <= {sos_q[OFS_LOAD-2:0], mark_i.sos};
      if (mark_i.sos) begin
        beat_q <= '0;
        cyc_q  <= 5'd1;
      end else begin
        if (beat_q != 4'(BEAT_LAST)) begin
          beat_q <= beat_q + 1'b1;
        end
        if (cyc_q != 5'(CYC_LAST)) begin
          cyc_q <= cyc_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Reference at the preamble frequency
  // ===========================================================================

  rate_t                     rate_q;
  rate_t                     rate_now;
  rate_t                     theta_q;
  rate_t                     theta_now;
  ref_t  [LANES-1:0]         ref_re_d;
  ref_t  [LANES-1:0]         ref_im_d;
  ref_t  [LANES-1:0]         ref_re_q;
  ref_t  [LANES-1:0]         ref_im_q;
  urn_adc_beat_t [NUM_READERS-1:0] adc_q;

  // the sector-start beat takes its rate straight from the configuration
  assign rate_now  = mark_i.sos ? cfg_i.zone.rate : rate_q;
  assign theta_now = mark_i.sos ? '0 : theta_q;

  // lane l: theta + floor(l R / 4), modulo one cycle
  always_comb begin
    logic [7:0] index;
    for (int unsigned l = 0; l < LANES; l++) begin
      index       = 8'(({theta_now, 2'b00} + (RATE_W + 2)'(l) * (RATE_W + 2)'(rate_now))
                       >> (RATE_W - 6));
      ref_re_d[l] = cos_table(index);
      ref_im_d[l] = cos_table(index + 8'd64);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q  <= '0;
      ref_re_q <= '0;
      ref_im_q <= '0;
      adc_q    <= '0;
    end else begin
      theta_q  <= theta_now + {rate_now[RATE_W-2:0], 1'b0};
      ref_re_q <= ref_re_d;
      ref_im_q <= ref_im_d;
      adc_q    <= adc_i;
    end
  end

  // ===========================================================================
  // Sector constants
  // ===========================================================================

  period_t                          period_q;
  logic    [11:0]                   thr_q;
  logic signed [11:0]               zero_q;
  ofs_t    [NUM_READERS-1:0]        ofs_q;
  ofs_t    [NUM_READERS-1:0]        ofs_new_q;
  shift_t  [NUM_READERS-1:0]        shift_q;   // D
  logic    [NUM_READERS-1:0][OFS_FRAC_W-1:0] comp_q;
  shift_t  [NUM_READERS-1:0]        start_q;   // s
  angle_t  [NUM_READERS-1:0]        g_q;
  angle_t  [NUM_READERS-1:0]        h_int_q;
  angle_t  [NUM_READERS-1:0]        h_frac_q;
  angle_t  [NUM_READERS-1:0]        h_q;
  logic    [NUM_READERS-1:0][14:0] k_q;
  angle_t                           zr_q;
  logic    [15:0]                   t2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q    <= '0;
      period_q  <= '0;
      thr_q     <= '0;
      zero_q    <= '0;
      ofs_new_q <= '0;
      shift_q   <= '0;
      comp_q    <= '0;
      start_q   <= '0;
      g_q       <= '0;
      h_int_q   <= '0;
      h_frac_q  <= '0;
      h_q       <= '0;
      k_q       <= '0;
      zr_q      <= '0;
      t2_q      <= '0;
    end else begin
      // cycle 0: configuration, new offsets, window shifts
      if (mark_i.sos) begin
        rate_q   <= cfg_i.zone.rate;
        period_q <= cfg_i.zone.period;
        thr_q    <= cfg_i.zone.corr_thr;
        zero_q   <= cfg_i.zone.zero_phase;
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          ofs_t                   offset;
          logic signed [OFS_W:0]  ceiling;
          logic signed [OFS_W+1:0] comp;
          offset = cfg_i.load_preset ? ofs_t'({cfg_i.zone.delay[r], 6'b0}) : ofs_q[r];
          ceiling = ((OFS_W + 1)'(offset) + 20'sd4095) >>> OFS_FRAC_W;
          if (ceiling < 0) begin
            ceiling = '0;
          end else if (ceiling > 20'sd52) begin
            ceiling = 20'sd52;
          end
          comp = ((OFS_W + 2)'(ceiling) <<< OFS_FRAC_W) - (OFS_W + 2)'(offset);
          if (comp < 0) begin
            comp = '0;
          end else if (comp > 21'sd4095) begin
            comp = 21'sd4095;
          end
          ofs_new_q[r] <= offset;
          shift_q[r]   <= shift_t'(ceiling);
          comp_q[r]    <= OFS_FRAC_W'(unsigned'(comp));
          start_q[r]   <= shift_t'(WIN_END) - shift_t'(ceiling);
        end
      end

      // cycle 1: products of the constants
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        g_q[r]      <= angle_t'(-((32'(shift_q[r]) * 32'(rate_q)) >> 10));
        h_int_q[r]  <= angle_t'(((APPLY_BASE - 32'(shift_q[r])) * 32'(rate_q)) >> 8);
        h_frac_q[r] <= angle_t'((36'(comp_q[r]) * 36'(rate_q)) >> 20);
        k_q[r]      <= 15'(K_BASE) + 15'(comp_q[r] >> 4);
      end
      zr_q <= angle_t'((36'(signed'(zero_q)) * signed'(36'(rate_q))) >>> 18);
      t2_q <= 16'((28'(period_q[PERIOD_W-1:10]) * 28'(period_q[PERIOD_W-1:10])) >> 12);

      // cycle 2
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        h_q[r] <= h_int_q[r] + h_frac_q[r];
      end
    end
  end

  // ===========================================================================
  // Correlators and CORDICs
  // ===========================================================================

  logic    [NUM_READERS-1:0]                    half_valid;
  logic    [NUM_READERS-1:0]                    half_tag;
  half_t   [NUM_READERS-1:0]                    half_re;
  half_t   [NUM_READERS-1:0]                    half_im;
  logic    [NUM_READERS-1:0]                    disturbed;
  logic    [NUM_READERS-1:0]                    polar_valid;
  logic    [NUM_READERS-1:0]                    polar_tag;
  angle_t  [NUM_READERS-1:0]                    polar_phase;
  logic    [NUM_READERS-1:0][MAG_W-1:0]         polar_mag;
  angle_t  [NUM_READERS-1:0]                    psi1_q;
  angle_t  [NUM_READERS-1:0]                    psi2_q;
  logic    [NUM_READERS-1:0][MAG_W-1:0]         mag1_q;
  logic    [NUM_READERS-1:0][MAG_W-1:0]         mag2_q;

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    urn_align_corr #(
      .REF_W  (REF_W),
      .HALF_W (HALF_W)
    ) u_corr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (mark_i.sos),
      .valid_i      (adc_q[r].valid),
      .sample_i     (adc_q[r].sample),
      .ref_re_i     (ref_bus_t'(ref_re_q)),
      .ref_im_i     (ref_bus_t'(ref_im_q)),
      .beat_i       (beat_q),
      .start_i      (start_q[r]),
      .ta_i         (ta_i[r]),
      .half_valid_o (half_valid[r]),
      .half_tag_o   (half_tag[r]),
      .half_re_o    (half_re[r]),
      .half_im_o    (half_im[r]),
      .disturbed_o  (disturbed[r])
    );

    urn_align_cordic #(
      .IN_W (HALF_W)
    ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (half_valid[r]),
      .tag_i   (half_tag[r]),
      .re_i    (half_re[r]),
      .im_i    (half_im[r]),
      .valid_o (polar_valid[r]),
      .tag_o   (polar_tag[r]),
      .phase_o (polar_phase[r]),
      .mag_o   (polar_mag[r])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        psi1_q[r] <= '0;
        psi2_q[r] <= '0;
        mag1_q[r] <= '0;
        mag2_q[r] <= '0;
      end else if (polar_valid[r]) begin
        if (polar_tag[r]) begin
          psi2_q[r] <= polar_phase[r];
          mag2_q[r] <= polar_mag[r];
        end else begin
          psi1_q[r] <= polar_phase[r];
          mag1_q[r] <= polar_mag[r];
        end
      end
    end
  end

  // ===========================================================================
  // Estimates, five stages
  // ===========================================================================

  logic [1:0] stage_q;

  // P1: phase advance, centre phase, magnitude
  sangle_t [NUM_READERS-1:0] delta_q;
  angle_t  [NUM_READERS-1:0] centre_q;
  angle_t  [NUM_READERS-1:0] adj_q;
  logic    [NUM_READERS-1:0] strong_q;
  mag_sum_t [NUM_READERS-1:0] mag_q;

  // P2: clean readers, estimator, mean phase advance
  logic    [NUM_READERS-1:0] clean_q;
  logic    [NUM_READERS-1:0] pick_q;
  logic                      any_clean_q;
  avg_t                      delta_avg_q;
  angle_t  [NUM_READERS-1:0] base_phase_q;

  // P3: relative phases, baud fraction, period
  sangle_t [NUM_READERS-1:0] rel_q;
  angle_t                    frac_q;
  period_t                   t_est_q;
  ofs_t    [NUM_READERS-1:0] base_ofs_q;
  logic    [NUM_READERS-1:0] move_q;
  logic                      load3_q;

  // P4: offset corrections and phase
  corr_t   [NUM_READERS-1:0] corr_q;
  phase_t                    phase_q;
  period_t                   t_est4_q;
  ofs_t    [NUM_READERS-1:0] base_ofs4_q;
  logic    [NUM_READERS-1:0] move4_q;
  logic                      load4_q;

  logic    [NUM_READERS-1:0] pick_d;
  logic                      any_clean_d;
  logic    [NUM_READERS-1:0] clean_d;
  logic    [NUM_READERS-1:0] member_d;
  avg_sum_t                  delta_sum;
  avg_t                      delta_avg;

  // estimator: the clean reader with the largest magnitude, lowest number on a tie
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      clean_d[r] = strong_q[r] && !disturbed[r] && mask_i[r];
    end
    any_clean_d = |clean_d;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      pick_d[r] = clean_d[r];
      for (int unsigned other = 0; other < NUM_READERS; other++) begin
        if (other < r && clean_d[other] && mag_q[other] >= mag_q[r]) begin
          pick_d[r] = 1'b0;
        end
        if (other > r && clean_d[other] && mag_q[other] > mag_q[r]) begin
          pick_d[r] = 1'b0;
        end
      end
    end
  end

  // mean phase advance of the clean readers near the strongest
  // A reader under 3/4 of the strongest magnitude is left out, because its
  // phase noise would add more to the mean than averaging removes.
  always_comb begin
    int unsigned members;
    logic signed [35:0] third_prod;
    members   = 0;
    delta_sum = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      member_d[r] = clean_d[r];
      for (int unsigned other = 0; other < NUM_READERS; other++) begin
        if (clean_d[other] && (27'(mag_q[r]) << 2) < 27'(mag_q[other]) * 27'd3) begin
          member_d[r] = 1'b0;
        end
      end
      if (member_d[r]) begin
        delta_sum = delta_sum + avg_sum_t'(delta_q[r]);
        members   = members + 1;
      end
    end
    third_prod = 36'(delta_sum) * 36'(Third) + 36'sd32768;
    case (members)
      2:       delta_avg = avg_t'(delta_sum >>> 1);
      3:       delta_avg = avg_t'(third_prod >>> 16);
      default: delta_avg = avg_t'(delta_sum);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      delta_q      <= '0;
      centre_q     <= '0;
      adj_q        <= '0;
      strong_q     <= '0;
      mag_q        <= '0;
      clean_q      <= '0;
      pick_q       <= '0;
      any_clean_q  <= 1'b0;
      delta_avg_q  <= '0;
      base_phase_q <= '0;
      rel_q        <= '0;
      frac_q       <= '0;
      t_est_q      <= '0;
      base_ofs_q   <= '0;
      move_q       <= '0;
      load3_q      <= 1'b0;
      corr_q       <= '0;
      phase_q      <= '0;
      t_est4_q     <= '0;
      base_ofs4_q  <= '0;
      move4_q      <= '0;
      load4_q      <= 1'b0;
    end else begin
      stage_q <= {stage_q[0], cyc_q == 5'(CYC_P1)};

      // P1, the last second half taken straight from its CORDIC
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        sangle_t  delta;
        mag_sum_t mag;
        angle_t   psi2;
        logic [MAG_W-1:0] mag2;
        psi2        = (polar_valid[r] && polar_tag[r]) ? polar_phase[r] : psi2_q[r];
        mag2        = (polar_valid[r] && polar_tag[r]) ? polar_mag[r] : mag2_q[r];
        delta       = sangle_t'(psi2 - psi1_q[r]);
        mag         = mag_sum_t'(mag1_q[r]) + mag_sum_t'(mag2);
        delta_q[r]  <= delta;
        centre_q[r] <= psi1_q[r] + angle_t'(delta >>> 1);
        adj_q[r]    <= psi1_q[r] + angle_t'(delta >>> 1) + g_q[r];
        mag_q[r]    <= mag;
        strong_q[r] <= (mag >> 8) >= mag_sum_t'(thr_q);
      end

      // P2
      clean_q     <= clean_d;
      pick_q      <= pick_d;
      any_clean_q <= any_clean_d;
      delta_avg_q <= delta_avg;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        base_phase_q[r] <= zr_q - h_q[r] - {centre_q[r][13:0], 2'b00};
      end

      // P3
      begin
        angle_t      adj_pick;
        logic [14:0] k_pick;
        angle_t      base_pick;
        angle_t      kd;
        tdelta_t     td;
        ofs_t        ofs_pick;
        shift_t      shift_pick;
        adj_pick   = '0;
        k_pick     = '0;
        base_pick  = '0;
        ofs_pick   = '0;
        shift_pick = '0;
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (pick_q[r]) begin
            adj_pick   = adj_q[r];
            k_pick     = k_q[r];
            base_pick  = base_phase_q[r];
            ofs_pick   = ofs_q[r];
            shift_pick = shift_q[r];
          end
        end
        kd = angle_t'((33'(delta_avg_q) * signed'(33'(k_pick))) >>> 10);
        td = tdelta_t'((33'(delta_avg_q) * signed'(33'(t2_q))) >>> 8);
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          rel_q[r]      <= sangle_t'(adj_q[r] - adj_pick);
          base_ofs_q[r] <= ofs_pick
                           + ofs_t'((signed'(ofs_t'(shift_q[r])) - signed'(ofs_t'(shift_pick)))
                                    <<< OFS_FRAC_W);
          move_q[r]     <= any_clean_q && clean_q[r] && !pick_q[r];
        end
        frac_q  <= base_pick - kd;
        t_est_q <= period_t'(signed'(25'(period_q)) - 25'(td));
        load3_q <= stage_q[1] && any_clean_q;
      end

      // P4
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        corr_q[r] <= corr_t'((signed'(32'(period_q[PERIOD_W-1:8])) * 32'(rel_q[r])) >>> 16);
      end
      phase_q     <= phase_t'((32'(t_est_q[PERIOD_W-1:8]) * 32'(frac_q)) >> 8);
      t_est4_q    <= t_est_q;
      base_ofs4_q <= base_ofs_q;
      move4_q     <= move_q;
      load4_q     <= load3_q;
    end
  end

  // ===========================================================================
  // Offsets and acquisition outputs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ofs_q <= '0;
    end else begin
      // the new sector's offsets meet its first beat at the skew buffers
      if (sos_q[OFS_LOAD-1]) begin
        ofs_q <= ofs_new_q;
      end else if (load4_q) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (move4_q[r]) begin
            ofs_t next;
            next = base_ofs4_q[r] + ofs_t'(corr_q[r]);
            if (next < OfsMin) begin
              next = OfsMin;
            end else if (next > OfsMax) begin
              next = OfsMax;
            end
            ofs_q[r] <= next;
          end
        end
      end
    end
  end

  // timing recovery registers the load, so it leaves one cycle ahead of the offsets
  assign acq_load_o   = load4_q;
  assign acq_phase_o  = phase_q;
  assign acq_period_o = t_est4_q;
  assign ofs_o = ofs_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(load_one_cycle, acq_load_o |=> !acq_load_o)
  `URN_ASSERT(one_estimator, $onehot0(pick_q))
  `URN_ASSERT_IMPLY(estimator_clean, any_clean_q, (pick_q & ~clean_q) == '0)
  `URN_ASSERT_IMPLY(phase_in_period, acq_load_o, acq_phase_o >= 0
                    && acq_phase_o < phase_t'(acq_period_o))
  `URN_ASSERT_KNOWN(load_known, acq_load_o)
  `URN_ASSERT_KNOWN(ofs_known, ofs_o)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_ofs_assert
    `URN_ASSERT(offset_range, $signed(ofs_o[r]) >= $signed(OfsMin))
  end

endmodule
