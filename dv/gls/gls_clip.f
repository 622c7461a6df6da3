+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
dv/gls/tq_gls_macros.v
dv/model/tq_model_pkg.sv
dv/tb/tq_tb_if.sv
dv/tb/tq_tb_pkg.sv
dv/tb/tb_top.sv
