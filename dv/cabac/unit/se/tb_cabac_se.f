+incdir+rtl/include
+incdir+dv/cabac/model
rtl/cabac/tq_cabac_se_res.v
rtl/cabac/tq_cabac_se_mb.v
rtl/cabac/tq_cabac_se.v
dv/cabac/sva/tq_cabac_se_chk.sv
dv/cabac/model/tq_cabac_model_pkg.sv
dv/cabac/unit/se/tb_cabac_se.sv
