+incdir+rtl/include
+incdir+dv/model
rtl/core/tq_add_prefix.v
rtl/core/tq_csa_tree.v
rtl/core/tq_ipred_dc.v
rtl/core/tq_ipred_i4.v
rtl/core/tq_ipred_plane.v
rtl/core/tq_ipred.v
dv/sva/tq_ipred_chk.sv
dv/model/tq_model_pkg.sv
dv/unit/ipred/tb_ipred.sv
