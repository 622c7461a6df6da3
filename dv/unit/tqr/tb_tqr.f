+incdir+rtl/include
+incdir+dv/model
rtl/core/tq_add_prefix.v
rtl/core/tq_csa_tree.v
rtl/core/tq_transform_pass.v
rtl/core/tq_tqr_fwd.v
rtl/core/tq_tqr_inv.v
rtl/core/tq_tqr_dc_inv.v
rtl/core/tq_tqr_dc.v
rtl/core/tq_tqr_store.v
rtl/core/tq_tqr.v
dv/sva/tq_tqr_chk.sv
dv/model/tq_model_pkg.sv
dv/unit/tqr/tb_tqr.sv
