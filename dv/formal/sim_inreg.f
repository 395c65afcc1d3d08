// sim_inreg.f
// Input register properties bound into the top-level testbench
${URN_ROOT}/dv/formal/urn_inreg_props.sv
${URN_ROOT}/dv/formal/urn_inreg_bind.sv
