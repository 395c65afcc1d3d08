// files.f
// Adaptation engine unit test, closed through the combiner
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_comb.sv
${URN_ROOT}/rtl/urn_csa_tree.sv
${URN_ROOT}/rtl/urn_adapt_grad.sv
${URN_ROOT}/rtl/urn_adapt_step.sv
${URN_ROOT}/rtl/urn_adapt_restore.sv
${URN_ROOT}/rtl/urn_adapt_share.sv
${URN_ROOT}/rtl/urn_adapt_centroid.sv
${URN_ROOT}/rtl/urn_adapt.sv
${URN_ROOT}/dv/unit/adapt/tb_adapt.sv
