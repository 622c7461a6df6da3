# =============================================================================
# tq_out.sby : formatter packets, markers and progress
# =============================================================================
# prove and progress are unbounded proofs. The marker contents, an ordering
# against a reference FIFO that the property-directed engine did not close in
# 15 minutes, are a bounded proof to a depth of 20 cycles in markers.

[tasks]
prove
progress
markers
cover

[options]
prove: mode prove
progress: mode prove
markers: mode bmc
markers: depth 20
cover: mode cover
cover: depth 70

[engines]
prove: abc pdr
progress: abc pdr
markers: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -I. tq_regs.v tq_regs_bank.v tq_regs_dq.v tq_regs_ws.v tq_regs_pic.v tq_pre.v tq_pre_cand.v tq_pre_spp.v tq_pool.v tq_out.v tq_ram_sp.v tq_formal_chk.sv tq_out_env.sv --top tq_out_env
markers: read_slang -I. tq_regs.v tq_regs_bank.v tq_regs_dq.v tq_regs_ws.v tq_regs_pic.v tq_pre.v tq_pre_cand.v tq_pre_spp.v tq_pool.v tq_out.v tq_ram_sp.v tq_formal_chk.sv tq_out_env.sv --top tq_out_env
cover: read_slang -I. tq_regs.v tq_regs_bank.v tq_regs_dq.v tq_regs_ws.v tq_regs_pic.v tq_pre.v tq_pre_cand.v tq_pre_spp.v tq_pool.v tq_out.v tq_ram_sp.v tq_formal_chk.sv tq_out_env.sv --top tq_out_env
progress: read_slang -I. tq_regs.v tq_regs_bank.v tq_regs_dq.v tq_regs_ws.v tq_regs_pic.v tq_pre.v tq_pre_cand.v tq_pre_spp.v tq_pool.v tq_out.v tq_ram_sp.v tq_formal_chk.sv -DTQ_FORMAL_FAIR tq_out_env.sv --top tq_out_env
prep -top tq_out_env
prove: flatten
prove: chformal -remove c:*f_out_rec_marker c:*f_out_pix_marker
progress: flatten
progress: chformal -assert -remove c:*f_out_* c:*f_out_progress %d
markers: flatten
markers: chformal -assert -remove c:*f_out_* c:*f_out_rec_marker c:*f_out_pix_marker %u %d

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
tq_out_env.sv
