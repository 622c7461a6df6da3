+incdir+rtl/include
+incdir+dv/cabac/model
dv/cabac/model/tq_cabac_model_pkg.sv
rtl/cabac/tq_cabac_ae_ctx.v
rtl/cabac/tq_cabac_ae_init.v
rtl/cabac/tq_cabac_ae_range.v
rtl/cabac/tq_cabac_ae_out.v
rtl/cabac/tq_cabac_ae.v
dv/cabac/sva/tq_cabac_ae_chk.sv
dv/cabac/unit/ae/tb_cabac_ae.sv
