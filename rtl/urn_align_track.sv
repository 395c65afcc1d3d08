// =============================================================================
// urn_align_track.sv
// LMS tracking of the reader offsets
// =============================================================================

`include "urn_assert.svh"

module urn_align_track
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  // only the offset step size and the alignment freeze bit are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                             cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic          [NUM_READERS-1:0]             mask_i,
  input  logic          [NUM_READERS-1:0]             ta_i,
  input  logic                                        fe_sos_i,
  input  urn_seq_state_e                              seq_state_i,
  input  urn_baud_ctl_t                               interp_ctl_i,
  input  interp_sample_t [NUM_READERS-1:0][LANES-1:0] interp_i,
  // only the control word and the erasure flags of the error beat are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_err_beat_t                               err_i,
  // verilator lint_on UNUSEDSIGNAL
  output ofs_t          [NUM_READERS-1:0]             step_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned LAT_ERR  = LAT_COMB + LAT_PDET_DEEP + 1;  // interp_i to err_i
  localparam int unsigned PROD_W   = 2 * INTERP_W;
  localparam int unsigned TERM_W   = 20;
  localparam int unsigned GRAD_W   = 23;
  localparam int unsigned TOTAL_W  = 24;
  localparam int unsigned RES_W    = 15;
  localparam int unsigned SHIFT_W  = 4;
  localparam ofs_t        STEP_MAX = ofs_t'(255);
  localparam ofs_t        STEP_MIN = ofs_t'(-256);

  typedef logic signed [PROD_W-1:0]  prod_t;
  typedef logic signed [TERM_W-1:0]  term_t;
  typedef logic signed [GRAD_W-1:0]  grad_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic        [RES_W-1:0]   res_t;
  typedef logic        [SHIFT_W-1:0] shift_t;

  // ===========================================================================
  // Interpolated beats toward their errors
  // ===========================================================================

  interp_sample_t [LAT_ERR-1:0][NUM_READERS-1:0][LANES-1:0] sample_q;
  urn_baud_ctl_t  [LAT_ERR-1:0]                            ctl_q;
  interp_sample_t [NUM_READERS-1:0][LANES-1:0]              sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      ctl_q    <= '0;
    end else begin
      sample_q[0] <= interp_i;
      ctl_q[0]    <= interp_ctl_i;
      for (int unsigned stage = 1; stage < LAT_ERR; stage++) begin
        sample_q[stage] <= sample_q[stage-1];
        ctl_q[stage]    <= ctl_q[stage-1];
      end
    end
  end

  assign sample = sample_q[LAT_ERR-1];

  // ===========================================================================
  // Reader enables and reference
  // ===========================================================================

  logic [NUM_READERS-1:0] reference;
  logic [NUM_READERS-1:0] enable;
  logic [NUM_READERS-1:0] clean;
  logic [NUM_READERS-1:0] ta_seen_q;
  logic                   any_ta;

  // TA since the sector start, the flags and the marker both as at the
  // front-end output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_seen_q <= '0;
    end else if (fe_sos_i) begin
      ta_seen_q <= ta_i;
    end else begin
      ta_seen_q <= ta_seen_q | ta_i;
    end
  end

  // lowest-numbered active reader free of TA since the sector start
  always_comb begin
    logic found;
    found     = 1'b0;
    reference = '0;
    clean     = mask_i & ~ta_i & ~ta_seen_q;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (clean[r] && !found) begin
        reference[r] = 1'b1;
        found        = 1'b1;
      end
    end
    any_ta = |(mask_i & ta_i);
    enable = any_ta ? '0 : (mask_i & ~reference);
  end

  // ===========================================================================
  // Cross products against the reference
  // ===========================================================================

  logic                                          data_q;
  interp_sample_t [NUM_READERS-1:0]              hist_x_q;
  logic                                          hist_e_q;
  logic                                          hist_v_q;
  logic           [LANES-1:0]                    lane_valid;
  logic           [LANES-1:0]                    lane_on;
  logic           [LANES-1:0]                    pred_erase;
  interp_sample_t [NUM_READERS-1:0][LANES-1:0]   pred_x;
  interp_sample_t [LANES-1:0]                    ref_x;
  interp_sample_t [LANES-1:0]                    ref_pred;
  prod_t          [NUM_READERS-1:0][LANES-1:0]   late_prod;
  prod_t          [NUM_READERS-1:0][LANES-1:0]   early_prod;
  term_t          [NUM_READERS-1:0][LANES-1:0]   term_d;
  term_t          [NUM_READERS-1:0][LANES-1:0]   term_q;
  interp_sample_t [NUM_READERS-1:0]              last_x;
  logic                                          last_e;
  logic                                          beat_on;

  assign beat_on = err_i.ctl.mark.in_sector && data_q;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_valid[k] = cnt_t'(k) < err_i.ctl.n;
      if (k == 0) begin
        pred_erase[k] = hist_e_q || !hist_v_q;
      end else begin
        pred_erase[k] = err_i.erase[k-1];
      end
      lane_on[k] = beat_on && lane_valid[k] && !err_i.erase[k] && !pred_erase[k];
    end

    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        pred_x[r][k] = (k == 0) ? hist_x_q[r] : sample[r][(k+LANES-1)%LANES];
      end
    end

    // reference samples, selected by the one-hot reference
    ref_x    = '0;
    ref_pred = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (reference[r]) begin
        ref_x    = sample[r];
        ref_pred = pred_x[r];
      end
    end

    // reader late against the reference minus reader early against it
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        late_prod[r][k]  = prod_t'(pred_x[r][k]) * prod_t'(ref_x[k]);
        early_prod[r][k] = prod_t'(sample[r][k]) * prod_t'(ref_pred[k]);
        term_d[r][k]     = '0;
        if (lane_on[k]) begin
          term_d[r][k] = term_t'(late_prod[r][k]) - term_t'(early_prod[r][k]);
        end
      end
    end
  end

  // last valid lane, chosen by the lane flags
  always_comb begin
    last_e = err_i.erase[0];
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      last_x[r] = sample[r][0];
    end
    for (int unsigned k = 1; k < LANES; k++) begin
      if (lane_valid[k]) begin
        last_e = err_i.erase[k];
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          last_x[r] = sample[r][k];
        end
      end
    end
  end

  logic [NUM_READERS-1:0] enable_q;
  logic                   sos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q   <= 1'b0;
      term_q   <= '0;
      hist_x_q <= '0;
      hist_e_q <= 1'b0;
      hist_v_q <= 1'b0;
      enable_q <= '0;
      sos_q    <= 1'b0;
    end else begin
      data_q   <= seq_state_i == SEQ_DATA;
      term_q   <= term_d;
      enable_q <= enable;
      sos_q    <= err_i.ctl.mark.sos;

      // last valid lane of the beat
      if (err_i.ctl.n != '0) begin
        hist_x_q <= last_x;
        hist_e_q <= last_e;
        hist_v_q <= 1'b1;
      end else if (err_i.ctl.mark.sos) begin
        hist_v_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Gradient
  // ===========================================================================

  grad_t [NUM_READERS-1:0] grad_q;
  logic  [NUM_READERS-1:0] enable2_q;
  logic                    sos2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grad_q    <= '0;
      enable2_q <= '0;
      sos2_q    <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        grad_t sum;
        sum = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          sum = sum + grad_t'(term_q[r][k]);
        end
        grad_q[r] <= sum;
      end
      enable2_q <= enable_q;
      sos2_q    <= sos_q;
    end
  end

  // ===========================================================================
  // Step size, residue and clamp
  // ===========================================================================

  logic                    freeze_q;
  shift_t                  shift_q;
  logic                    freeze;
  shift_t                  shift;
  res_t   [NUM_READERS-1:0] res_q;
  res_t   [NUM_READERS-1:0] res_d;
  ofs_t   [NUM_READERS-1:0] step_d;

  // the sector's fields apply from its own sos beat on
  assign freeze = sos2_q ? cfg_i.glb.freeze.align : freeze_q;
  assign shift  = sos2_q ? shift_t'(cfg_i.zone.align_mu) : shift_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      total_t total;
      total_t quot;
      total_t low_mask;
      total    = total_t'(grad_q[r]) + total_t'($signed({1'b0, res_q[r]}));
      quot     = total >>> shift;
      low_mask = ~(total_t'(-1) << shift);
      res_d[r] = res_q[r];
      step_d[r] = '0;
      if (sos2_q) begin
        res_d[r] = '0;
      end else if (enable2_q[r] && !freeze) begin
        res_d[r] = res_t'(total & low_mask);
        if (quot > total_t'(STEP_MAX)) begin
          step_d[r] = STEP_MAX;
        end else if (quot < total_t'(STEP_MIN)) begin
          step_d[r] = STEP_MIN;
        end else begin
          step_d[r] = ofs_t'(quot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q <= 1'b0;
      shift_q  <= '0;
      res_q    <= '0;
      step_o   <= '0;
    end else begin
      freeze_q <= freeze;
      shift_q  <= shift;
      res_q    <= res_d;
      step_o   <= step_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the delayed interpolated beat is the beat whose error is on err_i
  `URN_ASSERT(samples_meet_error, ctl_q[LAT_ERR-1] == err_i.ctl)
  `URN_ASSERT(one_reference, $onehot0(reference))
  `URN_ASSERT(reference_held, (reference & enable) == '0)
  `URN_ASSERT_KNOWN(step_known, step_o)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_step_assert
    `URN_ASSERT(step_range, step_o[r] >= STEP_MIN && step_o[r] <= STEP_MAX)
  end

endmodule
