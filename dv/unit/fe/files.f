// files.f
// Front-end unit test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_fe.sv
${URN_ROOT}/dv/unit/fe/tb_fe.sv
