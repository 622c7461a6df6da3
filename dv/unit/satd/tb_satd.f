+incdir+rtl/include
rtl/core/tq_add_prefix.v
rtl/core/tq_csa_tree.v
rtl/core/tq_cost_satd.v
dv/sva/tq_cost_satd_chk.sv
dv/unit/satd/tb_satd.sv
