+incdir+dv/model
dv/model/tq_model_pkg.sv
dv/model/tb_model_selftest.sv
