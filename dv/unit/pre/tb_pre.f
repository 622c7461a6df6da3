+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/core/tq_pre_cand.v
rtl/core/tq_pre_spp.v
rtl/core/tq_pre.v
dv/sva/tq_pre_chk.sv
dv/unit/spp/tq_spp_ref_pkg.sv
dv/unit/pre/tb_pre.sv
