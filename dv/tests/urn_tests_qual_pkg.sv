// =============================================================================
// urn_tests_qual_pkg.sv
// Reader qualification, offset clamp and correlator tests
// =============================================================================

package urn_tests_qual_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;
  import urn_tests_trk_pkg::*;
  import urn_tests_rel_pkg::*;
  import urn_tests_ref_pkg::*;

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_qual_test_create(string name, urn_env env);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
