// Common cells. The ASAP7 RAM mapping (rtl/common/tech/asap7/asap7.f) is added after this
// list when ACG_ASAP7 is defined; its macro simulation models are in
// rtl/common/tech/asap7/models/models.f (simulation only).
rtl/common/acg_pkg.sv
rtl/common/acg_sync_2ff.sv
rtl/common/acg_reset_sync.sv
rtl/common/acg_sync_pulse.sv
rtl/common/acg_fifo_async.sv
rtl/common/acg_fifo_sync.sv
rtl/common/acg_skid.sv
rtl/common/acg_ram_sp.sv
rtl/common/acg_ram_1r1w.sv
rtl/common/acg_clock_gate.sv
rtl/common/acg_lzc.sv
rtl/common/acg_arb_rr.sv
rtl/common/acg_arb_fixed.sv
rtl/common/acg_reg_port_chk.sv
rtl/common/acg_reg_resp.sv
rtl/common/acg_reg_bridge.sv
rtl/common/acg_cordic_vec.sv
rtl/common/acg_cordic_iter.sv
rtl/common/acg_div_prep.sv
rtl/common/acg_div_sat.sv
rtl/common/acg_div.sv
rtl/common/acg_div_iter.sv
