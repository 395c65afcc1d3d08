// macros.f
// Simulation models of the memory macros
${URN_ROOT}/rtl/macros/fakeram7_256x32.sv
${URN_ROOT}/rtl/macros/fakeram7_2048x39.sv
${URN_ROOT}/rtl/macros/fakeregfile_128x64.sv
