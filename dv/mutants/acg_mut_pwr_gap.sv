// acg_mut_pwr_gap: formal harness of acg_pwr_core for the removed mutant m25
//   (dv/mutants/m25.sby), smallest configuration.
// Function: every input of acg_pwr_core is free, reset in the first step. Proves that a
//   duty-cycle idle that has seen no quiesce request since its park decision leaves IDLE
//   only at k = G of its period, so that its gap (k) is G: the invariant that made the
//   removed q_seen_q flop (the gap G in place of k without a quiesce) dead. The harness keeps
//   its own record of a quiesce request since the park decision, as q_seen_q did.
// Latency: none (harness).
// Handshakes: none (inputs free).
module acg_mut_pwr_gap
  import acg_pkg::*;
#(
    parameter  acg_cfg_t    CFG = ACG_CFG_SMALL,
    localparam int unsigned NCH = CFG.num_chan,
    localparam int unsigned NL  = CFG.num_lanes,
    localparam int unsigned NP  = CFG.num_ports
) (
    // Clock and reset
    input logic                      clk_i,
    input logic                      rst_ni,
    // Register port
    input acg_reg_req_t              reg_req_i,
    // Quiesce, scheduler, lanes, bands
    input logic                      quiesce_req_i,
    input logic                      parked_i,
    input acg_slot_done_t  [ NL-1:0] done_i,
    input acg_sbuf_wstat_t [ NP-1:0] wstat_i,
    // Loop engine, job queue, acquisition
    input logic                      trk_busy_i,
    input logic                      jobq_busy_i,
    input logic                      acq_busy_i,
    // Channel unit
    input logic            [NCH-1:0] run_i,
    input logic                      prop_ready_i,
    input logic                      prop_busy_i,
    input logic                      prop_err_i
);

  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  acg_pwr_core #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (),
      .quiesce_req_i (quiesce_req_i),
      .quiesce_done_o(),
      .work_pending_o(),
      .job_running_o (),
      .park_o        (),
      .parked_i      (parked_i),
      .lane_clk_en_o (),
      .done_i        (done_i),
      .wstat_i       (wstat_i),
      .trk_busy_i    (trk_busy_i),
      .jobq_quiesce_o(),
      .jobq_busy_i   (jobq_busy_i),
      .acq_busy_i    (acq_busy_i),
      .run_i         (run_i),
      .prop_valid_o  (),
      .prop_ready_i  (prop_ready_i),
      .prop_o        (),
      .prop_busy_i   (prop_busy_i),
      .prop_err_i    (prop_err_i)
  );

  // acg_pwr_core's phase encoding of PH_RUN (its enumeration is local to the module)
  localparam logic [2:0] PWR_PH_RUN = 3'd0;

  // A quiesce request since the park decision: taken in every cycle of the run phase (the
  // decision cycle included), then set by any request until the next run phase.
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (u_dut.phase_q == PWR_PH_RUN) begin
      seen_q <= quiesce_req_i;
    end else if (quiesce_req_i) begin
      seen_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      p_duty_gap_g :
      assert (!(u_dut.idle_exit && u_dut.duty_q && !seen_q) || (u_dut.k_q == u_dut.g_eff));
    end
  end

endmodule
