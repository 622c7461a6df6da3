# =============================================================================
# tq_cabac_regs_queue.sby : slice queue entries, ownership and order
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 50

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -f formal.f tq_cabac_regs_queue_env.sv --top tq_cabac_regs_queue_env
prep -top tq_cabac_regs_queue_env

[files]
rtl ../../../rtl
formal.f ${TQ_CABAC_FORMAL_FLIST}
../../formal/tq_ram_sp.v
tq_cabac_regs_queue_env.sv
