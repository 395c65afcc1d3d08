// sim_obuf.f
// Output buffer properties bound into the unit testbench
${URN_ROOT}/dv/formal/urn_obuf_props.sv
${URN_ROOT}/dv/formal/urn_obuf_bind.sv
