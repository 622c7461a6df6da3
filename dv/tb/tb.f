-f rtl/tq_top.f
+incdir+dv/model
+incdir+dv/tb
dv/model/tq_model_pkg.sv
dv/tb/tq_tb_if.sv
dv/tb/tq_tb_pkg.sv
dv/tb/tq_tb_switch_mon.sv
dv/tb/tq_tb_fetch_mon.sv
dv/tb/tq_tb_bank_mon.sv
dv/sva/tq_regs_chk.sv
dv/sva/tq_pre_chk.sv
dv/sva/tq_nbr_chk.sv
dv/sva/tq_ipred_chk.sv
dv/sva/tq_tqr_chk.sv
dv/sva/tq_cost_chk.sv
dv/sva/tq_cost_i4_chk.sv
dv/sva/tq_cost_satd_chk.sv
dv/sva/tq_inter_chk.sv
dv/sva/tq_pool_chk.sv
dv/sva/tq_out_chk.sv
dv/sva/tq_top_chk.sv
dv/sva/tq_axis_skid_chk.sv
dv/sva/tq_abort_chk.sv
dv/sva/tq_formal_chk.sv
dv/tb/tb_top.sv
