// sim_regs.f
// Register block and zone table properties bound into the unit testbench
${URN_ROOT}/dv/formal/urn_zone_props.sv
${URN_ROOT}/dv/formal/urn_regs_props.sv
${URN_ROOT}/dv/formal/urn_regs_bind.sv
