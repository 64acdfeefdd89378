rtl/regs/acg_regs_pkg.sv
rtl/regs/acg_axil_sub.sv
rtl/regs/acg_reg_demux.sv
rtl/regs/acg_irq_sync.sv
rtl/regs/acg_irq_ctrl.sv
rtl/regs/acg_reg_cg_guard.sv
rtl/regs/acg_dma_cg_ctrl.sv
rtl/regs/acg_qch_ctrl.sv
rtl/regs/acg_regs_global.sv
rtl/regs/acg_pwr_core.sv
rtl/regs/acg_regs.sv
