# =============================================================================
# obuf.sby
# Output buffer FIFO proofs at a FIFO depth of eight
# =============================================================================

# control: counting, full, empty, pointer, AXI stability and progress
#          properties, unbounded by property-directed reachability
# order:   tracked-beat content and order with the stored-copy invariants,
#          unbounded by k-induction, taking the control properties as proven

[tasks]
control
order

[options]
mode prove
timeout 300
order: depth 6

[engines]
control: abc pdr
order: smtbmc bitwuzla

[script]
control: read_slang -D FORMAL -D SYNTHESIS +incdir+src src/urn_tdmr_pkg.sv src/urn_ram_1r1w.sv src/urn_obuf_pack.sv src/urn_obuf.sv src/urn_obuf_props.sv src/urn_obuf_bind.sv --top urn_obuf
order: read_slang -D FORMAL -D SYNTHESIS -D URN_FORMAL_ORDER +incdir+src src/urn_tdmr_pkg.sv src/urn_ram_1r1w.sv src/urn_obuf_pack.sv src/urn_obuf.sv src/urn_obuf_props.sv src/urn_obuf_bind.sv --top urn_obuf
hierarchy -top urn_obuf
setundef -anyseq -undriven
prep -top urn_obuf

[files]
src
