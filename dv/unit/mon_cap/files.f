// files.f
// Sources of the capture buffer test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/macros/fakeram7_2048x39.sv
${URN_ROOT}/rtl/urn_ram_1p.sv
${URN_ROOT}/rtl/urn_mon_cap.sv
${URN_ROOT}/dv/unit/mon_cap/tb_mon_cap.sv
