+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/cabac/tq_cabac_nal_spill.v
dv/cabac/sva/tq_cabac_nal_spill_chk.sv
dv/cabac/unit/nal/tb_cabac_nal_spill.sv
