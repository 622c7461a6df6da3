+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/core/tq_add_prefix.v
rtl/core/tq_csa_tree.v
rtl/core/tq_transform_pass.v
rtl/core/tq_rst_sync.v
rtl/core/tq_axis_skid.v
rtl/core/tq_regs.v
rtl/core/tq_regs_bank.v
rtl/core/tq_regs_dq.v
rtl/core/tq_regs_ws.v
rtl/core/tq_regs_table.v
rtl/core/tq_regs_pic.v
rtl/core/tq_pre_cand.v
rtl/core/tq_pre_spp.v
rtl/core/tq_pre.v
rtl/core/tq_nbr.v
rtl/core/tq_ipred.v
rtl/core/tq_ipred_dc.v
rtl/core/tq_ipred_i4.v
rtl/core/tq_ipred_plane.v
rtl/core/tq_tqr.v
rtl/core/tq_tqr_fwd.v
rtl/core/tq_tqr_inv.v
rtl/core/tq_tqr_dc_inv.v
rtl/core/tq_tqr_dc.v
rtl/core/tq_tqr_store.v
rtl/core/tq_cost.v
rtl/core/tq_cost_i16.v
rtl/core/tq_cost_i4.v
rtl/core/tq_cost_prune.v
rtl/core/tq_cost_mb.v
rtl/core/tq_cost_rate.v
rtl/core/tq_cost_ssd.v
rtl/core/tq_cost_token.v
rtl/core/tq_cost_satd.v
rtl/core/tq_cost_ctrl.v
rtl/core/tq_inter.v
rtl/core/tq_inter_mvp.v
rtl/core/tq_inter_fin.v
rtl/core/tq_inter_issue.v
rtl/core/tq_pool.v
rtl/core/tq_out.v
rtl/core/tq_top.v
