// Group-correlator acquisition engine. Needs rtl/common/common.f and the code-generator
// package and feeder (rtl/codegen/codegen.f) before it.
rtl/acq/acg_acq_pkg.sv
rtl/acq/acg_acq_rd_cmd.sv
rtl/acq/acg_acq_rd_nco.sv
rtl/acq/acg_acq_rd_car.sv
rtl/acq/acg_acq_rd_iad.sv
rtl/acq/acg_acq_rd.sv
rtl/acq/acg_acq_blk.sv
rtl/acq/acg_acq_code.sv
rtl/acq/acg_acq_sec.sv
rtl/acq/acg_acq_rot.sv
rtl/acq/acg_acq_bin.sv
rtl/acq/acg_acq_dp.sv
rtl/acq/acg_acq_pi_sec.sv
rtl/acq/acg_acq_pi.sv
rtl/acq/acg_acq_peak_scan.sv
rtl/acq/acg_acq_peak_ins.sv
rtl/acq/acg_acq_peak_sum.sv
rtl/acq/acg_acq_peak_best.sv
rtl/acq/acg_acq_peak_vfy.sv
rtl/acq/acg_acq_peak.sv
rtl/acq/acg_acq_map.sv
rtl/acq/acg_acq_dump.sv
rtl/acq/acg_acq_post.sv
rtl/acq/acg_acq_jset.sv
rtl/acq/acg_acq_pcmd.sv
rtl/acq/acg_acq_pseq.sv
rtl/acq/acg_acq_fin.sv
rtl/acq/acg_acq_ho.sv
rtl/acq/acg_acq_jlat.sv
rtl/acq/acg_acq_jseq.sv
rtl/acq/acg_acq_hosel.sv
rtl/acq/acg_acq_res.sv
rtl/acq/acg_acq_ctl.sv
rtl/acq/acg_acq_regs.sv
rtl/acq/acg_acq.sv
