-f rtl/tq_top.f
-f rtl/tq_cabac.f
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/cabac/model
dv/model/tq_model_pkg.sv
dv/cabac/model/tq_cabac_model_pkg.sv
dv/tb/tq_tb_if.sv
dv/tb/tq_tb_pkg.sv
dv/tb/tq_tb_switch_mon.sv
dv/tb/tq_tb_fetch_mon.sv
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
dv/cabac/sva/tq_cabac_regs_chk.sv
dv/cabac/sva/tq_cabac_in_chk.sv
dv/cabac/sva/tq_cabac_nbr_chk.sv
dv/cabac/sva/tq_cabac_se_chk.sv
dv/cabac/sva/tq_cabac_ae_chk.sv
dv/cabac/sva/tq_cabac_nal_chk.sv
dv/cabac/sva/tq_cabac_nal_spill_chk.sv
dv/cabac/join/tq_join_if.sv
dv/cabac/join/tq_join_pkg.sv
dv/cabac/join/tb_join.sv
