+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/core/tq_regs_bank.v
rtl/core/tq_regs_dq.v
rtl/core/tq_regs_ws.v
rtl/core/tq_regs_table.v
rtl/core/tq_regs_pic.v
rtl/core/tq_regs.v
dv/sva/tq_regs_chk.sv
dv/unit/regs/tq_regs_model_pkg.sv
dv/unit/regs/tb_regs.sv
