// files.f
// Sources of the sector sequencer test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/urn_seq.sv
${URN_ROOT}/dv/unit/seq/tb_seq.sv
