# ============================================================================
# kg_cdc_handshake.sby : one delivery per word in kg_cdc_handshake
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kg_cdc_handshake_formal kg_sync2.sv kg_cdc_handshake.sv kg_cdc_handshake_formal.sv
prep -top kg_cdc_handshake_formal

[files]
rtl/common/kg_sync2.sv
rtl/common/kg_cdc_handshake.sv
formal/kg_cdc_handshake_formal.sv
