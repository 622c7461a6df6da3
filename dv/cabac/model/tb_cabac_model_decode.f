+incdir+dv/model
+incdir+dv/cabac/model
dv/model/tq_model_pkg.sv
dv/cabac/model/tq_cabac_model_pkg.sv
dv/cabac/model/tb_cabac_model_decode.sv
