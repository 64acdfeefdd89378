// acg_acq_res: result of the acquisition control (acg_acq_ctl), cycle counters and status.
// Function: counts the job's cycles (CYC_BUSY with pi.valid, CYC_WAIT with the reader's wait,
//   CYC_JOB the others, BLOCKS) from the cycle after the accepting cycle to the cycle before
//   the result, and forms the result record in the result state (formats chapter, section
//   Acquisition engine): STATUS 0 and 1 the search's best entry, list, group bests and sums;
//   STATUS 2 the verification cell, the group's code and, with HO_VALID, the handover start
//   values; STATUS 5, 6 and 7 STATUS, START_SIDX, CYC_BUSY, CYC_JOB and BLOCKS only. Gives
//   the status outputs of the running job (0 while idle).
// Latency: the counters count in the cycle of their event; res_o combinational, in the
//   result state only (0 otherwise).
// Handshakes: res_valid_o one cycle.
module acg_acq_res #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t  = acg_pkg::acg_acq_job_t,
    parameter  type               res_t  = acg_pkg::acg_acq_res_t,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       SW     = acg_pkg::SIDX_W,
    localparam int unsigned       TOP    = acg_pkg::ACQ_TOP,
    localparam int unsigned       PASS_W = 9
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Job: accepted, latched, its start sample and code group settings, its state
    input logic accept_i,
    input job_t job_i,
    input logic [SW-1:0] start_sidx_i,
    input logic [S-1:0][13:0] grp_l2_init_i,
    input logic [S-1:0][13:0] grp_l2_out_i,
    input acg_acq_pkg::acg_acq_jst_e state_i,
    input logic busy_i,
    input logic active_i,
    input acg_pkg::acg_acq_status_e status_i,
    input logic [PASS_W-1:0] npass_i,
    // Datapath events counted
    input logic pi_valid_i,
    input logic wait_i,
    input logic blk_i,
    // Pass sequencing (acg_acq_pseq)
    input logic srch_busy_i,
    input logic [7:0] cur_pass_i,
    // Search results
    input acg_pkg::acg_acq_peak_t [TOP-1:0] list_i,
    input logic [3:0] peaks_i,
    input acg_pkg::acg_acq_peak_t [S-1:0] gbest_i,
    input logic [31:0] stall_i,
    input logic sat_i,
    input logic nc_sat_i,
    input acg_pkg::acg_acq_peak_t best_i,  // the job's best entry
    input acg_pkg::acg_acq_peak_t vbest_i,  // verification winner
    // Final computations (acg_acq_fin)
    input logic [31:0] noise_i,
    input logic [31:0] ratio_i,
    input logic [acg_pkg::NCO_W-1:0] fw_best_i,
    input logic [31:0] ratio_v_i,
    input logic [acg_pkg::NCO_W-1:0] car_fw_v_i,
    input logic [acg_pkg::NCO_W-1:0] ho_step_i,
    // Handover selection (acg_acq_hosel)
    input logic ho_valid_i,
    input logic [SW-1:0] ho_sidx_i,
    input logic [31:0] ho_cp_frac_i,
    // Result
    output logic res_valid_o,
    output res_t res_o,
    // Status and counters
    output logic st_search_o,
    output logic st_verify_o,
    output logic [7:0] st_pass_o,
    output logic [7:0] st_job_id_o,
    output logic [31:0] cyc_busy_o,
    output logic [31:0] cyc_job_o,
    output logic [31:0] cyc_wait_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned LOG2N = $clog2(CFG.acq_taps);

  typedef logic [PASS_W-1:0] pcnt_t;

  if (!acg_pkg::cfg_ok(CFG) || (S > MAX_SEC)) begin : g_cfg_check
    $error("acg_acq_res: invalid configuration (sections within the package)");
  end

  // ------------------------------------------------------------------------------------------
  // Cycle counters
  // ------------------------------------------------------------------------------------------
  logic [31:0] cyc_busy_q;
  logic [31:0] cyc_job_q;
  logic [31:0] cyc_wait_q;
  logic [31:0] blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc_busy_q <= '0;
      cyc_job_q  <= '0;
      cyc_wait_q <= '0;
      blocks_q   <= '0;
    end else if (accept_i) begin
      cyc_busy_q <= '0;
      cyc_job_q  <= '0;
      cyc_wait_q <= '0;
      blocks_q   <= '0;
    end else if (active_i) begin
      cyc_busy_q <= cyc_busy_q + 32'(pi_valid_i);
      cyc_job_q  <= cyc_job_q + 32'(!wait_i);
      cyc_wait_q <= cyc_wait_q + 32'(wait_i);
      blocks_q   <= blocks_q + 32'(blk_i);
    end
  end

  assign cyc_busy_o = cyc_busy_q;
  assign cyc_job_o  = cyc_job_q;
  assign cyc_wait_o = cyc_wait_q;

  // ------------------------------------------------------------------------------------------
  // Status and result
  // ------------------------------------------------------------------------------------------
  logic        res_peaks;
  logic        confirmed;
  logic [ 3:0] g_res;
  logic [13:0] l2_init_res;
  logic [13:0] l2_out_res;

  assign st_search_o = srch_busy_i;
  assign st_verify_o = (state_i inside {ACQ_J_VWAIT, ACQ_J_VPREP, ACQ_J_VRUN, ACQ_J_VRATIO,
                                        ACQ_J_VDECIDE, ACQ_J_HOWAIT, ACQ_J_HOSEL, ACQ_J_HOCHK});
  // Pass and JOB_ID of the running job; 0 while idle (the job register has no reset).
  assign st_pass_o = busy_i ? cur_pass_i : '0;
  assign st_job_id_o = busy_i ? job_i.job_id : '0;

  assign res_peaks = (status_i inside {ACQ_ST_NONE, ACQ_ST_DETECTED, ACQ_ST_CONFIRMED});
  assign confirmed = (status_i == ACQ_ST_CONFIRMED);
  assign g_res = best_i.section;

  always_comb begin
    l2_init_res = job_i.l2_init;
    l2_out_res  = job_i.l2_out;
    for (int unsigned g = 1; g < S; g++) begin
      if (!job_i.code_src && (32'(g_res) == g)) begin
        l2_init_res = grp_l2_init_i[g];
        l2_out_res  = grp_l2_out_i[g];
      end
    end
  end

  assign res_valid_o = (state_i == ACQ_J_RESULT);

  always_comb begin
    res_o            = '0;
    res_o.valid      = res_valid_o;
    res_o.status     = status_i;
    res_o.start_sidx = start_sidx_i;
    res_o.cyc_busy   = cyc_busy_q;
    res_o.cyc_job    = cyc_job_q;
    res_o.blocks     = blocks_q;
    if (res_peaks) begin
      res_o.sat        = sat_i;
      res_o.nc_sat     = nc_sat_i;
      res_o.noise      = noise_i;
      res_o.top        = list_i;
      res_o.peaks      = peaks_i;
      res_o.srch_stall = stall_i;
      for (int g = 0; g < S; g++) begin
        res_o.gbest[g] = gbest_i[g];
      end
      res_o.best       = best_i;
      res_o.best_fw    = fw_best_i;
      res_o.best_ratio = ratio_i;
      if (confirmed) begin
        res_o.ho_mem_slot = job_i.code_src ? job_i.mem_slot + 6'(g_res) : job_i.mem_slot;
        res_o.ho_l2_init  = l2_init_res;
        res_o.ho_l2_out   = l2_out_res;
        res_o.best.phase  = vbest_i.phase;
        res_o.best.bin    = best_i.bin + vbest_i.bin;
        res_o.best.pass   = npass_i[7:0];
        res_o.best.mag    = vbest_i.mag;
        res_o.best_fw     = car_fw_v_i;
        res_o.best_ratio  = ratio_v_i;
        if (ho_valid_i) begin
          res_o.ho_valid   = 1'b1;
          res_o.ho_sidx    = ho_sidx_i;
          res_o.ho_cp_frac = ho_cp_frac_i;
          res_o.ho_step    = ho_step_i;
          res_o.ho_fw      = car_fw_v_i;
        end
      end
    end
    if (!res_valid_o) begin
      res_o = '0;
    end
  end

  // The verification winner's section and pass are those of the verification pass; the
  // job's other fields are read by the other parts of the control.
  logic unused_in;
  assign unused_in = ^{vbest_i.section, vbest_i.pass, job_i};

  // Assertions
`ifndef SYNTHESIS
  a_res_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |=> !res_valid_o)
  else $error("acg_acq_res: result valid for more than one cycle");

  // Every block of a pass is N cycles of partial correlations.
  a_busy_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (res_valid_o && res_peaks) |-> (cyc_busy_q == (blocks_q << LOG2N)))
  else $error("acg_acq_res: partial-correlation cycles differ from N per block");

  // Cover points
  cp_acq_multi_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && (npass_i > pcnt_t'(1)));
  cp_acq_wait_writer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && wait_i);
  cp_acq_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o && confirmed);
`endif

endmodule
