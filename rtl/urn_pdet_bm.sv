// =============================================================================
// urn_pdet_bm.sv
// Detector branch metrics and lane-pair sums
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_bm
  import urn_tdmr_pkg::*;
(
  input  logic                                                             clk_i,
  input  logic                                                             rst_ni,
  input  comb_sample_t [       LANES-1:0]                                  sample_i,
  input  logic         [       LANES-1:0]                                  lane_on_i,
  input  logic         [PDET_WINDOWS-1:0][PDET_REF_W-1:0]                  ref_i,
  output logic         [     LANES/2-1:0][          63:0][PDET_PAIR_W-1:0] pair_o
);

  localparam int unsigned SampleW = COMB_W - 2;
  localparam int unsigned DiffW = PDET_REF_W + 1;
  localparam int unsigned Pairs = LANES / 2;

  typedef logic [PDET_BM_W-1:0] bm_t;

  localparam logic [DiffW-2:0] BmMax = (DiffW - 1)'((1 << PDET_BM_W) - 1);

  // ===========================================================================
  // Branch metrics
  // ===========================================================================

  // The magnitude of a negative difference is taken as its complement, the
  // distance from the centre of the truncated sample's interval less half an LSB.
  function automatic bm_t branch_metric(input logic signed [SampleW-1:0] sample,
                                        input logic signed [PDET_REF_W-1:0] level);
    logic signed [DiffW-1:0] diff;
    logic        [DiffW-2:0] magnitude;
    diff      = DiffW'(sample) - DiffW'(level);
    magnitude = diff[DiffW-1] ? ~diff[DiffW-2:0] : diff[DiffW-2:0];
    return (magnitude > BmMax) ? bm_t'(BmMax) : bm_t'(magnitude);
  endfunction

  bm_t [LANES-1:0][PDET_WINDOWS-1:0] bm;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      for (int unsigned w = 0; w < PDET_WINDOWS; w++) begin
        bm[k][w] = '0;
        if (lane_on_i[k]) begin
          bm[k][w] = branch_metric($signed(sample_i[k][COMB_W-1:2]), $signed(ref_i[w]));
        end
      end
    end
  end

  // ===========================================================================
  // Pair sums
  // ===========================================================================

  logic [Pairs-1:0][63:0][PDET_PAIR_W-1:0] pair_d;

  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      for (int unsigned u = 0; u < 64; u++) begin
        pair_d[p][u] = PDET_PAIR_W'(bm[2*p+1][u[4:0]]) + PDET_PAIR_W'(bm[2*p][u[5:1]]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_o <= '0;
    end else begin
      pair_o <= pair_d;
    end
  end

  `URN_ASSERT_KNOWN(pdet_bm_pair_known, pair_o)

endmodule
