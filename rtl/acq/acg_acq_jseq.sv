// acg_acq_jseq: job sequencer of the acquisition control (acg_acq_ctl).
// Function: the job state (acg_acq_jst_e): job checks, modulo set-up, search passes, NOISE
//   and RATIO, detection, the verification pass and its confirmation, the wait for the
//   handover trackers and the handover checks, the result; abort and overrun (one cycle
//   events, not in the drain or the result) go to the drain, which ends when the datapath,
//   the post-integrator, the search and the divider are empty. Keeps the job's STATUS (the
//   first cause of an abnormal end wins; abort wins over an overrun in the same cycle).
// Latency: job checks 2 cycles; each step state waits for its unit (go_o in its first
//   cycle starts it); the result 1 cycle after the last step.
// Handshakes: job_valid_i / job_ready_o (ready while idle); go_o, vp_start_o, abort_o and
//   flush_o one-cycle commands.
module acg_acq_jseq #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       PASS_W = 9
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Job queue and the latched job's thresholds
    input logic job_valid_i,
    output logic job_ready_o,
    input logic abort_i,
    input logic verify_en_i,
    input logic [15:0] det_thr_i,
    input logic [15:0] conf_thr_i,
    // Job set-up (acg_acq_jset)
    input logic err_i,
    input logic mod_last_i,
    input logic mp_busy_i,
    input logic [PASS_W-1:0] npass_i,
    // Datapath, post-integrator and search (acg_acq_pseq)
    input logic overrun_i,
    input logic pass_ready_i,
    input logic pi_empty_i,
    input logic srch_ready_i,
    input logic [PASS_W-1:0] srch_done_cnt_i,
    // Final computations (acg_acq_fin)
    input logic fin_busy_i,
    input logic fin_done_i,
    input logic [31:0] ratio_i,
    input logic [31:0] ratio_v_i,
    // Handover trackers (acg_acq_hosel): they reached the writer index of the confirmation
    input logic ho_ready_i,
    // Job state and commands
    output acg_acq_pkg::acg_acq_jst_e state_o,
    output logic busy_o,  // a job is held (not idle)
    output logic active_o,  // a job runs (not idle or result)
    output logic go_o,  // first cycle of a state
    output logic vp_start_o,  // verification start phases done
    output logic abort_o,  // abort event
    output logic flush_o,  // abort or overrun event
    output acg_pkg::acg_acq_status_e status_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_jseq: invalid configuration");
  end

  typedef logic [PASS_W-1:0] pcnt_t;

  acg_acq_jst_e    state_q;
  acg_acq_jst_e    state_d;
  acg_acq_status_e status_q;
  logic            abort_evt;
  logic            overrun_evt;
  logic            active;
  logic            go_q;
  logic            vp_start;
  logic            drained;

  assign active      = (state_q != ACQ_J_IDLE) && (state_q != ACQ_J_RESULT);
  assign abort_evt   = abort_i && active && (state_q != ACQ_J_DRAIN);
  assign overrun_evt = overrun_i && active && (state_q != ACQ_J_DRAIN) && !abort_i;
  assign job_ready_o = (state_q == ACQ_J_IDLE);

  // Each computing state starts its step once, in its first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
    end else begin
      go_q <= (state_d != state_q);
    end
  end

  assign vp_start = (state_q == ACQ_J_VPREP) && fin_done_i && !go_q;
  assign drained  = pass_ready_i && pi_empty_i && srch_ready_i && !fin_busy_i;

  // ------------------------------------------------------------------------------------------
  // Job sequence
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ACQ_J_IDLE: begin
        if (job_valid_i) begin
          state_d = ACQ_J_CHECK;
        end
      end
      ACQ_J_CHECK:   state_d = ACQ_J_CHECK2;
      ACQ_J_CHECK2:  state_d = err_i ? ACQ_J_RESULT : ACQ_J_MOD;
      ACQ_J_MOD: begin
        if (mod_last_i) begin
          state_d = ACQ_J_RUN;
        end
      end
      ACQ_J_RUN: begin
        if (srch_done_cnt_i == npass_i) begin
          state_d = ACQ_J_NOISE;
        end
      end
      ACQ_J_NOISE: begin
        if (fin_done_i && !go_q) begin
          state_d = ACQ_J_RATIO;
        end
      end
      ACQ_J_RATIO: begin
        if (fin_done_i && !go_q) begin
          state_d = ACQ_J_DECIDE;
        end
      end
      ACQ_J_DECIDE: begin
        if ((ratio_i < 32'(det_thr_i)) || !verify_en_i) begin
          state_d = ACQ_J_RESULT;
        end else begin
          state_d = ACQ_J_VWAIT;
        end
      end
      ACQ_J_VWAIT: begin
        if (!mp_busy_i) begin
          state_d = ACQ_J_VPREP;
        end
      end
      ACQ_J_VPREP: begin
        if (vp_start) begin
          state_d = ACQ_J_VRUN;
        end
      end
      ACQ_J_VRUN: begin
        if (srch_done_cnt_i == npass_i + 1'b1) begin
          state_d = ACQ_J_VRATIO;
        end
      end
      ACQ_J_VRATIO: begin
        if (fin_done_i && !go_q) begin
          state_d = ACQ_J_VDECIDE;
        end
      end
      ACQ_J_VDECIDE: state_d = (ratio_v_i >= 32'(conf_thr_i)) ? ACQ_J_HOWAIT : ACQ_J_RESULT;
      ACQ_J_HOWAIT: begin
        if (fin_done_i && !go_q && ho_ready_i) begin
          state_d = ACQ_J_HOSEL;
        end
      end
      ACQ_J_HOSEL:   state_d = ACQ_J_HOCHK;
      ACQ_J_HOCHK:   state_d = ACQ_J_RESULT;
      ACQ_J_DRAIN: begin
        if (drained) begin
          state_d = ACQ_J_RESULT;
        end
      end
      ACQ_J_RESULT:  state_d = ACQ_J_IDLE;
      default:       state_d = ACQ_J_IDLE;
    endcase
    if (abort_evt || overrun_evt) begin
      state_d = ACQ_J_DRAIN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ACQ_J_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Job status
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= ACQ_ST_NONE;
    end else if (abort_evt) begin
      status_q <= ACQ_ST_ABORTED;
    end else if (overrun_evt) begin
      status_q <= ACQ_ST_OVERRUN;
    end else begin
      unique case (state_q)
        ACQ_J_IDLE:    status_q <= ACQ_ST_NONE;
        ACQ_J_CHECK2:  status_q <= (state_d == ACQ_J_RESULT) ? ACQ_ST_DESC_ERR : ACQ_ST_NONE;
        ACQ_J_DECIDE:  status_q <= (ratio_i < 32'(det_thr_i)) ? ACQ_ST_NONE : ACQ_ST_DETECTED;
        ACQ_J_VDECIDE: status_q <= (state_d == ACQ_J_HOWAIT) ? ACQ_ST_CONFIRMED : ACQ_ST_DETECTED;
        default:       ;
      endcase
    end
  end

  assign state_o    = state_q;
  assign busy_o     = (state_q != ACQ_J_IDLE);
  assign active_o   = active;
  assign go_o       = go_q;
  assign vp_start_o = vp_start;
  assign abort_o    = abort_evt;
  assign flush_o    = abort_evt || overrun_evt;
  assign status_o   = status_q;

  // Assertions
`ifndef SYNTHESIS
  // An accepted job is checked in the next cycle; no second job is taken until it ends.
  a_job_accept_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_valid_i && job_ready_o) |=> ((state_q == ACQ_J_CHECK) && !job_ready_o))
  else $error("acg_acq_jseq: accepted job not taken into CHECK");

  // Cover points
  cp_acq_overwritten :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overrun_evt);
  cp_acq_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_evt && (state_q == ACQ_J_RUN));
  cp_acq_detect_no_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ACQ_J_VDECIDE) && (state_d == ACQ_J_RESULT));
`endif

endmodule
