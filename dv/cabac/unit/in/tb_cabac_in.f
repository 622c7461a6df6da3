+incdir+rtl/include
+incdir+dv/cabac/model
rtl/core/tq_ram_sp.v
rtl/cabac/tq_cabac_in_buf.v
rtl/cabac/tq_cabac_in_slots.v
rtl/cabac/tq_cabac_in.v
dv/cabac/sva/tq_cabac_in_chk.sv
dv/cabac/model/tq_cabac_model_pkg.sv
dv/cabac/unit/in/tb_cabac_in.sv
