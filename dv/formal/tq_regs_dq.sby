# =============================================================================
# tq_regs_dq.sby : descriptor queue, unbounded proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -f formal.f tq_formal_chk.sv tq_regs_dq_env.sv --top tq_regs_dq_env
prep -top tq_regs_dq_env

[files]
rtl ../../rtl
formal.f ${TQ_FORMAL_FLIST}
../sva/tq_formal_chk.sv
tq_ram_sp.v
tq_regs_dq_env.sv
