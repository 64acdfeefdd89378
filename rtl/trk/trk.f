// Tracking-loop engine. Needs rtl/common/common.f before it.
rtl/trk/acg_trk_pkg.sv
rtl/trk/acg_trk_prof.sv
rtl/trk/acg_trk_regs.sv
rtl/trk/acg_trk_in.sv
rtl/trk/acg_trk_disc.sv
rtl/trk/acg_trk_filt.sv
rtl/trk/acg_trk_out.sv
rtl/trk/acg_trk_slots.sv
rtl/trk/acg_trk_iter_disc.sv
rtl/trk/acg_trk_iter_alu.sv
rtl/trk/acg_trk_iter.sv
rtl/trk/acg_trk.sv
