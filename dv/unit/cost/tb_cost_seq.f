+incdir+rtl/include
+incdir+dv/model
rtl/core/tq_add_prefix.v
rtl/core/tq_csa_tree.v
rtl/core/tq_transform_pass.v
rtl/core/tq_ipred_dc.v
rtl/core/tq_ipred_i4.v
rtl/core/tq_ipred_plane.v
rtl/core/tq_ipred.v
rtl/core/tq_tqr_fwd.v
rtl/core/tq_tqr_inv.v
rtl/core/tq_tqr_dc_inv.v
rtl/core/tq_tqr_dc.v
rtl/core/tq_tqr_store.v
rtl/core/tq_tqr.v
rtl/core/tq_cost_token.v
rtl/core/tq_cost_rate.v
rtl/core/tq_cost_ssd.v
rtl/core/tq_cost_i16.v
rtl/core/tq_cost_i4.v
rtl/core/tq_cost_prune.v
rtl/core/tq_cost_satd.v
rtl/core/tq_cost_mb.v
rtl/core/tq_cost_ctrl.v
rtl/core/tq_cost.v
rtl/core/tq_pool.v
dv/sva/tq_cost_chk.sv
dv/sva/tq_cost_i4_chk.sv
dv/sva/tq_cost_satd_chk.sv
dv/sva/tq_tqr_chk.sv
dv/sva/tq_ipred_chk.sv
dv/sva/tq_pool_chk.sv
dv/model/tq_model_pkg.sv
dv/unit/cost/tb_cost_seq.sv
