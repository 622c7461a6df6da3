# =============================================================================
# tq_regs_dq.sby : descriptor queue, unbounded proof
# =============================================================================

[options]
mode prove
depth 8

[engines]
abc pdr

[script]
read_slang -I. tq_regs_dq.v tq_regs_dq_formal.sv --top tq_regs_dq_formal
prep -top tq_regs_dq_formal

[files]
../../rtl/include/tq_defs.vh
../../rtl/core/tq_regs_dq.v
tq_regs_dq_formal.sv
