// Lock, C/N0 and bit-sync unit. Needs rtl/common/common.f before it.
rtl/lock/acg_lock_pkg.sv
rtl/lock/acg_lock_pll.sv
rtl/lock/acg_lock_cn0.sv
rtl/lock/acg_lock_fll.sv
rtl/lock/acg_lock_bsync.sv
rtl/lock/acg_lock_ssync.sv
rtl/lock/acg_lock_sym.sv
rtl/lock/acg_lock_det.sv
rtl/lock/acg_lock_regs.sv
rtl/lock/acg_lock_state.sv
rtl/lock/acg_lock_rsp.sv
rtl/lock/acg_lock.sv
