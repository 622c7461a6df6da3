-f rtl/tq_cabac.f
+incdir+dv/model
+incdir+dv/cabac/model
+incdir+dv/cabac/tb
dv/model/tq_model_pkg.sv
dv/cabac/model/tq_cabac_model_pkg.sv
dv/cabac/sva/tq_cabac_regs_chk.sv
dv/cabac/sva/tq_cabac_in_chk.sv
dv/cabac/sva/tq_cabac_nbr_chk.sv
dv/cabac/sva/tq_cabac_se_chk.sv
dv/cabac/sva/tq_cabac_ae_chk.sv
dv/cabac/sva/tq_cabac_nal_chk.sv
dv/cabac/sva/tq_cabac_nal_spill_chk.sv
dv/cabac/tb/tq_cabac_tb_if.sv
dv/cabac/tb/tq_cabac_tb_pkg.sv
dv/cabac/tb/tb_cabac.sv
