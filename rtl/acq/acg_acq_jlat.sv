// acg_acq_jlat: job latch of the acquisition control (acg_acq_ctl).
// Function: in the cycle that accepts a job, latches the descriptor, its start sample
//   (START_SIDX, or for START all ones the writer's wr_sidx of the job's band in that cycle)
//   and the settings registers the job reads (ACQ_GRP_L2, ACQ_SEC_CODE, ACQ_SEC_CFG,
//   ACQ_CAR_AID, ACQ_PEAK_CFG, ACQ_PEAK_FLOOR), so software may write them for the next job
//   while this one runs. Completes the search command with the job's peak list settings and
//   gives the writer index of the job's band.
// Latency: the latched values from the cycle after accept_i, until the next accept_i;
//   srch_o and wr_cur_o combinational.
// Handshakes: none (accept_i: job_valid and job_ready of the control).
module acg_acq_jlat #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t = acg_pkg::acg_acq_job_t,
    localparam int unsigned       S     = CFG.acq_sections,
    localparam int unsigned       NP    = CFG.num_ports,
    localparam int unsigned       SW    = acg_pkg::SIDX_W
) (
    // Clock
    input  logic                                       clk_i,
    // Job accepted and its descriptor
    input  logic                                       accept_i,
    input  job_t                                       job_i,
    // Writer status
    input  acg_pkg::acg_sbuf_wstat_t   [NP-1:0]        wstat_i,
    // Settings registers
    input  logic                       [  23:0]        car_aid_i,
    input  logic                       [ S-1:0][ 13:0] grp_l2_init_i,
    input  logic                       [ S-1:0][ 13:0] grp_l2_out_i,
    input  logic                       [ S-1:0][127:0] sec_code_i,
    input  logic                       [ S-1:0][  6:0] sec_len_i,
    input  logic                       [ S-1:0][  6:0] sec_start_i,
    input  logic                       [   2:0]        peak_zc_i,
    input  logic                       [   1:0]        peak_zb_i,
    input  logic                       [  31:0]        peak_floor_i,
    // Latched job and settings
    output job_t                                       job_o,
    output logic                       [SW-1:0]        start_sidx_o,
    output logic                       [  23:0]        car_aid_o,
    output logic                       [ S-1:0][ 13:0] grp_l2_init_o,
    output logic                       [ S-1:0][ 13:0] grp_l2_out_o,
    output logic                       [ S-1:0][127:0] sec_code_o,
    output logic                       [ S-1:0][  6:0] sec_len_o,
    output logic                       [ S-1:0][  6:0] sec_start_o,
    // Search command: from acg_acq_pseq, with the job's peak list settings
    input  acg_acq_pkg::acg_acq_srch_t                 srch_i,
    output acg_acq_pkg::acg_acq_srch_t                 srch_o,
    // Writer index of the latched job's band
    output logic                       [SW-1:0]        wr_cur_o
);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_jlat: invalid configuration");
  end

  // ------------------------------------------------------------------------------------------
  // Job and settings latch
  // ------------------------------------------------------------------------------------------
  job_t                 job_q;
  logic [SW-1:0]        wr_job_band;  // writer index of the offered job's band
  logic [SW-1:0]        start_sidx_q;
  logic [  23:0]        car_aid_q;
  logic [ S-1:0][ 13:0] grp_l2_init_q;
  logic [ S-1:0][ 13:0] grp_l2_out_q;
  logic [ S-1:0][127:0] sec_code_q;
  logic [ S-1:0][  6:0] sec_len_q;
  logic [ S-1:0][  6:0] sec_start_q;
  logic [   2:0]        peak_zc_q;
  logic [   1:0]        peak_zb_q;
  logic [  31:0]        peak_floor_q;

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      peak_zc_q     <= peak_zc_i;
      peak_zb_q     <= peak_zb_i;
      peak_floor_q  <= peak_floor_i;
      job_q         <= job_i;
      start_sidx_q  <= job_i.start_now ? wr_job_band : job_i.start_sidx;
      car_aid_q     <= car_aid_i;
      grp_l2_init_q <= grp_l2_init_i;
      grp_l2_out_q  <= grp_l2_out_i;
      sec_code_q    <= sec_code_i;
      sec_len_q     <= sec_len_i;
      sec_start_q   <= sec_start_i;
    end
  end

  assign job_o         = job_q;
  assign start_sidx_o  = start_sidx_q;
  assign car_aid_o     = car_aid_q;
  assign grp_l2_init_o = grp_l2_init_q;
  assign grp_l2_out_o  = grp_l2_out_q;
  assign sec_code_o    = sec_code_q;
  assign sec_len_o     = sec_len_q;
  assign sec_start_o   = sec_start_q;

  // ------------------------------------------------------------------------------------------
  // Writer index of the offered job's band and of the latched job's band
  // ------------------------------------------------------------------------------------------
  logic [SW-1:0] wr_cur_band;
  logic [NP-1:0] unused_active;

  always_comb begin
    wr_job_band = '0;
    wr_cur_band = '0;
    for (int unsigned b = 0; b < NP; b++) begin
      if (32'(job_i.band) == b) begin
        wr_job_band = wstat_i[b].wr_sidx;
      end
      if (32'(job_q.band) == b) begin
        wr_cur_band = wstat_i[b].wr_sidx;
      end
    end
  end

  for (genvar b = 0; b < NP; b++) begin : g_unused
    assign unused_active[b] = wstat_i[b].active;
  end

  assign wr_cur_o = wr_cur_band;

  // The search command with the job's peak list settings.
  always_comb begin
    srch_o       = srch_i;
    srch_o.zc    = peak_zc_q;
    srch_o.zb    = peak_zb_q;
    srch_o.floor = peak_floor_q;
  end

endmodule
