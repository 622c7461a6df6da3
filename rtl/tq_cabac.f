+incdir+rtl/include
rtl/core/tq_ram_sp.v
rtl/core/tq_rst_sync.v
rtl/cabac/tq_cabac_regs_queue.v
rtl/cabac/tq_cabac_regs.v
rtl/cabac/tq_cabac_in_buf.v
rtl/cabac/tq_cabac_in_slots.v
rtl/cabac/tq_cabac_in.v
rtl/cabac/tq_cabac_nbr.v
rtl/cabac/tq_cabac_se_res.v
rtl/cabac/tq_cabac_se_mb.v
rtl/cabac/tq_cabac_se.v
rtl/cabac/tq_cabac_ae_init.v
rtl/cabac/tq_cabac_ae_ctx.v
rtl/cabac/tq_cabac_ae_range.v
rtl/cabac/tq_cabac_ae_out.v
rtl/cabac/tq_cabac_ae.v
rtl/cabac/tq_cabac_nal_spill.v
rtl/cabac/tq_cabac_nal_ep.v
rtl/cabac/tq_cabac_nal_out.v
rtl/cabac/tq_cabac_nal.v
rtl/cabac/tq_cabac.v
