// urn_tdmr2_tb.f
// Top-level testbench of the 2-reader build
-f ${URN_ROOT}/rtl/macros.f
+define+URN_TDMR2
-f ${URN_ROOT}/rtl/urn_tdmr2.f
${URN_ROOT}/dv/tb/urn_model_dpi.sv
${URN_ROOT}/dv/tb/urn_gen_dpi.sv
${URN_ROOT}/dv/tb/urn_prog_dpi.sv
${URN_ROOT}/dv/tb/urn_tb_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_rdr_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_trk_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_rel_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_ref_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_qual_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_gain_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_lock_pkg.sv
${URN_ROOT}/dv/tests/urn_tests_era_pkg.sv
${URN_ROOT}/dv/tb/tb_top.sv
