// Acquisition job queue. Needs rtl/common/common.f before it.
rtl/jobq/acg_jobq_pkg.sv
rtl/jobq/acg_jobq_ent.sv
rtl/jobq/acg_jobq_sel.sv
rtl/jobq/acg_jobq_rec.sv
rtl/jobq/acg_jobq_run.sv
rtl/jobq/acg_jobq_regs.sv
rtl/jobq/acg_jobq.sv
