// acg_top: the whole block, dependencies first. Paths are relative to the repository root.
// The interface types shared by the units are in acg_pkg (rtl/common/common.f); each unit
// list starts with its own package, if any, and needs no other unit list before it.
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/fe/fe.f
-f rtl/sbuf/sbuf.f
-f rtl/lane/lane.f
-f rtl/codegen/codegen.f
-f rtl/chan/chan.f
-f rtl/sched/sched.f
-f rtl/trk/trk.f
-f rtl/lock/lock.f
-f rtl/acq/acq.f
-f rtl/jobq/jobq.f
-f rtl/dma/dma.f
rtl/top/acg_top.sv
