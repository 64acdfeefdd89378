// acg_acq_hosel: handover selection of the acquisition control (acg_acq_ctl).
// Function: starts the three handover trackers (acg_acq_ho) with the verification pass and
//   stops them with the result. At the confirmation it takes the writer index of the job's
//   band; ho_ready_o once the trackers' position has reached it (they have processed every
//   sample below it). Then it selects the tracker of the verification winner (phase ph - 1,
//   ph or ph + 1 of the best entry), takes its epoch start and code phase fraction with the
//   writer index, and checks that the epoch start is still in the buffer (HO_VALID).
// Latency: the tracker values 1 cycle after the select state, HO_VALID 1 cycle later.
// Handshakes: ho_start_o and ho_stop_o one-cycle commands; ho_ready_o level.
module acg_acq_hosel #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t = acg_pkg::acg_acq_job_t,
    localparam int unsigned       SW    = acg_pkg::SIDX_W,
    localparam int unsigned       PH_W  = acg_pkg::ACQ_PH_W
) (
    // Clock and reset
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Job: accepted, latched, its state and the writer index of its band
    input  logic                                         accept_i,
    input  job_t                                         job_i,
    input  acg_acq_pkg::acg_acq_jst_e                    state_i,
    input  logic                      [  SW-1:0]         wr_cur_i,
    // Verification pass accepted and the first pass's reader end state (acg_acq_pseq)
    input  logic                                         pass_acc_i,
    input  logic                      [  SW-1:0]         sv_i,
    // Phases of the search's best entry and of the verification winner
    input  logic                      [PH_W-1:0]         best_phase_i,
    input  logic                      [PH_W-1:0]         win_phase_i,
    // Handover trackers
    output logic                                         ho_start_o,
    output logic                      [  SW-1:0]         ho_sv_o,
    output logic                      [    31:0]         ho_code_step_o,
    output logic                      [    13:0]         ho_code_len_o,
    output logic                      [     1:0]         ho_band_o,
    output logic                                         ho_stop_o,
    input  logic                      [     2:0]         ho_seen_i,
    input  logic                      [     2:0][SW-1:0] ho_ep_sidx_i,
    input  logic                      [     2:0][  31:0] ho_ep_cf_i,
    input  logic                      [  SW-1:0]         ho_pos_i,
    // Selection
    output logic                                         ho_ready_o,      // trackers at the index
    output logic                                         ho_valid_o,      // HO_VALID
    output logic                      [  SW-1:0]         ho_sidx_o,       // HO_SIDX
    output logic                      [    31:0]         ho_cp_frac_o     // HO_CP_FRAC
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_hosel: invalid configuration");
  end

  localparam logic [SW-1:0] DEPTH = SW'(CFG.sbuf_words) * SW'(SMP_PER_WORD);

  logic [SW-1:0] wc_q;
  logic [   1:0] win_idx;
  logic          sel_seen_q;
  logic [SW-1:0] sel_ep_sidx_q;
  logic [  31:0] sel_ep_cf_q;
  logic [SW-1:0] wr_now_q;
  logic          ho_valid_q;
  logic [SW-1:0] ho_dist;

  assign ho_start_o     = pass_acc_i && (state_i == ACQ_J_VRUN);
  assign ho_sv_o        = sv_i;
  assign ho_code_step_o = job_i.code_step;
  assign ho_code_len_o  = job_i.code_len;
  assign ho_band_o      = job_i.band;
  assign ho_stop_o      = (state_i == ACQ_J_RESULT);
  assign win_idx        = 2'(win_phase_i - (best_phase_i - 1'b1));
  assign ho_dist        = wr_now_q - sel_ep_sidx_q;

  always_ff @(posedge clk_i) begin
    if (state_i == ACQ_J_VDECIDE) begin
      wc_q <= wr_cur_i;
    end
    if (state_i == ACQ_J_HOSEL) begin
      sel_seen_q    <= ho_seen_i[win_idx];
      sel_ep_sidx_q <= ho_ep_sidx_i[win_idx];
      sel_ep_cf_q   <= ho_ep_cf_i[win_idx];
      wr_now_q      <= wr_cur_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ho_valid_q <= 1'b0;
    end else if (accept_i) begin
      ho_valid_q <= 1'b0;
    end else if (state_i == ACQ_J_HOCHK) begin
      ho_valid_q <= sel_seen_q && (ho_dist <= DEPTH);
    end
  end

  assign ho_ready_o   = (ho_pos_i >= wc_q);
  assign ho_valid_o   = ho_valid_q;
  assign ho_sidx_o    = sel_ep_sidx_q;
  assign ho_cp_frac_o = sel_ep_cf_q;

  // The job's other fields are read by the other parts of the control.
  logic unused_job;
  assign unused_job = ^job_i;

  // Assertions
`ifndef SYNTHESIS
  a_win_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_i == ACQ_J_HOSEL) |-> (win_idx <= 2'd2))
  else $error("acg_acq_hosel: verification winner outside the three candidates");
`endif

endmodule
