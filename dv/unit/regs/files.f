// files.f
// Sources of the register block testbench
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/macros/fakeram7_256x32.sv
${URN_ROOT}/rtl/macros/fakeram7_2048x39.sv
${URN_ROOT}/rtl/urn_ram_1p.sv
${URN_ROOT}/rtl/urn_zone.sv
${URN_ROOT}/rtl/urn_regs_event.sv
${URN_ROOT}/rtl/urn_regs_coef.sv
${URN_ROOT}/rtl/urn_regs.sv
${URN_ROOT}/rtl/urn_mon_cap.sv
${URN_ROOT}/rtl/urn_mon.sv
${URN_ROOT}/dv/unit/regs/tb_regs.sv
