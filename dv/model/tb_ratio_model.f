+incdir+dv/model
+incdir+dv/tb
dv/model/tq_model_pkg.sv
dv/tb/tq_tb_if.sv
dv/tb/tq_tb_pkg.sv
dv/model/tb_ratio_model.sv
