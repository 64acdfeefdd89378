// acg_trk_tb: Verilator testbench wrapper of the tracking-loop engine.
// Function: acg_trk (CFG = `ACG_CFG, BASE_ADDR 0x90000) with every struct port opened into
//   flat fields, so that the test drives and reads them by name and not by struct layout.
//   The epoch-close message of lane l is close_<field>_i[l]; RESUME is close_resume_i[l].
// Latency: none (wiring only).
// Handshakes: those of acg_trk; clock and reset come from the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_trk_tb #(
    parameter  acg_pkg::acg_cfg_t CFG   = `ACG_CFG,
    localparam int unsigned       NL    = CFG.num_lanes,
    localparam int unsigned       NCH   = CFG.num_chan,
    localparam int unsigned       NF    = acg_pkg::MAX_FINGERS,
    localparam int unsigned       CIX_W = $bits(acg_pkg::acg_ctx_beat_t) - 130
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Epoch-close messages, one set of fields per lane
    input  logic [                 NL-1:0]              close_valid_i,
    output logic [                 NL-1:0]              close_ready_o,
    input  logic [                 NL-1:0][2*NF*32-1:0] close_acc_i,
    input  logic [                 NL-1:0][     NF-1:0] close_sat_i,
    input  logic [                 NL-1:0][       47:0] close_tag_sidx_i,
    input  logic [                 NL-1:0][       31:0] close_tag_cp_frac_i,
    input  logic [                 NL-1:0][       13:0] close_tag_cp_idx_i,
    input  logic [                 NL-1:0][        6:0] close_tag_sec_idx_i,
    input  logic [                 NL-1:0][       31:0] close_tag_car_phase_i,
    input  logic [                 NL-1:0][       31:0] close_car_fw_i,
    input  logic [                 NL-1:0][       31:0] close_code_step_i,
    input  logic [                 NL-1:0][       31:0] close_epoch_cnt_i,
    input  logic [                 NL-1:0][        6:0] close_chan_i,
    input  logic [                 NL-1:0][        3:0] close_gen_i,
    input  logic [                 NL-1:0][        1:0] close_band_i,
    input  logic [                 NL-1:0]              close_first_i,
    input  logic [                 NL-1:0]              close_resume_i,
    input  logic [                 NL-1:0]              close_overrun_i,
    input  logic [                 NL-1:0]              close_cfg_err_i,
    // Configuration read (channel unit)
    output logic                                        cfg_rd_valid_o,
    input  logic                                        cfg_rd_ready_i,
    output logic [                    6:0]              cfg_rd_chan_o,
    input  logic                                        cfg_beat_valid_i,
    input  logic                                        cfg_beat_last_i,
    input  logic [              CIX_W-1:0]              cfg_beat_idx_i,
    input  logic [                  127:0]              cfg_beat_data_i,
    // NCO write-back
    output logic                                        wb_valid_o,
    output logic [                    6:0]              wb_chan_o,
    output logic [                    3:0]              wb_gen_o,
    output logic [                   31:0]              wb_car_fw_o,
    output logic [                   31:0]              wb_code_step_o,
    output logic                                        wb_phase_flip_o,
    output logic                                        wb_sec_reset_o,
    output logic                                        wb_no_update_o,
    // Lock request
    output logic                                        lreq_valid_o,
    output logic [                    6:0]              lreq_chan_o,
    output logic [                    3:0]              lreq_gen_o,
    output logic                                        lreq_first_o,
    output logic                                        lreq_overrun_o,
    output logic                                        lreq_bs_en_o,
    output logic                                        lreq_sc_en_o,
    output logic                                        lreq_fl_en_o,
    output logic                                        lreq_cn0_en_o,
    output logic                                        lreq_sym_en_o,
    output logic [                   31:0]              lreq_i_p_o,
    output logic [                   31:0]              lreq_q_p_o,
    output logic [                   31:0]              lreq_code_corr_o,
    output logic [                    6:0]              lreq_sec_len_o,
    output logic [                  127:0]              lreq_sec_code_o,
    output logic [                    6:0]              lreq_sec_idx_o,
    output logic [                  153:0]              lreq_prof_o,
    // Lock response
    input  logic                                        lrsp_valid_i,
    input  logic [                    6:0]              lrsp_chan_i,
    input  logic [                    3:0]              lrsp_gen_i,
    input  logic                                        lrsp_opt_lock_i,
    input  logic                                        lrsp_pess_lock_i,
    input  logic                                        lrsp_false_lock_i,
    input  logic [                   31:0]              lrsp_fl_corr_i,
    input  logic                                        lrsp_bit_sync_i,
    input  logic [                    4:0]              lrsp_bit_pos_i,
    input  logic                                        lrsp_sec_sync_i,
    input  logic                                        lrsp_sec_new_i,
    input  logic                                        lrsp_sec_neg_i,
    input  logic                                        lrsp_cn0_valid_i,
    input  logic [                   15:0]              lrsp_cn0_i,
    input  logic                                        lrsp_sym_valid_i,
    input  logic                                        lrsp_sym_bit_i,
    input  logic [                   15:0]              lrsp_sym_soft_i,
    input  logic [                NCH-1:0]              pess_lock_i,
    // Epoch records
    output logic                                        rec_valid_o,
    output logic                                        rec_last_o,
    output logic [                  127:0]              rec_data_o,
    // Register port
    input  logic                                        reg_valid,
    input  logic                                        reg_write,
    input  logic [acg_pkg::REG_ADDR_W-1:0]              reg_addr,
    input  logic [acg_pkg::REG_DATA_W-1:0]              reg_wdata,
    input  logic [acg_pkg::REG_STRB_W-1:0]              reg_wstrb,
    output logic                                        reg_ready,
    output logic [acg_pkg::REG_DATA_W-1:0]              reg_rdata,
    output logic                                        reg_err
);

  // Reset arm and clock hold (acg_tb_clk_rst). rst_arm is low from time 0 and set by the test
  // once rst_ni is driven low: the engine's reset is high until then and falls when rst_arm
  // rises, so the asynchronous reset acts on an edge from the random initial state. The
  // engine's clock is held low until the first falling edge of clk_i after that, so that no
  // clock edge (not even the first evaluation of a randomly initialized clk_i) reaches an
  // assertion without reset, such as the state RAM's address check, before the reset has
  // acted.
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

  acg_pkg::acg_epoch_close_t [NL-1:0] close;
  acg_pkg::acg_cfg_rd_req_t           cfg_rd;
  acg_pkg::acg_ctx_beat_t             cfg_beat;
  acg_pkg::acg_nco_wb_t               nco_wb;
  acg_pkg::acg_lock_req_t             lock_req;
  acg_pkg::acg_lock_rsp_t             lock_rsp;
  acg_pkg::acg_rec_beat_t             rec;
  logic                               trk_busy;  // power-control level, not checked here
  acg_pkg::acg_reg_req_t              reg_req;
  acg_pkg::acg_reg_rsp_t              reg_rsp;

  for (genvar l = 0; l < NL; l++) begin : g_close
    always_comb begin
      close[l]               = '0;
      close[l].acc           = close_acc_i[l];
      close[l].sat           = close_sat_i[l];
      close[l].tag_sidx      = close_tag_sidx_i[l];
      close[l].tag_cp_frac   = close_tag_cp_frac_i[l];
      close[l].tag_cp_idx    = close_tag_cp_idx_i[l];
      close[l].tag_sec_idx   = close_tag_sec_idx_i[l];
      close[l].tag_car_phase = close_tag_car_phase_i[l];
      close[l].car_fw        = close_car_fw_i[l];
      close[l].code_step     = close_code_step_i[l];
      close[l].epoch_cnt     = close_epoch_cnt_i[l];
      close[l].chan          = close_chan_i[l];
      close[l].gen           = close_gen_i[l];
      close[l].band          = close_band_i[l];
      close[l].first         = close_first_i[l];
      close[l].resume        = close_resume_i[l];
      close[l].overrun       = close_overrun_i[l];
      close[l].cfg_err       = close_cfg_err_i[l];
    end
  end

  always_comb begin
    cfg_beat       = '0;
    cfg_beat.valid = cfg_beat_valid_i;
    cfg_beat.last  = cfg_beat_last_i;
    cfg_beat.idx   = cfg_beat_idx_i;
    cfg_beat.data  = cfg_beat_data_i;
  end

  always_comb begin
    lock_rsp            = '0;
    lock_rsp.valid      = lrsp_valid_i;
    lock_rsp.chan       = lrsp_chan_i;
    lock_rsp.gen        = lrsp_gen_i;
    lock_rsp.opt_lock   = lrsp_opt_lock_i;
    lock_rsp.pess_lock  = lrsp_pess_lock_i;
    lock_rsp.false_lock = lrsp_false_lock_i;
    lock_rsp.fl_corr    = lrsp_fl_corr_i;
    lock_rsp.bit_sync   = lrsp_bit_sync_i;
    lock_rsp.bit_pos    = lrsp_bit_pos_i;
    lock_rsp.sec_sync   = lrsp_sec_sync_i;
    lock_rsp.sec_new    = lrsp_sec_new_i;
    lock_rsp.sec_neg    = lrsp_sec_neg_i;
    lock_rsp.cn0_valid  = lrsp_cn0_valid_i;
    lock_rsp.cn0        = lrsp_cn0_i;
    lock_rsp.sym_valid  = lrsp_sym_valid_i;
    lock_rsp.sym_bit    = lrsp_sym_bit_i;
    lock_rsp.sym_soft   = lrsp_sym_soft_i;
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

  acg_trk #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h9_0000)
  ) u_trk (
      .clk_i         (clk_dut),
      .rst_ni        (rst_dut_n),
      .close_valid_i (close_valid_i),
      .close_ready_o (close_ready_o),
      .close_i       (close),
      .cfg_rd_valid_o(cfg_rd_valid_o),
      .cfg_rd_ready_i(cfg_rd_ready_i),
      .cfg_rd_o      (cfg_rd),
      .cfg_rd_beat_i (cfg_beat),
      .nco_wb_o      (nco_wb),
      .lock_req_o    (lock_req),
      .lock_rsp_i    (lock_rsp),
      .pess_lock_i   (pess_lock_i),
      .rec_o         (rec),
      .busy_o        (trk_busy),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp)
  );

  assign cfg_rd_chan_o    = cfg_rd.chan;
  assign wb_valid_o       = nco_wb.valid;
  assign wb_chan_o        = nco_wb.chan;
  assign wb_gen_o         = nco_wb.gen;
  assign wb_car_fw_o      = nco_wb.car_fw;
  assign wb_code_step_o   = nco_wb.code_step;
  assign wb_phase_flip_o  = nco_wb.phase_flip;
  assign wb_sec_reset_o   = nco_wb.sec_reset;
  assign wb_no_update_o   = nco_wb.no_update;
  assign lreq_valid_o     = lock_req.valid;
  assign lreq_chan_o      = lock_req.chan;
  assign lreq_gen_o       = lock_req.gen;
  assign lreq_first_o     = lock_req.first;
  assign lreq_overrun_o   = lock_req.overrun;
  assign lreq_bs_en_o     = lock_req.bs_en;
  assign lreq_sc_en_o     = lock_req.sc_en;
  assign lreq_fl_en_o     = lock_req.fl_en;
  assign lreq_cn0_en_o    = lock_req.cn0_en;
  assign lreq_sym_en_o    = lock_req.sym_en;
  assign lreq_i_p_o       = lock_req.i_p;
  assign lreq_q_p_o       = lock_req.q_p;
  assign lreq_code_corr_o = lock_req.code_corr;
  assign lreq_sec_len_o   = lock_req.sec_len;
  assign lreq_sec_code_o  = lock_req.sec_code;
  assign lreq_sec_idx_o   = lock_req.sec_idx;
  assign lreq_prof_o      = lock_req.prof;
  assign rec_valid_o      = rec.valid;
  assign rec_last_o       = rec.last;
  assign rec_data_o       = rec.data;

endmodule
