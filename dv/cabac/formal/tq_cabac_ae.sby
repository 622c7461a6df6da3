# =============================================================================
# tq_cabac_ae.sby : arithmetic coder control token order
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

# The context store's outputs, the busy flag of its initialization and the
# range and low updates become free values, so the proof covers any bits
# shifted out of low, any carry and any wait for the initialization. Shifts
# past a vector's end and other undefined values become free values as well.
[script]
read_slang -f formal.f tq_cabac_ae_env.sv --top tq_cabac_ae_env
cutpoint -noscopeinfo w:u_ae.rd_* w:u_ae.init_busy
prep -top tq_cabac_ae_env
cutpoint -noscopeinfo w:u_ae.u_range.sum w:u_ae.u_range.shift w:u_ae.u_range.shifted w:u_ae.u_range.next_range w:u_ae.u_range.low_bypass
techmap t:$shiftx
setundef -anyseq

[files]
rtl ../../../rtl
formal.f ${TQ_CABAC_FORMAL_FLIST}
../../formal/tq_ram_sp.v
tq_cabac_ae_env.sv
