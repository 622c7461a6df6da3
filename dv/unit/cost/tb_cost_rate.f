+incdir+rtl/include
rtl/core/tq_cost_token.v
rtl/core/tq_cost_rate.v
dv/unit/cost/tb_cost_rate.sv
