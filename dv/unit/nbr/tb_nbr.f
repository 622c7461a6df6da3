+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/core/tq_nbr.v
dv/sva/tq_nbr_chk.sv
dv/unit/nbr/tb_nbr.sv
