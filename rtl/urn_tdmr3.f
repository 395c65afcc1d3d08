// urn_tdmr3.f
// Sources of the 3-reader build, package first
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_farrow_coef_pkg.sv
${URN_ROOT}/rtl/urn_rst_sync.sv
${URN_ROOT}/rtl/urn_ram_1p.sv
${URN_ROOT}/rtl/urn_ram_1r1w.sv
${URN_ROOT}/rtl/urn_inreg.sv
${URN_ROOT}/rtl/urn_fe.sv
${URN_ROOT}/rtl/urn_skew.sv
${URN_ROOT}/rtl/urn_align_corr.sv
${URN_ROOT}/rtl/urn_align_cordic.sv
${URN_ROOT}/rtl/urn_align_est.sv
${URN_ROOT}/rtl/urn_align_ref.sv
${URN_ROOT}/rtl/urn_align.sv
${URN_ROOT}/rtl/urn_align_qual.sv
${URN_ROOT}/rtl/urn_align_track_lags.sv
${URN_ROOT}/rtl/urn_align_track.sv
${URN_ROOT}/rtl/urn_timing.sv
${URN_ROOT}/rtl/urn_interp_bank.sv
${URN_ROOT}/rtl/urn_csa_tree.sv
${URN_ROOT}/rtl/urn_interp_lane.sv
${URN_ROOT}/rtl/urn_interp.sv
${URN_ROOT}/rtl/urn_comb.sv
${URN_ROOT}/rtl/urn_pdet_ref.sv
${URN_ROOT}/rtl/urn_pdet_bm.sv
${URN_ROOT}/rtl/urn_pdet_half.sv
${URN_ROOT}/rtl/urn_pdet_block.sv
${URN_ROOT}/rtl/urn_pdet_acs.sv
${URN_ROOT}/rtl/urn_pdet_ted.sv
${URN_ROOT}/rtl/urn_pdet.sv
${URN_ROOT}/rtl/urn_adapt_grad.sv
${URN_ROOT}/rtl/urn_adapt_step.sv
${URN_ROOT}/rtl/urn_adapt_restore.sv
${URN_ROOT}/rtl/urn_adapt_share.sv
${URN_ROOT}/rtl/urn_adapt_centroid.sv
${URN_ROOT}/rtl/urn_adapt.sv
${URN_ROOT}/rtl/urn_seq.sv
${URN_ROOT}/rtl/urn_obuf_pack.sv
${URN_ROOT}/rtl/urn_obuf.sv
${URN_ROOT}/rtl/urn_mon_cap.sv
${URN_ROOT}/rtl/urn_mon.sv
${URN_ROOT}/rtl/urn_zone.sv
${URN_ROOT}/rtl/urn_regs_event.sv
${URN_ROOT}/rtl/urn_regs_coef.sv
${URN_ROOT}/rtl/urn_regs.sv
${URN_ROOT}/rtl/urn_tdmr_core.sv
${URN_ROOT}/rtl/urn_tdmr3.sv
