// acg_acq: group-correlator acquisition engine (acquisition chapter; formats chapter, section
//   Acquisition engine).
// Function: datapath (reader, data block, code chain, sections, Doppler bins: acg_acq_dp),
//   post-integrator, pass search and map dump (acg_acq_post), control (acg_acq_ctl), handover
//   trackers (acg_acq_ho) and the engine registers (acg_acq_regs). A job from the job queue runs
//   its search passes over the band's samples from the job's start sample, then the optional
//   verification dwell, and ends with one result.
// Latency: job dependent; the result record's CYC_JOB gives it per job.
// Handshakes: job_valid_i / job_ready_o (ready while idle); res_valid_o one cycle with
//   res_o.valid equal to it; abort_i one cycle; sample-buffer read port and code-RAM client as
//   their units state; map_o valid only (ring 2 staging never back-pressures); register port
//   held until ready.
module acg_acq #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter type cmd_t = acg_pkg::acg_sbuf_cmd_t,
    parameter type data_t = acg_pkg::acg_sbuf_data_t,
    parameter type job_t = acg_pkg::acg_acq_job_t,
    parameter type res_t = acg_pkg::acg_acq_res_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h7_0000,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned ADDR_W = $clog2(
        CFG.code_slots * CFG.code_chips / acg_codegen_pkg::MEM_WORD_W
    )
) (
    // Clock and reset
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Sample-buffer read port
    output logic                                                       sb_cmd_valid_o,
    input  logic                                                       sb_cmd_ready_i,
    output cmd_t                                                       sb_cmd_o,
    output logic                                                       sb_cmd_cancel_o,
    input  logic                                                       sb_data_valid_i,
    output logic                                                       sb_data_ready_o,
    input  data_t                                                      sb_data_i,
    // Writer status of every band
    input  acg_pkg::acg_sbuf_wstat_t [                         NP-1:0] wstat_i,
    // Code RAM client
    output logic                                                       mem_req_o,
    output logic                     [                     ADDR_W-1:0] mem_addr_o,
    input  logic                                                       mem_gnt_i,
    input  logic                                                       mem_rvalid_i,
    input  logic                     [acg_codegen_pkg::MEM_WORD_W-1:0] mem_rdata_i,
    // Job queue
    input  logic                                                       job_valid_i,
    output logic                                                       job_ready_o,
    input  job_t                                                       job_i,
    input  logic                                                       abort_i,
    output logic                                                       res_valid_o,
    output res_t                                                       res_o,
    // Correlation-map dump records (DMA ring 2)
    output acg_pkg::acg_rec_beat_t                                     map_o,
    // Status
    output logic                                                       busy_o,
    // Register port
    input  req_t                                                       reg_req_i,
    output rsp_t                                                       reg_rsp_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned S = CFG.acq_sections;
  localparam int unsigned B = CFG.acq_bins;
  localparam int unsigned SW = SIDX_W;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq: invalid configuration");
  end

  // Control <-> datapath
  logic                                                pass_valid;
  logic                                                pass_ready;
  acg_acq_pass_t                                       pass;
  logic                                                dp_abort;
  logic                                                pass_done;
  acg_acq_rd_end_t                                     rd_end;
  logic                                                overrun;
  logic                                                rd_wait;
  logic                                                blk;
  acg_acq_pi_t                                         pi;
  logic signed     [      S-1:0][ B-1:0][1:0][R_W-1:0] pi_r;
  // Control <-> post-integrator and search
  logic                                                pi_done;
  logic                                                srch_valid;
  logic                                                srch_ready;
  acg_acq_srch_t                                       srch;
  logic                                                srch_done;
  acg_acq_peak_t   [ACQ_TOP-1:0]                       list;
  logic            [       63:0]                       sum;
  logic            [       31:0]                       cnt;
  acg_acq_peak_t                                       vbest;
  logic            [        3:0]                       peaks;
  acg_acq_peak_t   [      S-1:0]                       gbest;
  acg_acq_peak_t                                       best;
  logic            [       31:0]                       srch_stall;
  logic            [        2:0]                       peak_zc;
  logic            [        1:0]                       peak_zb;
  logic            [       31:0]                       peak_floor;
  logic                                                sat;
  logic                                                nc_sat;
  logic                                                post_abort;
  logic                                                dump_busy;
  logic                                                dump_pbuf;
  logic                                                dump_done;
  logic            [        7:0]                       dump_job;
  logic            [        7:0]                       dump_pass;
  // Control <-> handover trackers
  logic                                                ho_start;
  logic            [     SW-1:0]                       ho_sv;
  logic            [        2:0][  13:0]               ho_ci;
  logic            [        2:0][  31:0]               ho_cf;
  logic            [       31:0]                       ho_code_step;
  logic            [       13:0]                       ho_code_len;
  logic            [        1:0]                       ho_band;
  logic                                                ho_stop;
  logic            [        2:0]                       ho_seen;
  logic            [        2:0][SW-1:0]               ho_ep_sidx;
  logic            [        2:0][  31:0]               ho_ep_cf;
  logic            [     SW-1:0]                       ho_pos;
  // Control <-> registers
  logic            [       23:0]                       car_aid;
  logic            [      S-1:0][  13:0]               grp_l2_init;
  logic            [      S-1:0][  13:0]               grp_l2_out;
  logic            [      S-1:0][ 127:0]               sec_code;
  logic            [      S-1:0][   6:0]               sec_len;
  logic            [      S-1:0][   6:0]               sec_start;
  logic                                                st_search;
  logic                                                st_verify;
  logic            [        7:0]                       st_pass;
  logic            [        7:0]                       st_job_id;
  logic            [       31:0]                       cyc_busy;
  logic            [       31:0]                       cyc_job;
  logic            [       31:0]                       cyc_wait;

  // ------------------------------------------------------------------------------------------
  // Datapath
  // ------------------------------------------------------------------------------------------
  acg_acq_dp #(
      .CFG   (CFG),
      .cmd_t (cmd_t),
      .data_t(data_t)
  ) u_dp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pass_valid_i   (pass_valid),
      .pass_ready_o   (pass_ready),
      .pass_i         (pass),
      .abort_i        (dp_abort),
      .pass_done_o    (pass_done),
      .rd_end_o       (rd_end),
      .overrun_o      (overrun),
      .wait_o         (rd_wait),
      .blk_o          (blk),
      .sb_cmd_valid_o (sb_cmd_valid_o),
      .sb_cmd_ready_i (sb_cmd_ready_i),
      .sb_cmd_o       (sb_cmd_o),
      .sb_cmd_cancel_o(sb_cmd_cancel_o),
      .sb_data_valid_i(sb_data_valid_i),
      .sb_data_ready_o(sb_data_ready_o),
      .sb_data_i      (sb_data_i),
      .mem_req_o      (mem_req_o),
      .mem_addr_o     (mem_addr_o),
      .mem_gnt_i      (mem_gnt_i),
      .mem_rvalid_i   (mem_rvalid_i),
      .mem_rdata_i    (mem_rdata_i),
      .pi_o           (pi),
      .pi_r_o         (pi_r)
  );

  // ------------------------------------------------------------------------------------------
  // Post-integrator and search
  // ------------------------------------------------------------------------------------------
  acg_acq_post #(
      .CFG(CFG)
  ) u_post (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pi_i        (pi),
      .pi_r_i      (pi_r),
      .pi_done_o   (pi_done),
      .srch_valid_i(srch_valid),
      .srch_ready_o(srch_ready),
      .srch_i      (srch),
      .srch_done_o (srch_done),
      .list_o      (list),
      .peaks_o     (peaks),
      .gbest_o     (gbest),
      .best_o      (best),
      .stall_o     (srch_stall),
      .sum_o       (sum),
      .cnt_o       (cnt),
      .vbest_o     (vbest),
      .sat_o       (sat),
      .nc_sat_o    (nc_sat),
      .map_o       (map_o),
      .dump_busy_o (dump_busy),
      .dump_pbuf_o (dump_pbuf),
      .dump_done_o (dump_done),
      .dump_job_o  (dump_job),
      .dump_pass_o (dump_pass),
      .abort_i     (post_abort)
  );

  // ------------------------------------------------------------------------------------------
  // Control
  // ------------------------------------------------------------------------------------------
  acg_acq_ctl #(
      .CFG  (CFG),
      .job_t(job_t),
      .res_t(res_t)
  ) u_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (job_valid_i),
      .job_ready_o   (job_ready_o),
      .job_i         (job_i),
      .abort_i       (abort_i),
      .res_valid_o   (res_valid_o),
      .res_o         (res_o),
      .busy_o        (busy_o),
      .wstat_i       (wstat_i),
      .pass_valid_o  (pass_valid),
      .pass_ready_i  (pass_ready),
      .pass_o        (pass),
      .dp_abort_o    (dp_abort),
      .pass_done_i   (pass_done),
      .rd_end_i      (rd_end),
      .overrun_i     (overrun),
      .wait_i        (rd_wait),
      .blk_i         (blk),
      .pi_i          (pi),
      .pi_done_i     (pi_done),
      .srch_valid_o  (srch_valid),
      .srch_ready_i  (srch_ready),
      .srch_o        (srch),
      .srch_done_i   (srch_done),
      .list_i        (list),
      .peaks_i       (peaks),
      .gbest_i       (gbest),
      .best_i        (best),
      .stall_i       (srch_stall),
      .sum_i         (sum),
      .cnt_i         (cnt),
      .vbest_i       (vbest),
      .sat_i         (sat),
      .nc_sat_i      (nc_sat),
      .post_abort_o  (post_abort),
      .dump_busy_i   (dump_busy),
      .dump_pbuf_i   (dump_pbuf),
      .ho_start_o    (ho_start),
      .ho_sv_o       (ho_sv),
      .ho_ci_o       (ho_ci),
      .ho_cf_o       (ho_cf),
      .ho_code_step_o(ho_code_step),
      .ho_code_len_o (ho_code_len),
      .ho_band_o     (ho_band),
      .ho_stop_o     (ho_stop),
      .ho_seen_i     (ho_seen),
      .ho_ep_sidx_i  (ho_ep_sidx),
      .ho_ep_cf_i    (ho_ep_cf),
      .ho_pos_i      (ho_pos),
      .car_aid_i     (car_aid),
      .grp_l2_init_i (grp_l2_init),
      .grp_l2_out_i  (grp_l2_out),
      .peak_zc_i     (peak_zc),
      .peak_zb_i     (peak_zb),
      .peak_floor_i  (peak_floor),
      .sec_code_i    (sec_code),
      .sec_len_i     (sec_len),
      .sec_start_i   (sec_start),
      .st_search_o   (st_search),
      .st_verify_o   (st_verify),
      .st_pass_o     (st_pass),
      .st_job_id_o   (st_job_id),
      .cyc_busy_o    (cyc_busy),
      .cyc_job_o     (cyc_job),
      .cyc_wait_o    (cyc_wait)
  );

  // ------------------------------------------------------------------------------------------
  // Handover trackers
  // ------------------------------------------------------------------------------------------
  acg_acq_ho #(
      .CFG(CFG)
  ) u_ho (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (ho_start),
      .sv_i       (ho_sv),
      .ci_i       (ho_ci),
      .cf_i       (ho_cf),
      .code_step_i(ho_code_step),
      .code_len_i (ho_code_len),
      .band_i     (ho_band),
      .wstat_i    (wstat_i),
      .stop_i     (ho_stop),
      .seen_o     (ho_seen),
      .ep_sidx_o  (ho_ep_sidx),
      .ep_cf_o    (ho_ep_cf),
      .pos_o      (ho_pos)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_acq_regs #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .car_aid_o    (car_aid),
      .grp_l2_init_o(grp_l2_init),
      .grp_l2_out_o (grp_l2_out),
      .sec_code_o   (sec_code),
      .sec_len_o    (sec_len),
      .sec_start_o  (sec_start),
      .peak_zc_o    (peak_zc),
      .peak_zb_o    (peak_zb),
      .peak_floor_o (peak_floor),
      .busy_i       (busy_o),
      .wait_i       (rd_wait),
      .search_i     (st_search),
      .verify_i     (st_verify),
      .pass_i       (st_pass),
      .job_id_i     (st_job_id),
      .dump_busy_i  (dump_busy),
      .dump_done_i  (dump_done),
      .dump_job_i   (dump_job),
      .dump_pass_i  (dump_pass),
      .done_i       (res_valid_o),
      .cyc_busy_i   (cyc_busy),
      .cyc_job_i    (cyc_job),
      .cyc_wait_i   (cyc_wait),
      .srch_stall_i (res_o.srch_stall)
  );

  // Assertions
`ifndef SYNTHESIS
  a_res_valid_field :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_o.valid == res_valid_o)
  else $error("acg_acq: result valid field differs from res_valid_o");

  a_job_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_valid_i && !job_ready_o) |=> job_valid_i)
  else $error("acg_acq: job request withdrawn before it was accepted");
`endif

endmodule
