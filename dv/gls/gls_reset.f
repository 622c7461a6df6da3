dv/gls/tq_gls_macros.v
dv/gls/tb_gls_reset.sv
