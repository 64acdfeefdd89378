// acg_chan: channel state unit. Needs rtl/common/common.f before it.
rtl/chan/acg_chan_pkg.sv
rtl/chan/acg_chan_own.sv
rtl/chan/acg_chan_init.sv
rtl/chan/acg_chan_ld.sv
rtl/chan/acg_chan_wb.sv
rtl/chan/acg_chan_regs.sv
rtl/chan/acg_chan_prop.sv
rtl/chan/acg_chan_arb.sv
rtl/chan/acg_chan_flags.sv
rtl/chan/acg_chan_cfg_rd.sv
rtl/chan/acg_chan_ctx.sv
rtl/chan/acg_chan.sv
