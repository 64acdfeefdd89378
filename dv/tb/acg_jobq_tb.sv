// acg_jobq_tb: Verilator testbench wrapper of the acquisition job queue.
// Function: acg_jobq (CFG = `ACG_CFG, BASE_ADDR 0x78000) alone, with every struct port opened
//   into flat fields so that the test drives and reads them by name and not by struct layout:
//   the engine side (job, abort, result), the handover side (request and answer), the result
//   records, the events, quiesce and busy, and the register port. The result's distinct peak
//   list is res_top_<field>_i[q], q = 0 first in key order; the group bests are
//   res_bests_<field>_i[g], g < S (groups S and up of the struct are 0).
// Latency: none (wiring only).
// Handshakes: those of acg_jobq; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_jobq_tb #(
    parameter  acg_pkg::acg_cfg_t CFG = `ACG_CFG,
    localparam int unsigned       NT  = acg_pkg::ACQ_TOP,
    localparam int unsigned       NS  = CFG.acq_sections
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Job to the engine
    output logic                                 job_valid_o,
    input  logic                                 job_ready_i,
    output logic [                    7:0]       job_job_id_o,
    output logic [                    1:0]       job_band_o,
    output logic [                    1:0]       job_log2_spc_o,
    output logic [                    2:0]       job_group_o,
    output logic                                 job_verify_en_o,
    output logic                                 job_map_dump_o,
    output logic                                 job_code_src_o,
    output logic                                 job_boc_en_o,
    output logic [                    5:0]       job_mem_slot_o,
    output logic [                   13:0]       job_code_len_o,
    output logic [                   13:0]       job_l1_fb_o,
    output logic [                   13:0]       job_l1_out_o,
    output logic [                   13:0]       job_l1_init_o,
    output logic [                   13:0]       job_l1_short_o,
    output logic [                   13:0]       job_l2_fb_o,
    output logic [                   13:0]       job_l2_out_o,
    output logic [                   13:0]       job_l2_init_o,
    output logic [                   13:0]       job_l2_short_o,
    output logic [                   15:0]       job_phase_start_o,
    output logic [                   15:0]       job_phase_count_o,
    output logic [                   31:0]       job_dop_centre_o,
    output logic [                   31:0]       job_dop_step_o,
    output logic [                    7:0]       job_coh_o,
    output logic [                   15:0]       job_noncoh_o,
    output logic [                    7:0]       job_dop_passes_o,
    output logic                                 job_start_now_o,
    output logic [                   47:0]       job_start_sidx_o,
    output logic [                   15:0]       job_det_thr_o,
    output logic [                   15:0]       job_conf_thr_o,
    output logic [                   31:0]       job_code_step_o,
    output logic [                    3:0]       job_rq_shift_o,
    output logic                                 job_sec_en_o,
    output logic [                    6:0]       job_sec_len_o,
    output logic [                    6:0]       job_sec_start_o,
    // Abort and result from the engine
    output logic                                 abort_o,
    input  logic                                 res_valid_i,
    input  logic [                    3:0]       res_status_i,
    input  logic                                 res_sat_i,
    input  logic                                 res_nc_sat_i,
    input  logic [                   47:0]       res_start_sidx_i,
    input  logic [                   31:0]       res_noise_i,
    input  logic [                   15:0]       res_best_phase_i,
    input  logic [                    7:0]       res_best_bin_i,
    input  logic [                    3:0]       res_best_section_i,
    input  logic [                    7:0]       res_best_pass_i,
    input  logic [                   31:0]       res_best_mag_i,
    input  logic [                   31:0]       res_best_fw_i,
    input  logic [                   31:0]       res_best_ratio_i,
    input  logic [                 NT-1:0][15:0] res_top_phase_i,
    input  logic [                 NT-1:0][ 7:0] res_top_bin_i,
    input  logic [                 NT-1:0][ 3:0] res_top_section_i,
    input  logic [                 NT-1:0][ 7:0] res_top_pass_i,
    input  logic [                 NT-1:0][31:0] res_top_mag_i,
    input  logic [                    3:0]       res_peaks_i,
    input  logic [                   31:0]       res_srch_stall_i,
    input  logic [                 NS-1:0][15:0] res_bests_phase_i,
    input  logic [                 NS-1:0][ 7:0] res_bests_bin_i,
    input  logic [                 NS-1:0][ 3:0] res_bests_section_i,
    input  logic [                 NS-1:0][ 7:0] res_bests_pass_i,
    input  logic [                 NS-1:0][31:0] res_bests_mag_i,
    input  logic                                 res_ho_valid_i,
    input  logic [                   47:0]       res_ho_sidx_i,
    input  logic [                   31:0]       res_ho_cp_frac_i,
    input  logic [                   31:0]       res_ho_step_i,
    input  logic [                   31:0]       res_ho_fw_i,
    input  logic [                    5:0]       res_ho_mem_slot_i,
    input  logic [                   13:0]       res_ho_l2_init_i,
    input  logic [                   13:0]       res_ho_l2_out_i,
    input  logic [                   31:0]       res_cyc_busy_i,
    input  logic [                   31:0]       res_cyc_job_i,
    input  logic [                   31:0]       res_blocks_i,
    // Handover request and answer
    output logic                                 ho_valid_o,
    input  logic                                 ho_ready_i,
    output logic [                    7:0]       ho_job_id_o,
    output logic [                    1:0]       ho_tpl_o,
    output logic [                    1:0]       ho_band_o,
    output logic [                   47:0]       ho_start_o,
    output logic [                   31:0]       ho_cp_frac_o,
    output logic [                   31:0]       ho_car_fw_o,
    output logic [                   31:0]       ho_code_step_o,
    output logic                                 ho_code_src_o,
    output logic                                 ho_boc_en_o,
    output logic [                    5:0]       ho_mem_slot_o,
    output logic [                   13:0]       ho_code_len_o,
    output logic [                   13:0]       ho_l1_fb_o,
    output logic [                   13:0]       ho_l1_out_o,
    output logic [                   13:0]       ho_l1_init_o,
    output logic [                   13:0]       ho_l1_short_o,
    output logic [                   13:0]       ho_l2_fb_o,
    output logic [                   13:0]       ho_l2_out_o,
    output logic [                   13:0]       ho_l2_init_o,
    output logic [                   13:0]       ho_l2_short_o,
    input  logic                                 hrsp_valid_i,
    input  logic                                 hrsp_ok_i,
    input  logic [                    6:0]       hrsp_chan_i,
    input  logic [                    3:0]       hrsp_gen_i,
    input  logic [                    7:0]       hrsp_job_id_i,
    // Result records, events, power control
    output logic                                 rec_valid_o,
    output logic                                 rec_last_o,
    output logic [                  127:0]       rec_data_o,
    output logic                                 job_done_evt_o,
    output logic                                 job_err_evt_o,
    input  logic                                 quiesce_i,
    input  logic                                 quiesce_abort_i,
    output logic                                 busy_o,
    output logic                                 pending_o,
    // Register port
    input  logic                                 reg_valid,
    input  logic                                 reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0]       reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0]       reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0]       reg_wstrb,
    output logic                                 reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0]       reg_rdata,
    output logic                                 reg_err
);

  // Reset arm and clock hold (acg_tb_clk_rst, as in the loop-engine wrapper): rst_arm is low
  // from time 0 and set by the test once rst_ni is driven low, so that the asynchronous reset
  // acts on an edge from the random initial state; the clock is held low until the first
  // falling edge after that, so that no clock edge reaches an assertion before the reset has
  // acted. A later reset (reset under traffic) comes from rst_ni alone.
  logic rst_arm = 1'b0;
  logic rst_dut_n;
  logic clk_dut;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b1),
      .RST_EDGE_ON_ARM(1'b1)
  ) u_clk_rst (
      .arm_i (rst_arm),
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .clk_o (clk_dut),
      .rst_no(rst_dut_n)
  );

  acg_pkg::acg_acq_job_t  job;
  acg_pkg::acg_acq_res_t  res;
  acg_pkg::acg_ho_req_t   ho;
  acg_pkg::acg_ho_rsp_t   ho_rsp;
  acg_pkg::acg_rec_beat_t rec;
  acg_pkg::acg_reg_req_t  reg_req;
  acg_pkg::acg_reg_rsp_t  reg_rsp;

  always_comb begin
    res              = '0;
    res.valid        = res_valid_i;
    res.status       = acg_pkg::acg_acq_status_e'(res_status_i);
    res.sat          = res_sat_i;
    res.nc_sat       = res_nc_sat_i;
    res.start_sidx   = res_start_sidx_i;
    res.noise        = res_noise_i;
    res.best.phase   = res_best_phase_i;
    res.best.bin     = res_best_bin_i;
    res.best.section = res_best_section_i;
    res.best.pass    = res_best_pass_i;
    res.best.mag     = res_best_mag_i;
    res.best_fw      = res_best_fw_i;
    res.best_ratio   = res_best_ratio_i;
    for (int q = 0; q < NT; q++) begin
      res.top[q].phase   = res_top_phase_i[q];
      res.top[q].bin     = res_top_bin_i[q];
      res.top[q].section = res_top_section_i[q];
      res.top[q].pass    = res_top_pass_i[q];
      res.top[q].mag     = res_top_mag_i[q];
    end
    res.peaks      = res_peaks_i;
    res.srch_stall = res_srch_stall_i;
    for (int g = 0; g < NS; g++) begin
      res.gbest[g].phase   = res_bests_phase_i[g];
      res.gbest[g].bin     = res_bests_bin_i[g];
      res.gbest[g].section = res_bests_section_i[g];
      res.gbest[g].pass    = res_bests_pass_i[g];
      res.gbest[g].mag     = res_bests_mag_i[g];
    end
    res.ho_valid    = res_ho_valid_i;
    res.ho_sidx     = res_ho_sidx_i;
    res.ho_cp_frac  = res_ho_cp_frac_i;
    res.ho_step     = res_ho_step_i;
    res.ho_fw       = res_ho_fw_i;
    res.ho_mem_slot = res_ho_mem_slot_i;
    res.ho_l2_init  = res_ho_l2_init_i;
    res.ho_l2_out   = res_ho_l2_out_i;
    res.cyc_busy    = res_cyc_busy_i;
    res.cyc_job     = res_cyc_job_i;
    res.blocks      = res_blocks_i;
  end

  always_comb begin
    ho_rsp        = '0;
    ho_rsp.valid  = hrsp_valid_i;
    ho_rsp.ok     = hrsp_ok_i;
    ho_rsp.chan   = hrsp_chan_i;
    ho_rsp.gen    = hrsp_gen_i;
    ho_rsp.job_id = hrsp_job_id_i;
  end

  acg_tb_reg_port u_reg_port (
      .valid_i(reg_valid),
      .write_i(reg_write),
      .addr_i (reg_addr),
      .wdata_i(reg_wdata),
      .wstrb_i(reg_wstrb),
      .ready_o(reg_ready),
      .rdata_o(reg_rdata),
      .err_o  (reg_err),
      .req_o  (reg_req),
      .rsp_i  (reg_rsp)
  );

  acg_jobq #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h7_8000)
  ) u_jobq (
      .clk_i          (clk_dut),
      .rst_ni         (rst_dut_n),
      .job_valid_o    (job_valid_o),
      .job_ready_i    (job_ready_i),
      .job_o          (job),
      .abort_o        (abort_o),
      .res_valid_i    (res_valid_i),
      .res_i          (res),
      .ho_valid_o     (ho_valid_o),
      .ho_ready_i     (ho_ready_i),
      .ho_o           (ho),
      .ho_rsp_i       (ho_rsp),
      .rec_o          (rec),
      .job_done_evt_o (job_done_evt_o),
      .job_err_evt_o  (job_err_evt_o),
      .quiesce_i      (quiesce_i),
      .quiesce_abort_i(quiesce_abort_i),
      .busy_o         (busy_o),
      .pending_o      (pending_o),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp)
  );

  assign job_job_id_o      = job.job_id;
  assign job_band_o        = job.band;
  assign job_log2_spc_o    = job.log2_spc;
  assign job_group_o       = job.group;
  assign job_verify_en_o   = job.verify_en;
  assign job_map_dump_o    = job.map_dump;
  assign job_code_src_o    = job.code_src;
  assign job_boc_en_o      = job.boc_en;
  assign job_mem_slot_o    = job.mem_slot;
  assign job_code_len_o    = job.code_len;
  assign job_l1_fb_o       = job.l1_fb;
  assign job_l1_out_o      = job.l1_out;
  assign job_l1_init_o     = job.l1_init;
  assign job_l1_short_o    = job.l1_short;
  assign job_l2_fb_o       = job.l2_fb;
  assign job_l2_out_o      = job.l2_out;
  assign job_l2_init_o     = job.l2_init;
  assign job_l2_short_o    = job.l2_short;
  assign job_phase_start_o = job.phase_start;
  assign job_phase_count_o = job.phase_count;
  assign job_dop_centre_o  = job.dop_centre;
  assign job_dop_step_o    = job.dop_step;
  assign job_coh_o         = job.coh;
  assign job_noncoh_o      = job.noncoh;
  assign job_dop_passes_o  = job.dop_passes;
  assign job_start_now_o   = job.start_now;
  assign job_start_sidx_o  = job.start_sidx;
  assign job_det_thr_o     = job.det_thr;
  assign job_conf_thr_o    = job.conf_thr;
  assign job_code_step_o   = job.code_step;
  assign job_rq_shift_o    = job.rq_shift;
  assign job_sec_en_o      = job.sec_en;
  assign job_sec_len_o     = job.sec_len;
  assign job_sec_start_o   = job.sec_start;
  assign ho_job_id_o       = ho.job_id;
  assign ho_tpl_o          = ho.tpl;
  assign ho_band_o         = ho.band;
  assign ho_start_o        = ho.start;
  assign ho_cp_frac_o      = ho.cp_frac;
  assign ho_car_fw_o       = ho.car_fw;
  assign ho_code_step_o    = ho.code_step;
  assign ho_code_src_o     = ho.code_src;
  assign ho_boc_en_o       = ho.boc_en;
  assign ho_mem_slot_o     = ho.mem_slot;
  assign ho_code_len_o     = ho.code_len;
  assign ho_l1_fb_o        = ho.l1_fb;
  assign ho_l1_out_o       = ho.l1_out;
  assign ho_l1_init_o      = ho.l1_init;
  assign ho_l1_short_o     = ho.l1_short;
  assign ho_l2_fb_o        = ho.l2_fb;
  assign ho_l2_out_o       = ho.l2_out;
  assign ho_l2_init_o      = ho.l2_init;
  assign ho_l2_short_o     = ho.l2_short;
  assign rec_valid_o       = rec.valid;
  assign rec_last_o        = rec.last;
  assign rec_data_o        = rec.data;

endmodule
