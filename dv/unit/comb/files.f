// files.f
// Combiner unit test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_csa_tree.sv
${URN_ROOT}/rtl/urn_comb.sv
${URN_ROOT}/dv/unit/comb/tb_comb.sv
