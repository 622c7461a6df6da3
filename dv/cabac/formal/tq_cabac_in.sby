# =============================================================================
# tq_cabac_in.sby : record buffer slots, ownership and order
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 72
cover: mode cover
cover: depth 75

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -f formal.f tq_cabac_in_env.sv --top tq_cabac_in_env
prep -top tq_cabac_in_env
setundef -anyseq

[files]
rtl ../../../rtl
formal.f ${TQ_CABAC_FORMAL_FLIST}
../../formal/tq_ram_sp.v
tq_cabac_in_env.sv
