// files.f
// Sources of the timing recovery and alignment estimator test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_timing.sv
${URN_ROOT}/rtl/urn_align_corr.sv
${URN_ROOT}/rtl/urn_align_cordic.sv
${URN_ROOT}/rtl/urn_align_est.sv
${URN_ROOT}/rtl/urn_align_ref.sv
${URN_ROOT}/rtl/urn_align.sv
${URN_ROOT}/dv/unit/timing/tb_timing.sv
