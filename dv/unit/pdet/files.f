// files.f
// Sources of the preliminary detector unit test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_pdet_ref.sv
${URN_ROOT}/rtl/urn_pdet_bm.sv
${URN_ROOT}/rtl/urn_pdet_half.sv
${URN_ROOT}/rtl/urn_pdet_block.sv
${URN_ROOT}/rtl/urn_pdet_acs.sv
${URN_ROOT}/rtl/urn_csa_tree.sv
${URN_ROOT}/rtl/urn_pdet_ted.sv
${URN_ROOT}/rtl/urn_pdet.sv
${URN_ROOT}/dv/unit/pdet/tb_pdet.sv
