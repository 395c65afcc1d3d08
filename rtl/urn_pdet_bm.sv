// =============================================================================
// urn_pdet_bm.sv
// Detector branch metrics of every lane and window
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_bm
  import urn_tdmr_pkg::*;
(
  input  logic                                                             clk_i,
  input  logic                                                             rst_ni,
  input  comb_sample_t [       LANES-1:0]                                  sample_i,
  input  logic         [       LANES-1:0]                                  lane_on_i,
  input  logic         [PDET_WINDOWS-1:0][  PDET_REF_W-1:0]                ref_i,
  output logic         [       LANES-1:0][PDET_WINDOWS-1:0][PDET_BM_W-1:0] bm_o
);

  localparam int unsigned SampleW = COMB_W - 2;
  localparam int unsigned DiffW = PDET_REF_W + 1;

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

  // The pair sums are left to the next stage, which has room for them, so the
  // wires from the combiner and the metrics share this cycle alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bm_o <= '0;
    end else begin
      bm_o <= bm;
    end
  end

  `URN_ASSERT_KNOWN(pdet_bm_known, bm_o)

endmodule
