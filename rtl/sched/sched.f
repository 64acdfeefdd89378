// acg_sched: channel scheduler. Needs rtl/common/common.f before it.
rtl/sched/acg_sched_bank.sv
rtl/sched/acg_sched_store.sv
rtl/sched/acg_sched_store_ff.sv
rtl/sched/acg_sched_elig.sv
rtl/sched/acg_sched_tree.sv
rtl/sched/acg_sched_issue.sv
rtl/sched/acg_sched_regs.sv
rtl/sched/acg_sched.sv
