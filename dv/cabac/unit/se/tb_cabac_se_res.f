+incdir+rtl/include
+incdir+dv/cabac/model
rtl/cabac/tq_cabac_se_res.v
dv/cabac/model/tq_cabac_model_pkg.sv
dv/cabac/unit/se/tb_cabac_se_res.sv
