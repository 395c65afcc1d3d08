# =============================================================================
# inreg.sby
# Sector start and end rules of the input registers, unbounded
# =============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS +incdir+src src/urn_tdmr_pkg.sv src/urn_inreg.sv src/urn_inreg_props.sv src/urn_inreg_bind.sv --top urn_inreg -G NUM_READERS=2
hierarchy -top urn_inreg
setundef -anyseq -undriven
prep -top urn_inreg

[files]
src
