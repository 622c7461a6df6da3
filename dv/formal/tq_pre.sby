# =============================================================================
# tq_pre.sby : stage-1 slot ring, unbounded proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f formal.f tq_formal_chk.sv tq_pre_env.sv --top tq_pre_env
prep -top tq_pre_env

[files]
rtl ../../rtl
formal.f ${TQ_FORMAL_FLIST}
../sva/tq_formal_chk.sv
tq_ram_sp.v
tq_pre_env.sv
