// =============================================================================
// urn_fe.sv
// Reader front end with DC, gain, asymmetry, TA and dead reader
// =============================================================================

`include "urn_assert.svh"

module urn_fe
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned READER = 0
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_adc_beat_t   adc_i,
  input  urn_mark_t       mark_i,
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic            mask_i,
  output urn_fe_beat_t    fe_o,
  output urn_mark_t       mark_o,
  output logic            ta_o,
  output logic            ta_start_o,
  output logic            dead_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned U_W = 9;
  localparam int unsigned USUM_W = 12;
  localparam int unsigned DC_W = 18;
  localparam int unsigned DCSTEP_W = 19;
  localparam int unsigned GA_W = 20;
  localparam int unsigned G_W = 12;
  localparam int unsigned GSTEP_W = 20;
  localparam int unsigned P_W = 21;
  localparam int unsigned SQ_W = 16;
  localparam int unsigned M_W = 24;
  localparam int unsigned MPART_W = 17;
  localparam int unsigned SQ_LOW_W = 8;
  localparam int unsigned LP_W = 13;
  localparam int unsigned OVL_W = 4;
  localparam int unsigned LEVEL_W = 9;
  localparam int unsigned TADUR_W = 13;
  localparam int unsigned QUIET_W = 12;
  localparam int unsigned BITS_W = 25;

  typedef logic signed [U_W-1:0] u_t;
  typedef logic signed [USUM_W-1:0] usum_t;
  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [DCSTEP_W-1:0] dcstep_t;
  typedef logic [GA_W-1:0] ga_t;
  typedef logic signed [GSTEP_W-1:0] gstep_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [SQ_W-1:0] sq_t;
  typedef logic signed [M_W-1:0] m_t;
  typedef logic signed [MPART_W-1:0] mpart_t;
  typedef logic signed [LP_W-1:0] lp_t;
  typedef logic signed [LP_W:0] lpdiff_t;
  typedef logic [OVL_W-1:0] ovl_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [TADUR_W-1:0] tadur_t;
  typedef logic [QUIET_W-1:0] quiet_t;
  typedef logic [BITS_W-1:0] bits_t;

  localparam ga_t GainInit = ga_t'(1 << 18);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic fe_sample_t sat8(input logic signed [11:0] value);
    if (value > 12'sd127) begin
      sat8 = fe_sample_t'(127);
    end else if (value < -12'sd128) begin
      sat8 = fe_sample_t'(-128);
    end else begin
      sat8 = fe_sample_t'(value);
    end
  endfunction

  // ===========================================================================
  // Stage 1: DC removal
  // ===========================================================================

  // The marker arrives late and from far away, so the preset load of the
  // DC and gain states is written a cycle after the sos beat enters, from a
  // local register, and the next beat reads D as zero here. The sos beat's
  // own u = 4a and initial G are selected into the stage-2 operand registers
  // as the beat is registered, so stage 2 starts at its operands.
  dc_t              dc_q;
  dc_t              dc_eff;
  logic             load;
  logic             load_s1_q;
  logic             active;
  u_t   [LANES-1:0] u_d;

  assign load   = mark_i.sos && cfg_i.load_preset;
  assign active = mark_i.in_sector && !mark_i.servo && mask_i;
  assign dc_eff = load_s1_q ? dc_t'(0) : dc_q;

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      u_d[i] = (u_t'(adc_i.sample[i]) <<< 2) - u_t'(dc_eff >>> 10);
    end
  end

  u_t        [LANES-1:0] u_s1_q;
  urn_mark_t             mark_s1_q;
  logic                  valid_s1_q;
  logic                  ovl_s1_q;
  logic                  active_s1_q;

  // the sos beat of a load sees D = 0
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < LANES; i++) begin
      u_s1_q[i] <= load ? (u_t'(adc_i.sample[i]) <<< 2) : u_d[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_s1_q   <= '0;
      load_s1_q   <= 1'b0;
      valid_s1_q  <= 1'b0;
      ovl_s1_q    <= 1'b0;
      active_s1_q <= 1'b0;
    end else begin
      mark_s1_q   <= mark_i;
      load_s1_q   <= load;
      valid_s1_q  <= adc_i.valid;
      ovl_s1_q    <= adc_i.overload;
      active_s1_q <= active;
    end
  end

  // stage 2 fields
  logic [ 3:0] dc_mu_q;
  logic [11:0] rate_q;
  logic [11:0] preamble_q;
  logic        freeze_dc_q;
  logic        freeze_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_mu_q       <= '0;
      rate_q        <= '0;
      preamble_q    <= '0;
      freeze_dc_q   <= 1'b0;
      freeze_gain_q <= 1'b0;
    end else if (mark_i.sos) begin
      dc_mu_q       <= cfg_i.zone.dc_mu;
      rate_q        <= cfg_i.zone.rate[23:12];
      preamble_q    <= cfg_i.glb.preamble_len;
      freeze_dc_q   <= cfg_i.glb.freeze.dc;
      freeze_gain_q <= cfg_i.glb.freeze.gain;
    end
  end

  // ===========================================================================
  // Stage 2: gain product and beat sums
  // ===========================================================================

  ga_t ga_q;

  // One copy of G per lane beside its product, kept apart so that synthesis
  // does not merge them back into the gain state.
  (* keep *) logic [LANES-1:0][G_W-1:0] gain_q;

  p_t      [LANES-1:0] p_d;
  usum_t               usum;
  usum_t               abs_sum;
  dcstep_t             dc_prod;
  dcstep_t             dc_step_d;
  logic                dc_round_d;
  logic                run_s1;

  assign run_s1 = active_s1_q && valid_s1_q;

  always_comb begin
    usum    = usum_t'(0);
    abs_sum = usum_t'(0);
    for (int unsigned i = 0; i < LANES; i++) begin
      p_d[i]  = p_t'(u_s1_q[i]) * p_t'({1'b0, gain_q[i]});
      usum    = usum + usum_t'(u_s1_q[i]);
      abs_sum = abs_sum + ((u_s1_q[i] < 0) ? -usum_t'(u_s1_q[i]) : usum_t'(u_s1_q[i]));
    end

    // round to nearest: bit dc_mu - 1 of the product is the state add's carry-in
    dc_prod    = dcstep_t'(usum) <<< 7;
    dc_step_d  = dc_prod >>> dc_mu_q;
    dc_round_d = (dc_mu_q != '0) && dc_prod[5'(dc_mu_q)-5'd1];
  end

  // low-passed sum and overload count, cleared by the first beat of a sector
  lp_t  lp_q;
  lp_t  lp_eff;
  lp_t  lp_d;
  ovl_t ovl_q;
  ovl_t ovl_eff;
  ovl_t ovl_d;

  always_comb begin
    lp_eff  = mark_s1_q.sos ? lp_t'(0) : lp_q;
    ovl_eff = mark_s1_q.sos ? ovl_t'(0) : ovl_q;
    lp_d    = lp_eff;
    ovl_d   = ovl_eff;
    if (run_s1) begin
      lp_d = lp_eff + lp_t'((lpdiff_t'(usum) - lpdiff_t'(lp_eff)) >>> 2);
      if (ovl_s1_q) begin
        ovl_d = (ovl_eff == '1) ? ovl_eff : ovl_eff + 1'b1;
      end else begin
        ovl_d = (ovl_eff == '0) ? ovl_eff : ovl_eff - 1'b1;
      end
    end
  end

  // preamble bit count
  bits_t bits_q;
  bits_t bits_eff;
  logic  acq_d;

  assign bits_eff = mark_s1_q.sos ? bits_t'(0) : bits_q;
  assign acq_d    = bits_eff < {1'b0, preamble_q, 12'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_q   <= '0;
      ovl_q  <= '0;
      bits_q <= '0;
    end else begin
      lp_q  <= lp_d;
      ovl_q <= ovl_d;
      if (active_s1_q && acq_d) begin
        bits_q <= bits_eff + bits_t'({rate_q, 3'b000});
      end else begin
        bits_q <= bits_eff;
      end
    end
  end

  p_t        [LANES-1:0] p_s2_q;
  dcstep_t               dc_step_q;
  logic                  dc_round_q;
  level_t                level_s2_q;
  urn_mark_t             mark_s2_q;
  logic                  valid_s2_q;
  logic                  active_s2_q;
  logic                  dc_en_s2_q;
  logic                  gain_en_s2_q;
  logic                  acq_s2_q;

  always_ff @(posedge clk_i) begin
    p_s2_q     <= p_d;
    dc_step_q  <= dc_step_d;
    dc_round_q <= dc_round_d;
    level_s2_q <= level_t'(abs_sum >>> 3);
  end

  // a load discards the loop updates of earlier beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_s2_q    <= '0;
      valid_s2_q   <= 1'b0;
      active_s2_q  <= 1'b0;
      dc_en_s2_q   <= 1'b0;
      gain_en_s2_q <= 1'b0;
      acq_s2_q     <= 1'b0;
    end else begin
      mark_s2_q    <= mark_s1_q;
      valid_s2_q   <= valid_s1_q;
      active_s2_q  <= active_s1_q;
      dc_en_s2_q   <= run_s1 && !freeze_dc_q && !load;
      gain_en_s2_q <= run_s1 && !freeze_gain_q && !load;
      acq_s2_q     <= acq_d;
    end
  end

  // stage 3 fields
  logic [ 9:0] ta_sum_thr_q;
  logic [ 3:0] ta_ovl_thr_q;
  logic [ 7:0] ta_hang_q;
  logic [11:0] ta_max_q;
  logic [11:0] ta_dead_q;
  logic [ 7:0] dead_level_q;
  logic [11:0] dead_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_sum_thr_q <= '0;
      ta_ovl_thr_q <= '0;
      ta_hang_q    <= '0;
      ta_max_q     <= '0;
      ta_dead_q    <= '0;
      dead_level_q <= '0;
      dead_beats_q <= '0;
    end else if (mark_s1_q.sos) begin
      ta_sum_thr_q <= cfg_i.zone.ta_sum_thr;
      ta_ovl_thr_q <= cfg_i.zone.ta_ovl_thr;
      ta_hang_q    <= cfg_i.zone.ta_hang;
      ta_max_q     <= cfg_i.zone.ta_max;
      ta_dead_q    <= cfg_i.zone.ta_dead;
      dead_level_q <= cfg_i.zone.dead_level;
      dead_beats_q <= cfg_i.zone.dead_beats;
    end
  end

  // ===========================================================================
  // Stage 3: gain rounding, TA and dead state, DC update
  // ===========================================================================

  fe_sample_t [LANES-1:0] wg_d;
  sq_t        [LANES-1:0] sq_d;

  // the square is taken here so that stage 4 holds only the asymmetry products
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      wg_d[i] = sat8(12'((p_s2_q[i] + p_t'(512)) >>> 10));
      sq_d[i] = sq_t'(wg_d[i]) * sq_t'(wg_d[i]);
    end
  end

  // TA state machine
  logic         ta_q;
  logic   [7:0] hang_q;
  tadur_t       dur_q;
  quiet_t       quiet_q;
  logic         ta_eff;
  logic   [7:0] hang_eff;
  tadur_t       dur_eff;
  quiet_t       quiet_eff;
  logic         ta_d;
  logic   [7:0] hang_d;
  tadur_t       dur_d;
  quiet_t       quiet_d;
  logic         run_s2;
  logic         ta_cond;
  logic         beat_ta;
  logic         ta_start_d;
  logic         ta_expired;
  logic         dead_d;
  lp_t          lp_abs;

  assign run_s2 = active_s2_q && valid_s2_q;
  assign lp_abs = (lp_q < 0) ? -lp_q : lp_q;
  assign ta_cond = (lp_abs > lp_t'({1'b0, ta_sum_thr_q}))
                   || ((ta_ovl_thr_q != '0) && (ovl_q >= ta_ovl_thr_q));

  always_comb begin
    ta_eff     = mark_s2_q.sos ? 1'b0 : ta_q;
    hang_eff   = mark_s2_q.sos ? '0 : hang_q;
    dur_eff    = mark_s2_q.sos ? '0 : dur_q;
    quiet_eff  = mark_s2_q.sos ? '0 : quiet_q;
    ta_d       = ta_eff;
    hang_d     = hang_eff;
    dur_d      = dur_eff;
    quiet_d    = quiet_eff;
    ta_start_d = 1'b0;
    dead_d     = 1'b0;

    if (run_s2) begin
      if (!ta_eff) begin
        if (ta_cond) begin
          ta_d       = 1'b1;
          ta_start_d = 1'b1;
          hang_d     = '0;
          dur_d      = tadur_t'(1);
        end
      end else if (ta_cond) begin
        hang_d = '0;
        dur_d  = (dur_eff == '1) ? dur_eff : dur_eff + 1'b1;
      end else if (hang_eff == ta_hang_q) begin
        ta_d   = 1'b0;
        hang_d = '0;
        dur_d  = '0;
      end else begin
        hang_d = hang_eff + 1'b1;
        dur_d  = (dur_eff == '1) ? dur_eff : dur_eff + 1'b1;
      end
    end

    beat_ta    = run_s2 && ta_d;
    ta_expired = beat_ta && (ta_max_q != '0) && (dur_d > tadur_t'(ta_max_q));
    if (beat_ta && (ta_max_q != '0) && (ta_dead_q != '0)
        && (dur_d == tadur_t'(ta_max_q) + tadur_t'(ta_dead_q))) begin
      dead_d = 1'b1;
    end

    // quiet beats toward a dead reader
    if (active_s2_q) begin
      if (!valid_s2_q || (level_s2_q < level_t'(dead_level_q))) begin
        if ((dead_beats_q != '0) && (quiet_eff < dead_beats_q)) begin
          quiet_d = quiet_eff + 1'b1;
          if (quiet_d == dead_beats_q) begin
            dead_d = 1'b1;
          end
        end
      end else begin
        quiet_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_q    <= 1'b0;
      hang_q  <= '0;
      dur_q   <= '0;
      quiet_q <= '0;
    end else begin
      ta_q    <= ta_d;
      hang_q  <= hang_d;
      dur_q   <= dur_d;
      quiet_q <= quiet_d;
    end
  end

  // DC state, held in TA until the TA outlasts its limit
  localparam logic signed [DC_W+1:0] DcMax = (DC_W + 2)'((1 << (DC_W - 1)) - 1);
  localparam logic signed [DC_W+1:0] DcMin = (DC_W + 2)'(-(1 << (DC_W - 1)));

  logic signed [DC_W+1:0] dc_sum;

  assign dc_sum = (DC_W + 2)'(dc_q) + (DC_W + 2)'(dc_step_q) + (DC_W + 2)'(dc_round_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (load_s1_q) begin
      dc_q <= '0;
    end else if (dc_en_s2_q && (!beat_ta || ta_expired)) begin
      if (dc_sum > DcMax) begin
        dc_q <= dc_t'(DcMax);
      end else if (dc_sum < DcMin) begin
        dc_q <= dc_t'(DcMin);
      end else begin
        dc_q <= dc_t'(dc_sum);
      end
    end
  end

  fe_sample_t [LANES-1:0] wg_s3_q;
  sq_t        [LANES-1:0] sq_s3_q;
  urn_mark_t              mark_s3_q;
  logic                   erase_s3_q;
  logic                   ta_start_s3_q;
  logic                   dead_s3_q;
  logic                   gain_en_s3_q;
  logic                   acq_s3_q;

  always_ff @(posedge clk_i) begin
    wg_s3_q <= wg_d;
    sq_s3_q <= sq_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_s3_q     <= '0;
      erase_s3_q    <= 1'b1;
      ta_start_s3_q <= 1'b0;
      dead_s3_q     <= 1'b0;
      gain_en_s3_q  <= 1'b0;
      acq_s3_q      <= 1'b0;
    end else begin
      mark_s3_q     <= mark_s2_q;
      erase_s3_q    <= beat_ta || !valid_s2_q;
      ta_start_s3_q <= ta_start_d;
      dead_s3_q     <= dead_d;
      gain_en_s3_q  <= gain_en_s2_q && !beat_ta && !load;
      acq_s3_q      <= acq_s2_q;
    end
  end

  // stage 4 fields
  logic [7:0] gain_target_q;
  logic [3:0] gain_mu_acq_q;
  logic [3:0] gain_mu_trk_q;

  // One copy of the asymmetry per lane, kept apart so that synthesis does not
  // merge them back into one register that drives every product.
  (* keep *) logic [LANES-1:0][7:0] asym_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_target_q <= '0;
      gain_mu_acq_q <= '0;
      gain_mu_trk_q <= '0;
      asym_q        <= '0;
    end else if (mark_s2_q.sos) begin
      gain_target_q <= cfg_i.zone.gain_target;
      gain_mu_acq_q <= cfg_i.zone.gain_mu_acq;
      gain_mu_trk_q <= cfg_i.zone.gain_mu_trk;
      for (int unsigned i = 0; i < LANES; i++) begin
        asym_q[i] <= cfg_i.zone.asym[READER];
      end
    end
  end

  // ===========================================================================
  // Stage 4: asymmetry product in two parts and gain step
  // ===========================================================================

  mpart_t [LANES-1:0] m_low_d;
  mpart_t [LANES-1:0] m_high_d;
  usum_t              gain_err;
  gstep_t             gain_prod;
  gstep_t             gain_step_d;
  logic               gain_round_d;
  logic   [      3:0] gain_mu;

  always_comb begin
    gain_err = usum_t'(0);
    for (int unsigned i = 0; i < LANES; i++) begin
      m_low_d[i] = mpart_t'($signed(asym_q[i])) *
        mpart_t'($signed({1'b0, sq_s3_q[i][SQ_LOW_W-1:0]}));
      m_high_d[i] = mpart_t'($signed(asym_q[i])) * mpart_t'($signed(sq_s3_q[i][SQ_W-1:SQ_LOW_W]));
      gain_err    = gain_err + usum_t'({1'b0, gain_target_q})
                    - ((wg_s3_q[i] < 0) ? -usum_t'(wg_s3_q[i]) : usum_t'(wg_s3_q[i]));
    end

    // rounded as the DC step
    gain_mu      = acq_s3_q ? gain_mu_acq_q : gain_mu_trk_q;
    gain_prod    = gstep_t'(gain_err) <<< 8;
    gain_step_d  = gain_prod >>> gain_mu;
    gain_round_d = (gain_mu != '0) && gain_prod[5'(gain_mu)-5'd1];
  end

  mpart_t     [LANES-1:0] m_low_s4_q;
  mpart_t     [LANES-1:0] m_high_s4_q;
  fe_sample_t [LANES-1:0] wg_s4_q;
  gstep_t                 gain_step_q;
  logic                   gain_round_q;
  urn_mark_t              mark_s4_q;
  logic                   erase_s4_q;
  logic                   ta_start_s4_q;
  logic                   dead_s4_q;
  logic                   gain_en_s4_q;

  always_ff @(posedge clk_i) begin
    m_low_s4_q   <= m_low_d;
    m_high_s4_q  <= m_high_d;
    wg_s4_q      <= wg_s3_q;
    gain_step_q  <= gain_step_d;
    gain_round_q <= gain_round_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_s4_q     <= '0;
      erase_s4_q    <= 1'b1;
      ta_start_s4_q <= 1'b0;
      dead_s4_q     <= 1'b0;
      gain_en_s4_q  <= 1'b0;
    end else begin
      mark_s4_q     <= mark_s3_q;
      erase_s4_q    <= erase_s3_q;
      ta_start_s4_q <= ta_start_s3_q;
      dead_s4_q     <= dead_s3_q;
      gain_en_s4_q  <= gain_en_s3_q && !load;
    end
  end

  // ===========================================================================
  // Stage 5: asymmetry correction and gain update
  // ===========================================================================

  fe_sample_t [LANES-1:0] w_d;
  m_t         [LANES-1:0] w_full;

  // wg - ((m + 4096) >>> 13) equals (wg x 8192 + 4095 - m) >>> 13, which takes
  // both parts of m in one sum
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      w_full[i] = (m_t'(wg_s4_q[i]) <<< 13) + m_t'(4095)
                - (m_t'(m_high_s4_q[i]) <<< SQ_LOW_W) - m_t'(m_low_s4_q[i]);
      w_d[i] = sat8(12'(w_full[i] >>> 13));
    end
  end

  localparam logic signed [GA_W+1:0] GaMax = (GA_W + 2)'((1 << GA_W) - 1);

  logic signed [GA_W+1:0] ga_sum;

  assign ga_sum = (GA_W + 2)'($signed(
    {1'b0, ga_q}
  )) + (GA_W + 2)'(gain_step_q) + (GA_W + 2)'(gain_round_q);

  ga_t ga_d;

  always_comb begin
    ga_d = ga_q;
    if (load_s1_q) begin
      ga_d = GainInit;
    end else if (gain_en_s4_q) begin
      if (ga_sum < 0) begin
        ga_d = '0;
      end else if (ga_sum > GaMax) begin
        ga_d = '1;
      end else begin
        ga_d = ga_t'(ga_sum);
      end
    end
  end

  // Every lane's copy of G takes the next value with the state, and the
  // initial gain a cycle ahead of it for the sos beat of a load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ga_q <= GainInit;
      for (int unsigned i = 0; i < LANES; i++) begin
        gain_q[i] <= GainInit[GA_W-1-:G_W];
      end
    end else begin
      ga_q <= ga_d;
      for (int unsigned i = 0; i < LANES; i++) begin
        gain_q[i] <= load ? GainInit[GA_W-1-:G_W] : ga_d[GA_W-1-:G_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_o       <= '0;
      mark_o     <= '0;
      ta_o       <= 1'b0;
      ta_start_o <= 1'b0;
      dead_o     <= 1'b0;
    end else begin
      fe_o.erase <= erase_s4_q;
      for (int unsigned i = 0; i < LANES; i++) begin
        fe_o.sample[i] <= erase_s4_q ? fe_sample_t'(0) : w_d[i];
      end
      mark_o     <= mark_s4_q;
      ta_o       <= erase_s4_q;
      ta_start_o <= ta_start_s4_q;
      dead_o     <= dead_s4_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT_KNOWN(mark_known_a, mark_o)
  `URN_ASSERT_IMPLY(mark_latency_a, $past(rst_ni, 1) && $past(rst_ni, 2) && $past(rst_ni, 3)
                    && $past(rst_ni, 4) && $past(rst_ni, 5), mark_o == $past(mark_i, LAT_FE))
  `URN_ASSERT_IMPLY(erased_is_zero_a, fe_o.erase, fe_o.sample == '0)
  `URN_ASSERT(ta_matches_erase_a, ta_o == fe_o.erase)
  for (genvar i = 0; i < LANES; i++) begin : g_gain_assert
    `URN_ASSERT(gain_copy_a, gain_q[i] == (load_s1_q ? GainInit[GA_W-1-:G_W] : ga_q[GA_W-1-:G_W]))
  end
  `URN_ASSERT_IMPLY(start_is_erased_a, ta_start_o, ta_o)
  `URN_ASSERT_IMPLY(start_in_sector_a, ta_start_o || dead_o, mark_o.in_sector)
  `URN_COVER(ta_start_c, ta_start_o)
  `URN_COVER(dead_c, dead_o)
  `URN_STATIC_ASSERT(latency_matches_a, LAT_FE == 5)

endmodule
