// files.f
// Sources of the output buffer test
+incdir+${URN_ROOT}/rtl
${URN_ROOT}/rtl/urn_tdmr_pkg.sv
${URN_ROOT}/rtl/macros/fakeregfile_128x64.sv
${URN_ROOT}/rtl/urn_ram_1r1w.sv
${URN_ROOT}/rtl/urn_obuf_pack.sv
${URN_ROOT}/rtl/urn_obuf.sv
${URN_ROOT}/dv/unit/obuf/tb_obuf.sv
