// acg_acq_tb: Verilator testbench wrapper of the acquisition engine.
// Function: acg_sbuf (write ports driven by the test, BASE_ADDR 0x20000), acg_code_ram (in
//   acg_tb_code_ram: host window at 0x80000 on its own register port, the engine on read
//   client num_lanes) and acg_acq (BASE_ADDR 0x70000) on sample-buffer read port num_lanes.
//   The job and result structs are opened into flat fields (job_<field>_i, res_<field>_o;
//   the list fields are [8][w] arrays, entry q in bits [w q +: w], the group-best fields
//   res_bests_<field>_o [S][w] arrays, group g in bits [w g +: w]). The lanes' and the
//   snapshot reader's buffer ports and the lanes' code RAM clients are idle. The engine's
//   read command handshake is copied to outputs for the test's monitor.
// Latency: none (wiring only).
// Handshakes: those of the three units; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_acq_tb #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned NUM_RD = CFG.num_lanes + 2,
    localparam int unsigned ACQ_RD = CFG.num_lanes,
    localparam int unsigned NCR = CFG.num_lanes + 1,
    localparam int unsigned SMP_W = acg_pkg::SMP_PER_WORD * acg_pkg::SMP_IQ_W,
    localparam int unsigned TOP = acg_pkg::ACQ_TOP,
    localparam int unsigned NS = CFG.acq_sections,
    localparam int unsigned CR_W = $clog2(
        CFG.code_slots * CFG.code_chips / acg_codegen_pkg::MEM_WORD_W
    )
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Sample-buffer write ports, one per band
    input  logic [                 NP-1:0] wr_valid_i,
    input  logic [           NP*SMP_W-1:0] wr_smp_i,
    input  logic [                 NP-1:0] wr_disc_i,
    // Writer status, one per band
    output logic [ NP*acg_pkg::SIDX_W-1:0] wstat_sidx_o,
    output logic [                 NP-1:0] wstat_active_o,
    // Engine read-command handshake (monitor)
    output logic                           sbcmd_valid_o,
    output logic                           sbcmd_ready_o,
    output logic [                   47:0] sbcmd_start_o,
    output logic [                   15:0] sbcmd_words_o,
    output logic                           sbcmd_cont_o,
    output logic                           sbdata_valid_o,
    output logic                           sbdata_ready_o,
    output logic                           sbdata_overrun_o,
    output logic                           sbuf_overrun_evt_o,
    // Job (job queue side)
    input  logic                           job_valid_i,
    output logic                           job_ready_o,
    input  logic [                    7:0] job_job_id_i,
    input  logic [                    1:0] job_band_i,
    input  logic [                    1:0] job_log2_spc_i,
    input  logic [                    2:0] job_group_i,
    input  logic                           job_verify_en_i,
    input  logic                           job_map_dump_i,
    input  logic                           job_code_src_i,
    input  logic                           job_boc_en_i,
    input  logic [                    5:0] job_mem_slot_i,
    input  logic [                   13:0] job_code_len_i,
    input  logic [                   13:0] job_l1_fb_i,
    input  logic [                   13:0] job_l1_out_i,
    input  logic [                   13:0] job_l1_init_i,
    input  logic [                   13:0] job_l1_short_i,
    input  logic [                   13:0] job_l2_fb_i,
    input  logic [                   13:0] job_l2_out_i,
    input  logic [                   13:0] job_l2_init_i,
    input  logic [                   13:0] job_l2_short_i,
    input  logic [                   15:0] job_phase_start_i,
    input  logic [                   15:0] job_phase_count_i,
    input  logic [                   31:0] job_dop_centre_i,
    input  logic [                   31:0] job_dop_step_i,
    input  logic [                    7:0] job_coh_i,
    input  logic [                   15:0] job_noncoh_i,
    input  logic [                    7:0] job_dop_passes_i,
    input  logic                           job_start_now_i,
    input  logic [                   47:0] job_start_sidx_i,
    input  logic [                   15:0] job_det_thr_i,
    input  logic [                   15:0] job_conf_thr_i,
    input  logic [                   31:0] job_code_step_i,
    input  logic [                    3:0] job_rq_shift_i,
    input  logic                           job_sec_en_i,
    input  logic [                    6:0] job_sec_len_i,
    input  logic [                    6:0] job_sec_start_i,
    input  logic                           abort_i,
    // Result
    output logic                           res_valid_o,
    output logic [                    3:0] res_status_o,
    output logic                           res_sat_o,
    output logic                           res_nc_sat_o,
    output logic [                   47:0] res_start_sidx_o,
    output logic [                   31:0] res_noise_o,
    output logic [                   15:0] res_best_phase_o,
    output logic [                    7:0] res_best_bin_o,
    output logic [                    3:0] res_best_section_o,
    output logic [                    7:0] res_best_pass_o,
    output logic [                   31:0] res_best_mag_o,
    output logic [                   31:0] res_best_fw_o,
    output logic [                   31:0] res_best_ratio_o,
    output logic [             TOP*16-1:0] res_top_phase_o,
    output logic [              TOP*8-1:0] res_top_bin_o,
    output logic [              TOP*4-1:0] res_top_section_o,
    output logic [              TOP*8-1:0] res_top_pass_o,
    output logic [             TOP*32-1:0] res_top_mag_o,
    output logic [                    3:0] res_peaks_o,
    output logic [                   31:0] res_srch_stall_o,
    output logic [              NS*16-1:0] res_bests_phase_o,
    output logic [               NS*8-1:0] res_bests_bin_o,
    output logic [               NS*4-1:0] res_bests_section_o,
    output logic [               NS*8-1:0] res_bests_pass_o,
    output logic [              NS*32-1:0] res_bests_mag_o,
    output logic                           res_ho_valid_o,
    output logic [                   47:0] res_ho_sidx_o,
    output logic [                   31:0] res_ho_cp_frac_o,
    output logic [                   31:0] res_ho_step_o,
    output logic [                   31:0] res_ho_fw_o,
    output logic [                    5:0] res_ho_mem_slot_o,
    output logic [                   13:0] res_ho_l2_init_o,
    output logic [                   13:0] res_ho_l2_out_o,
    output logic [                   31:0] res_cyc_busy_o,
    output logic [                   31:0] res_cyc_job_o,
    output logic [                   31:0] res_blocks_o,
    // Correlation-map dump (ring 2)
    output logic                           map_valid_o,
    output logic                           map_last_o,
    output logic [                  127:0] map_data_o,
    // Ring-2 record staging of the DMA (acg_dma_stage) on map_o, drained by the test
    output logic                           st_valid_o,
    input  logic                           st_ready_i,
    output logic                           st_last_o,
    output logic [                  127:0] st_data_o,
    output logic [                   15:0] st_drops_o,
    output logic                           busy_o,
    // Engine register port (0x70000 .. 0x77FFF)
    input  logic                           reg_valid,
    input  logic                           reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                           reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                           reg_err,
    // Code RAM host window (0x80000 .. 0x8FFFF)
    input  logic                           cram_valid,
    input  logic                           cram_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0] cram_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0] cram_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0] cram_wstrb,
    output logic                           cram_ready,
    output logic [acg_pkg::REG_DATA_W-1:0] cram_rdata,
    output logic                           cram_err
);

  // Reset arm and clock hold (acg_tb_clk_rst, as in the loop-engine wrapper): rst_arm is low
  // from time 0 and set by the test once rst_ni is driven low, so the asynchronous reset acts
  // on an edge from the random initial state; the units' clock is held low until the first
  // falling edge of clk_i after that, so that no clock edge reaches an assertion before the
  // reset has acted.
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

  acg_pkg::acg_sword_t      [                         NP-1:0] wr_word;
  acg_pkg::acg_sbuf_wstat_t [                         NP-1:0] wstat;
  logic                     [                         NP-1:0] wr_ready;
  logic                     [                     NUM_RD-1:0] cmd_valid;
  logic                     [                     NUM_RD-1:0] cmd_ready;
  acg_pkg::acg_sbuf_cmd_t   [                     NUM_RD-1:0] cmd;
  logic                     [                     NUM_RD-1:0] cmd_cancel;
  logic                     [                     NUM_RD-1:0] data_valid;
  logic                     [                     NUM_RD-1:0] data_ready;
  acg_pkg::acg_sbuf_data_t  [                     NUM_RD-1:0] data;
  acg_pkg::acg_reg_req_t                                      sb_reg_req;
  // The buffer's register port is idle: its response is not looked at.
  /* verilator lint_off UNUSEDSIGNAL */
  acg_pkg::acg_reg_rsp_t                                      sb_reg_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       sb_overrun_evt;
  logic                                                       cr_gnt;
  logic                                                       cr_rvalid;
  logic                     [acg_codegen_pkg::MEM_WORD_W-1:0] cr_rdata;
  acg_pkg::acg_reg_req_t                                      acq_reg_req;
  acg_pkg::acg_reg_rsp_t                                      acq_reg_rsp;
  acg_pkg::acg_acq_job_t                                      job;
  acg_pkg::acg_acq_res_t                                      res;
  acg_pkg::acg_rec_beat_t                                     map;
  logic                                                       acq_mem_req;
  logic                     [                       CR_W-1:0] acq_mem_addr;

  // ---------------------------------------------------------------- sample buffer
  for (genvar b = 0; b < NP; b++) begin : g_band
    assign wr_word[b].smp                                   = wr_smp_i[SMP_W*b+:SMP_W];
    assign wr_word[b].ttag                                  = '0;
    assign wr_word[b].disc                                  = wr_disc_i[b];
    assign wstat_sidx_o[acg_pkg::SIDX_W*b+:acg_pkg::SIDX_W] = wstat[b].wr_sidx;
    assign wstat_active_o[b]                                = wstat[b].active;
  end

  // Read ports other than the engine's stay idle.
  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    if (r != ACQ_RD) begin : g_idle
      assign cmd_valid[r]  = 1'b0;
      assign cmd[r]        = '0;
      assign cmd_cancel[r] = 1'b0;
      assign data_ready[r] = 1'b0;
    end
  end

  assign sb_reg_req = '0;

  acg_sbuf #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h2_0000)
  ) u_sbuf (
      .clk_i        (clk_dut),
      .rst_ni       (rst_dut_n),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready),
      .wr_word_i    (wr_word),
      .wstat_o      (wstat),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .cmd_cancel_i (cmd_cancel),
      .data_valid_o (data_valid),
      .data_ready_i (data_ready),
      .data_o       (data),
      .reg_req_i    (sb_reg_req),
      .reg_rsp_o    (sb_reg_rsp),
      .seg_o        (),
      .overrun_evt_o(sb_overrun_evt)
  );

  assign sbuf_overrun_evt_o = sb_overrun_evt;

  assign sbcmd_valid_o      = cmd_valid[ACQ_RD];
  assign sbcmd_ready_o      = cmd_ready[ACQ_RD];
  assign sbcmd_start_o      = cmd[ACQ_RD].start;
  assign sbcmd_words_o      = cmd[ACQ_RD].words;
  assign sbcmd_cont_o       = cmd[ACQ_RD].cont;
  assign sbdata_valid_o     = data_valid[ACQ_RD];
  assign sbdata_ready_o     = data_ready[ACQ_RD];
  assign sbdata_overrun_o   = data[ACQ_RD].overrun;

  // ---------------------------------------------------------------- code RAM
  // The engine is read client ACQ_RD; the lanes' clients stay idle.
  acg_tb_code_ram #(
      .CFG      (CFG),
      .NUM_RD   (NCR),
      .CLIENT   (ACQ_RD),
      .BASE_ADDR(acg_codegen_pkg::CODE_RAM_BASE)
  ) u_cram (
      .clk_i       (clk_dut),
      .rst_ni      (rst_dut_n),
      .reg_valid_i (cram_valid),
      .reg_write_i (cram_write),
      .reg_addr_i  (cram_addr),
      .reg_wdata_i (cram_wdata),
      .reg_wstrb_i (cram_wstrb),
      .reg_ready_o (cram_ready),
      .reg_rdata_o (cram_rdata),
      .reg_err_o   (cram_err),
      .mem_req_i   (acq_mem_req),
      .mem_addr_i  (acq_mem_addr),
      .mem_gnt_o   (cr_gnt),
      .mem_rvalid_o(cr_rvalid),
      .mem_rdata_o (cr_rdata)
  );

  // ---------------------------------------------------------------- engine
  always_comb begin
    job             = '0;
    job.job_id      = job_job_id_i;
    job.band        = job_band_i;
    job.log2_spc    = job_log2_spc_i;
    job.group       = job_group_i;
    job.verify_en   = job_verify_en_i;
    job.map_dump    = job_map_dump_i;
    job.code_src    = job_code_src_i;
    job.boc_en      = job_boc_en_i;
    job.mem_slot    = job_mem_slot_i;
    job.code_len    = job_code_len_i;
    job.l1_fb       = job_l1_fb_i;
    job.l1_out      = job_l1_out_i;
    job.l1_init     = job_l1_init_i;
    job.l1_short    = job_l1_short_i;
    job.l2_fb       = job_l2_fb_i;
    job.l2_out      = job_l2_out_i;
    job.l2_init     = job_l2_init_i;
    job.l2_short    = job_l2_short_i;
    job.phase_start = job_phase_start_i;
    job.phase_count = job_phase_count_i;
    job.dop_centre  = job_dop_centre_i;
    job.dop_step    = job_dop_step_i;
    job.coh         = job_coh_i;
    job.noncoh      = job_noncoh_i;
    job.dop_passes  = job_dop_passes_i;
    job.start_now   = job_start_now_i;
    job.start_sidx  = job_start_sidx_i;
    job.det_thr     = job_det_thr_i;
    job.conf_thr    = job_conf_thr_i;
    job.code_step   = job_code_step_i;
    job.rq_shift    = job_rq_shift_i;
    job.sec_en      = job_sec_en_i;
    job.sec_len     = job_sec_len_i;
    job.sec_start   = job_sec_start_i;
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
      .req_o  (acq_reg_req),
      .rsp_i  (acq_reg_rsp)
  );

  acg_acq #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .cmd_t    (acg_pkg::acg_sbuf_cmd_t),
      .data_t   (acg_pkg::acg_sbuf_data_t),
      .job_t    (acg_pkg::acg_acq_job_t),
      .res_t    (acg_pkg::acg_acq_res_t),
      .BASE_ADDR(20'h7_0000)
  ) u_acq (
      .clk_i          (clk_dut),
      .rst_ni         (rst_dut_n),
      .sb_cmd_valid_o (cmd_valid[ACQ_RD]),
      .sb_cmd_ready_i (cmd_ready[ACQ_RD]),
      .sb_cmd_o       (cmd[ACQ_RD]),
      .sb_cmd_cancel_o(cmd_cancel[ACQ_RD]),
      .sb_data_valid_i(data_valid[ACQ_RD]),
      .sb_data_ready_o(data_ready[ACQ_RD]),
      .sb_data_i      (data[ACQ_RD]),
      .wstat_i        (wstat),
      .mem_req_o      (acq_mem_req),
      .mem_addr_o     (acq_mem_addr),
      .mem_gnt_i      (cr_gnt),
      .mem_rvalid_i   (cr_rvalid),
      .mem_rdata_i    (cr_rdata),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job),
      .abort_i        (abort_i),
      .res_valid_o    (res_valid_o),
      .res_o          (res),
      .map_o          (map),
      .busy_o         (busy_o),
      .reg_req_i      (acq_reg_req),
      .reg_rsp_o      (acq_reg_rsp)
  );

  assign res_status_o       = res.status;
  assign res_sat_o          = res.sat;
  assign res_nc_sat_o       = res.nc_sat;
  assign res_start_sidx_o   = res.start_sidx;
  assign res_noise_o        = res.noise;
  assign res_best_phase_o   = res.best.phase;
  assign res_best_bin_o     = res.best.bin;
  assign res_best_section_o = res.best.section;
  assign res_best_pass_o    = res.best.pass;
  assign res_best_mag_o     = res.best.mag;
  assign res_best_fw_o      = res.best_fw;
  assign res_best_ratio_o   = res.best_ratio;
  for (genvar q = 0; q < TOP; q++) begin : g_top
    assign res_top_phase_o[16*q+:16] = res.top[q].phase;
    assign res_top_bin_o[8*q+:8]     = res.top[q].bin;
    assign res_top_section_o[4*q+:4] = res.top[q].section;
    assign res_top_pass_o[8*q+:8]    = res.top[q].pass;
    assign res_top_mag_o[32*q+:32]   = res.top[q].mag;
  end
  assign res_peaks_o      = res.peaks;
  assign res_srch_stall_o = res.srch_stall;
  for (genvar g = 0; g < NS; g++) begin : g_bests
    assign res_bests_phase_o[16*g+:16] = res.gbest[g].phase;
    assign res_bests_bin_o[8*g+:8]     = res.gbest[g].bin;
    assign res_bests_section_o[4*g+:4] = res.gbest[g].section;
    assign res_bests_pass_o[8*g+:8]    = res.gbest[g].pass;
    assign res_bests_mag_o[32*g+:32]   = res.gbest[g].mag;
  end
  assign res_ho_valid_o    = res.ho_valid;
  assign res_ho_sidx_o     = res.ho_sidx;
  assign res_ho_cp_frac_o  = res.ho_cp_frac;
  assign res_ho_step_o     = res.ho_step;
  assign res_ho_fw_o       = res.ho_fw;
  assign res_ho_mem_slot_o = res.ho_mem_slot;
  assign res_ho_l2_init_o  = res.ho_l2_init;
  assign res_ho_l2_out_o   = res.ho_l2_out;
  assign res_cyc_busy_o    = res.cyc_busy;
  assign res_cyc_job_o     = res.cyc_job;
  assign res_blocks_o      = res.blocks;
  // Ring-2 staging as in the DMA: a record that finds it full is dropped whole and counted.
  acg_dma_pkg::dma_beat_t                               st_beat;
  logic                   [acg_dma_pkg::DMA_DROP_W-1:0] st_drop_gray;
  logic                                                 st_drop_evt;
  logic                                                 st_busy;

  acg_dma_stage #(
      .CFG(CFG)
  ) u_stage2 (
      .clk_i      (clk_dut),
      .rst_ni     (rst_dut_n),
      .rec_i      (map),
      .out_valid_o(st_valid_o),
      .out_ready_i(st_ready_i),
      .out_beat_o (st_beat),
      .drop_evt_o (st_drop_evt),
      .drop_gray_o(st_drop_gray),
      .busy_o     (st_busy)
  );

  assign st_last_o  = st_beat.last;
  assign st_data_o  = st_beat.data;
  assign st_drops_o = acg_dma_pkg::gray2bin(st_drop_gray);

  // Drop events and the staging's busy level are not observed by the tests.
  logic unused_stage;
  assign unused_stage = st_drop_evt ^ st_busy;

  assign map_valid_o  = map.valid;
  assign map_last_o   = map.last;
  assign map_data_o   = map.data;

  // The result's valid bit and the valid output are one signal; the buffer never
  // back-pressures a writer.
  a_res_valid :
  assert property (@(posedge clk_dut) disable iff (!rst_dut_n) res.valid == res_valid_o);
  a_wr_ready :
  assert property (@(posedge clk_dut) disable iff (!rst_dut_n) wr_ready == '1);

endmodule
