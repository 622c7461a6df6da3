# =============================================================================
# tq_out.sby : formatter packets, markers and progress
# =============================================================================
# Unbounded by k-induction, with the invariants of the checker

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
read_slang -f formal.f tq_formal_chk.sv tq_out_env.sv --top tq_out_env
prep -top tq_out_env

[files]
rtl ../../rtl
formal.f ${TQ_FORMAL_FLIST}
../sva/tq_formal_chk.sv
tq_ram_sp.v
tq_out_env.sv
