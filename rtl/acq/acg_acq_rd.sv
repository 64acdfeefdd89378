// acg_acq_rd: input reader of the group-correlator acquisition engine.
// Function: reads the pass's band from its first input sample in streams of up to 64 words
//   (acg_acq_rd_cmd: read commands, shorter near the pass end) and, per word of 8 samples
//   (formats chapter, section Acquisition engine), integrates and dumps with the code-rate
//   NCO (acg_acq_rd_nco: dumps, blocks of N decimated samples, the next block's theta1 with
//   every block end, the pass end at the MP-th dump), removes the coarse carrier
//   (acg_acq_rd_car: psi[n] = n FW, shared COS/SIN table), sums, requantizes and compacts
//   the decimated samples, in order, onto the output (acg_acq_rd_iad). At the pass end the
//   rest of that word is dropped, end_o takes the next input sample and the residue, and the
//   port's open streams are cancelled (sb_cmd_cancel_o), also those waiting for samples not
//   yet written. A word with overrun that the pass needs pulses ovr_o and drops the pass, as
//   abort_i does; both cancel the streams the same way. abort_i wins over start_i in the same
//   cycle (the datapath's registered start meets an abort in the cycle after it accepts a
//   pass): no part loads that pass. Read commands after a pass's first are continuations.
// Latency: 8 pipeline stages from the read port to out_*; one word a cycle at most. start_i
//   in cycle T loads the pass (fields stable from T to the pass end); commands from T + 2.
// Handshakes: read port command and data valid/ready; out_valid_o/out_ready_i: the pipeline
//   holds while out_valid_o is high and out_ready_i is low. wait_o (level): the pass needs
//   a word and has room for it, a stream is open past the port's first-word latency and no
//   word arrives (the writer has not written it yet).
module acg_acq_rd #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               cmd_t  = acg_pkg::acg_sbuf_cmd_t,
    parameter  type               data_t = acg_pkg::acg_sbuf_data_t,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       ZW     = acg_acq_pkg::ZQ_W,
    localparam int unsigned       W      = acg_pkg::SMP_PER_WORD,
    localparam int unsigned       CNT_W  = $clog2(W + 1)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Pass start and fields (stable from start_i to the end of the pass)
    input logic start_i,
    input logic [acg_pkg::PORT_ID_W-1:0] band_i,
    input logic [acg_pkg::SIDX_W-1:0] sidx_i,
    input logic [acg_pkg::NCO_W-1:0] res0_i,
    input logic [acg_pkg::NCO_W-1:0] ds_i,
    input logic [acg_pkg::NCO_W-1:0] fw_i,
    input logic [acg_pkg::NCO_W-1:0] dop_i,
    input logic [3:0] rq_shift_i,
    input logic [7:0] coh_i,
    input logic [15:0] noncoh_i,
    // Drop the pass
    input logic abort_i,
    // Sample-buffer read port
    output logic sb_cmd_valid_o,
    input logic sb_cmd_ready_i,
    output cmd_t sb_cmd_o,
    output logic sb_cmd_cancel_o,
    input logic sb_data_valid_i,
    output logic sb_data_ready_o,
    input data_t sb_data_i,
    // Decimated samples of one word, compacted ([r][0] I, [r][1] Q for r < out_cnt_o)
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [CNT_W-1:0] out_cnt_o,
    output logic signed [W-1:0][1:0][ZW-1:0] out_smp_o,
    output logic out_bnd_o,  // a block ends in the word
    output logic [acg_pkg::NCO_W-1:0] out_theta_o,  // theta1 of the next block
    // Pass result and events
    output acg_acq_pkg::acg_acq_rd_end_t end_o,
    output logic ovr_o,
    output logic wait_o
);

  if (!acg_pkg::cfg_ok(CFG) || (N < 32) || ((N % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_rd: invalid configuration (taps even, at least 32)");
  end

  localparam int unsigned REM_W = 32;  // dumps still needed by the pass
  localparam int unsigned WC_W = 10;  // word counts, modulo 1024 (differences stay small)
  localparam int unsigned Y_W = acg_acq_pkg::Y_W;  // mixed sample component

  // Pipeline control between the parts: the read port's word taken into stage 0, the
  // pipeline's move (from the output register), the pass's end or drop
  logic                                                   pass_start;
  logic                                                   take_pass;
  logic                                                   adv;
  logic                                                   flush;
  logic                                                   ovr_evt;
  logic                                                   v0;
  logic                                                   v1;
  // Stream length bound: dumps still needed, words counted (code-rate NCO, stage 1)
  logic                         [REM_W-1:0]               rem;
  logic                         [ WC_W-1:0]               wcnt;
  // The word in stage 2: dumps and block end (code-rate NCO), mixed samples (carrier removal)
  logic                                                   tag_valid;
  acg_acq_pkg::acg_acq_rd_tag_t                           tag;
  logic signed                  [    W-1:0][1:0][Y_W-1:0] mix_y;

  // An abort in the start cycle drops the pass before any part loads it.
  assign pass_start = start_i && !abort_i;

  // ------------------------------------------------------------------------------------------
  // Read commands and streams
  // ------------------------------------------------------------------------------------------
  acg_acq_rd_cmd #(
      .CFG  (CFG),
      .cmd_t(cmd_t)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (pass_start),
      .band_i           (band_i),
      .sidx_i           (sidx_i),
      .ds_i             (ds_i),
      .abort_i          (abort_i),
      .sb_cmd_valid_o   (sb_cmd_valid_o),
      .sb_cmd_ready_i   (sb_cmd_ready_i),
      .sb_cmd_o         (sb_cmd_o),
      .sb_cmd_cancel_o  (sb_cmd_cancel_o),
      .sb_data_valid_i  (sb_data_valid_i),
      .sb_data_ready_o  (sb_data_ready_o),
      .sb_data_last_i   (sb_data_i.last),
      .sb_data_overrun_i(sb_data_i.overrun),
      .take_o           (take_pass),
      .adv_i            (adv),
      .flush_i          (flush),
      .rem_i            (rem),
      .wcnt_i           (wcnt),
      .wait_o           (wait_o)
  );

  // ------------------------------------------------------------------------------------------
  // Stages 0 to 2: code-rate NCO, block count and pass end; coarse carrier removal
  // ------------------------------------------------------------------------------------------
  acg_acq_rd_nco #(
      .CFG(CFG)
  ) u_nco (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (pass_start),
      .sidx_i      (sidx_i),
      .res0_i      (res0_i),
      .ds_i        (ds_i),
      .dop_i       (dop_i),
      .coh_i       (coh_i),
      .noncoh_i    (noncoh_i),
      .abort_i     (abort_i),
      .word_valid_i(take_pass),
      .word_ovr_i  (sb_data_i.overrun),
      .adv_i       (adv),
      .v0_o        (v0),
      .v1_o        (v1),
      .tag_valid_o (tag_valid),
      .tag_o       (tag),
      .flush_o     (flush),
      .ovr_o       (ovr_evt),
      .rem_o       (rem),
      .wcnt_o      (wcnt),
      .end_o       (end_o)
  );

  acg_acq_rd_car #(
      .CFG(CFG)
  ) u_car (
      .clk_i       (clk_i),
      .start_i     (pass_start),
      .fw_i        (fw_i),
      .word_valid_i(take_pass),
      .word_i      (sb_data_i.smp),
      .adv_i       (adv),
      .v0_i        (v0),
      .v1_i        (v1),
      .y_o         (mix_y)
  );

  // ------------------------------------------------------------------------------------------
  // Stages 3 to 7: integrate and dump, requantization, compaction, output register
  // ------------------------------------------------------------------------------------------
  acg_acq_rd_iad #(
      .CFG(CFG)
  ) u_iad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (pass_start),
      .rq_shift_i (rq_shift_i),
      .abort_i    (abort_i),
      .ovr_i      (ovr_evt),
      .in_valid_i (tag_valid),
      .tag_i      (tag),
      .y_i        (mix_y),
      .adv_o      (adv),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_cnt_o  (out_cnt_o),
      .out_smp_o  (out_smp_o),
      .out_bnd_o  (out_bnd_o),
      .out_theta_o(out_theta_o)
  );

  assign ovr_o = ovr_evt;

  // Assertions
`ifndef SYNTHESIS
  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_data_valid_i && !sb_data_ready_o && !sb_cmd_cancel_o) |=> (sb_data_valid_i && $stable(
      sb_data_i
  )))
  else $error("acg_acq_rd: read-port word changed before it was taken");
`endif

endmodule
