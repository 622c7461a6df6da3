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
read_slang -I. tq_regs.v tq_regs_bank.v tq_regs_dq.v tq_regs_ws.v tq_regs_pic.v tq_pre.v tq_pre_cand.v tq_pre_spp.v tq_pool.v tq_out.v tq_ram_sp.v tq_formal_chk.sv tq_pre_env.sv --top tq_pre_env
prep -top tq_pre_env

[files]
../../rtl/include/tq_defs.vh
../../rtl/core/tq_regs.v
../../rtl/core/tq_regs_bank.v
../../rtl/core/tq_regs_dq.v
../../rtl/core/tq_regs_ws.v
../../rtl/core/tq_pre.v
../../rtl/core/tq_pre_cand.v
../../rtl/core/tq_pre_spp.v
../../rtl/core/tq_regs_pic.v
../../rtl/core/tq_pool.v
../../rtl/core/tq_out.v
../sva/tq_formal_chk.sv
tq_ram_sp.v
tq_pre_env.sv
