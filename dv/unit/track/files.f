// files.f
// Offset tracking unit test: tracking unit, skew buffer, interpolator
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_farrow_coef_pkg.sv
${URN_ROOT}/rtl/urn_interp_bank.sv
${URN_ROOT}/rtl/urn_skew.sv
${URN_ROOT}/rtl/urn_csa_tree.sv
${URN_ROOT}/rtl/urn_interp_lane.sv
${URN_ROOT}/rtl/urn_interp.sv
${URN_ROOT}/rtl/urn_align_qual.sv
${URN_ROOT}/rtl/urn_align_track_lags.sv
${URN_ROOT}/rtl/urn_align_track.sv
${URN_ROOT}/dv/unit/track/tb_track.sv
