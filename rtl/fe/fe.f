rtl/fe/acg_fe_pkg.sv
rtl/fe/acg_fe_regs.sv
rtl/fe/acg_fe_iregs.sv
rtl/fe/acg_fe_unpack.sv
rtl/fe/acg_fe_blank.sv
rtl/fe/acg_fe_notch.sv
rtl/fe/acg_fe_nctl.sv
rtl/fe/acg_fe_mix.sv
rtl/fe/acg_fe_fir.sv
rtl/fe/acg_fe_requant.sv
rtl/fe/acg_fe_agc.sv
rtl/fe/acg_fe_pack.sv
rtl/fe/acg_fe_jam.sv
rtl/fe/acg_fe_mon.sv
rtl/fe/acg_fe_det.sv
rtl/fe/acg_fe_dump.sv
rtl/fe/acg_fe_intf.sv
rtl/fe/acg_fe_cdc.sv
rtl/fe/acg_fe.sv
rtl/fe/acg_timebase.sv
