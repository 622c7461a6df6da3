# =============================================================================
# tq_pool.sby : pool ownership, unbounded proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f formal.f tq_formal_chk.sv tq_pool_env.sv --top tq_pool_env
prep -top tq_pool_env

[files]
rtl ../../rtl
formal.f ${TQ_FORMAL_FLIST}
../sva/tq_formal_chk.sv
tq_ram_sp.v
tq_pool_env.sv
