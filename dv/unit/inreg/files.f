// files.f
// Sources of the input register test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_inreg.sv
${URN_ROOT}/dv/unit/inreg/tb_inreg.sv
