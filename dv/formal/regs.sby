# =============================================================================
# regs.sby
# Register block commit and zone prefetch proofs, unbounded
# =============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS +incdir+src src/urn_tdmr_pkg.sv src/urn_ram_1p_free.sv src/urn_zone.sv src/urn_regs_event.sv src/urn_regs_coef.sv src/urn_regs.sv src/urn_zone_props.sv src/urn_regs_props.sv src/urn_regs_bind.sv --top urn_regs -G NUM_READERS=3
hierarchy -top urn_regs
setundef -anyseq -undriven
prep -top urn_regs

[files]
src
