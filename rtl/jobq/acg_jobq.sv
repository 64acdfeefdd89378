// acg_jobq: acquisition job queue and hardware handover (core clock, doc/units/jobq.rst).
// Function: a ring of JQ_DEPTH descriptors of 16 words written by the host (descriptor RAM
//   JQ_DEPTH x 16 x 32 through acg_ram_1r1w; per-entry state, PRIO, age rank and last STATUS
//   in flops); a pipelined comparator tree chooses the next job (highest PRIO, then oldest);
//   the run sequencer reads the chosen descriptor into acg_acq_job_t, starts the engine,
//   turns the engine's result into the 8-beat result record on ring 1 with JOB_DONE and
//   JOB_ERR events, and for a confirmed peak of a job with HO_EN requests the handover of a
//   free tracking channel from the channel unit. Host cancel of a pending job and abort of
//   the running one through the global registers at 0x7F000: an abort before the engine has
//   taken the job ends it in the queue at once (read-out stopped, no job offer, a STATUS 5
//   record with the descriptor's START), later ones go to the engine as abort_o. quiesce_i
//   holds new starts; with quiesce_abort_i also high the running job is aborted as by a host
//   abort.
// Latency: submit (applied in the cycle of its register answer) to start, no job running:
//   tree latency + 1 cycles; start to job_valid_o 17 cycles; result to handover request 1
//   cycle; answer (or result, without a handover) to the first record beat 1 cycle. See
//   acg_jobq_regs for register access times.
// Handshakes: job_valid_o / job_ready_i and ho_valid_o / ho_ready_i (payload held until
//   taken); res_valid_i, ho_rsp_i, rec_o valid only; abort_o a level until the result;
//   register port as acg_pkg.
module acg_jobq #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter type job_t = acg_pkg::acg_acq_job_t,
    parameter type res_t = acg_pkg::acg_acq_res_t,
    parameter type ho_req_t = acg_pkg::acg_ho_req_t,
    parameter type ho_rsp_t = acg_pkg::acg_ho_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h7_8000,
    localparam int unsigned D = acg_jobq_pkg::jq_depth(CFG.num_chan)
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Acquisition engine: job start, abort, result
    output logic                   job_valid_o,
    input  logic                   job_ready_i,
    output job_t                   job_o,
    output logic                   abort_o,
    input  logic                   res_valid_i,
    input  res_t                   res_i,
    // Handover request and answer (channel unit)
    output logic                   ho_valid_o,
    input  logic                   ho_ready_i,
    output ho_req_t                ho_o,
    input  ho_rsp_t                ho_rsp_i,
    // Result records to DMA ring 1
    output acg_pkg::acg_rec_beat_t rec_o,
    // Interrupt events IRQB_JOB_DONE and IRQB_JOB_ERR
    output logic                   job_done_evt_o,
    output logic                   job_err_evt_o,
    // Power control
    input  logic                   quiesce_i,
    input  logic                   quiesce_abort_i,
    output logic                   busy_o,
    output logic                   pending_o,
    // Register port (0x78000 .. 0x7FFFF)
    input  req_t                   reg_req_i,
    output rsp_t                   reg_rsp_o
);

  import acg_jobq_pkg::*;

  localparam int unsigned IW = $clog2(D);
  localparam int unsigned AW = IW + WORD_IDX_W;
  localparam int unsigned PW = PRIO_W;
  localparam int unsigned SEL_LAT = ($clog2(D) + 1) / 2;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_jobq: invalid configuration");
  end
  if ((D < 2) || (D > 16) || ((D & (D - 1)) != 0)) begin : g_depth_check
    $error("acg_jobq: JQ_DEPTH must be a power of two from 2 to 16");
  end

  // Entry table
  acg_jobq_ent_e [ D-1:0]         ent_state;
  logic          [ D-1:0][PW-1:0] ent_prio;
  logic          [ D-1:0][IW-1:0] ent_rank;
  logic          [ D-1:0][   3:0] ent_last;
  logic          [ D-1:0]         ent_pend;
  logic          [  IW:0]         ent_npend;
  logic                           ent_full;
  logic                           ent_change;
  logic                           ent_fresh;
  logic                           submit;
  logic          [IW-1:0]         submit_idx;
  logic          [PW-1:0]         submit_prio;
  logic                           cancel;
  logic          [IW-1:0]         cancel_idx;
  // Selection
  logic                           sel_valid;
  logic          [IW-1:0]         sel_idx;
  // Run sequencer
  logic                           start;
  logic          [IW-1:0]         start_idx;
  logic                           done;
  logic          [IW-1:0]         done_idx;
  logic          [   3:0]         done_status;
  logic                           run_busy;
  logic          [IW-1:0]         run_entry;
  logic          [   7:0]         run_job_id;
  logic                           abort_pend;
  logic                           ho_wait;
  logic                           ho_done;
  logic                           ho_ok;
  logic          [  15:0]         ho_raise_lat;
  logic          [  15:0]         ho_acc_lat;
  logic                           abort_req;
  logic          [IW-1:0]         abort_idx;
  logic                           run_abort_req;
  logic          [IW-1:0]         run_abort_idx;
  logic                           hold;
  // Descriptor RAM
  logic                           ram_wr_en;
  logic          [AW-1:0]         ram_wr_addr;
  logic          [  31:0]         ram_wr_data;
  logic                           run_rd_en;
  logic          [AW-1:0]         run_rd_addr;
  logic                           host_rd_en;
  logic          [AW-1:0]         host_rd_addr;
  logic          [  31:0]         ram_rd_data;

  acg_jobq_ent #(
      .D      (D),
      .SEL_LAT(SEL_LAT)
  ) u_ent (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .submit_i     (submit),
      .submit_idx_i (submit_idx),
      .submit_prio_i(submit_prio),
      .cancel_i     (cancel),
      .cancel_idx_i (cancel_idx),
      .start_i      (start),
      .start_idx_i  (start_idx),
      .done_i       (done),
      .done_idx_i   (done_idx),
      .done_status_i(done_status),
      .state_o      (ent_state),
      .prio_o       (ent_prio),
      .rank_o       (ent_rank),
      .last_status_o(ent_last),
      .pend_o       (ent_pend),
      .npend_o      (ent_npend),
      .full_o       (ent_full),
      .change_o     (ent_change),
      .fresh_o      (ent_fresh)
  );

  acg_jobq_sel #(
      .D(D)
  ) u_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ent_pend),
      .prio_i (ent_prio),
      .rank_i (ent_rank),
      .valid_o(sel_valid),
      .idx_o  (sel_idx)
  );

  acg_jobq_run #(
      .D       (D),
      .S       (CFG.acq_sections),
      .job_t   (job_t),
      .res_t   (res_t),
      .ho_req_t(ho_req_t),
      .ho_rsp_t(ho_rsp_t)
  ) u_run (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sel_valid_i   (sel_valid),
      .sel_idx_i     (sel_idx),
      .fresh_i       (ent_fresh),
      .quiesce_i     (quiesce_i),
      .hold_i        (hold),
      .start_o       (start),
      .start_idx_o   (start_idx),
      .done_o        (done),
      .done_idx_o    (done_idx),
      .done_status_o (done_status),
      .rd_en_o       (run_rd_en),
      .rd_addr_o     (run_rd_addr),
      .rd_data_i     (ram_rd_data),
      .abort_req_i   (run_abort_req),
      .abort_idx_i   (run_abort_idx),
      .job_valid_o   (job_valid_o),
      .job_ready_i   (job_ready_i),
      .job_o         (job_o),
      .abort_o       (abort_o),
      .res_valid_i   (res_valid_i),
      .res_i         (res_i),
      .ho_valid_o    (ho_valid_o),
      .ho_ready_i    (ho_ready_i),
      .ho_o          (ho_o),
      .ho_rsp_i      (ho_rsp_i),
      .rec_o         (rec_o),
      .job_done_evt_o(job_done_evt_o),
      .job_err_evt_o (job_err_evt_o),
      .busy_o        (run_busy),
      .entry_o       (run_entry),
      .job_id_o      (run_job_id),
      .abort_pend_o  (abort_pend),
      .ho_wait_o     (ho_wait),
      .ho_done_o     (ho_done),
      .ho_ok_o       (ho_ok),
      .ho_raise_lat_o(ho_raise_lat),
      .ho_acc_lat_o  (ho_acc_lat)
  );

  // A quiesce with QCH_CTRL.ABORT aborts the running job (power chapter, Quiesce): the same
  // request as a host abort of the running entry, raised until the abort is pending; a host
  // abort in the same cycle takes the request port.
  // The register block decodes a JQ_ABORT write one cycle before its answer; the request is
  // registered so that it acts in the cycle of the register answer, as a submit does, and the
  // job offer's withdrawal starts from a flop.
  logic          abort_req_q;
  logic [IW-1:0] abort_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_req_q <= 1'b0;
      abort_idx_q <= '0;
    end else begin
      abort_req_q <= abort_req;
      if (abort_req) begin
        abort_idx_q <= abort_idx;
      end
    end
  end

  assign run_abort_req = abort_req_q || (quiesce_i && quiesce_abort_i && run_busy && !abort_pend);
  assign run_abort_idx = abort_req_q ? abort_idx_q : run_entry;

  acg_jobq_regs #(
      .D        (D),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .wr_en_o       (ram_wr_en),
      .wr_addr_o     (ram_wr_addr),
      .wr_data_o     (ram_wr_data),
      .run_rd_i      (run_rd_en),
      .rd_en_o       (host_rd_en),
      .rd_addr_o     (host_rd_addr),
      .rd_data_i     (ram_rd_data),
      .state_i       (ent_state),
      .last_status_i (ent_last),
      .pend_i        (ent_pend),
      .npend_i       (ent_npend),
      .full_i        (ent_full),
      .submit_o      (submit),
      .submit_idx_o  (submit_idx),
      .submit_prio_o (submit_prio),
      .cancel_o      (cancel),
      .cancel_idx_o  (cancel_idx),
      .start_i       (start),
      .done_i        (done),
      .busy_i        (run_busy),
      .entry_i       (run_entry),
      .job_id_i      (run_job_id),
      .abort_pend_i  (abort_pend),
      .ho_wait_i     (ho_wait),
      .ho_done_i     (ho_done),
      .ho_ok_i       (ho_ok),
      .ho_raise_lat_i(ho_raise_lat),
      .ho_acc_lat_i  (ho_acc_lat),
      .abort_req_o   (abort_req),
      .abort_idx_o   (abort_idx),
      .hold_o        (hold),
      .quiesce_i     (quiesce_i)
  );

  // Descriptor RAM (main 256 x 32; the smallest configuration's 64 x 32 stays flops inside the
  // wrapper). The run sequencer's read-out has the read port first.
  acg_ram_1r1w #(
      .WORDS(D * DESC_WORDS),
      .WIDTH(32)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data),
      .rd_en_i  (run_rd_en || host_rd_en),
      .rd_addr_i(run_rd_en ? run_rd_addr : host_rd_addr),
      .rd_data_o(ram_rd_data)
  );

  assign busy_o    = run_busy;
  // Some entry is PENDING (the count is a flop): work for QACTIVE even while none is started.
  assign pending_o = (ent_npend != '0);

  // Assertions
`ifndef SYNTHESIS
  // The run sequencer reads only the running entry, the host writes only unlocked entries.
  a_rd_wr_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_rd_en && ram_wr_en) |-> (run_rd_addr[AW-1:WORD_IDX_W] != ram_wr_addr[AW-1:WORD_IDX_W]))
  else $error("acg_jobq: descriptor read-out and host write of the same entry");

  // An abort of the running entry is never offered to the engine with the job.
  a_abort_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_abort_req && (run_abort_idx == run_entry)) |-> !job_valid_o)
  else $error("acg_jobq: job offered to the engine in the cycle of its abort");

  a_start_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> (ent_fresh && !ent_change))
  else $error("acg_jobq: start on a stale selection");

  // The started entry is the highest-priority, oldest pending entry of the current table.
  logic [D-1:0] better;
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      better[i] = ent_pend[i] && ((ent_prio[i] > ent_prio[start_idx]) ||
          ((ent_prio[i] == ent_prio[start_idx]) && (ent_rank[i] < ent_rank[start_idx])));
    end
  end

  a_start_best :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |->
      (ent_pend[start_idx] && (better == '0)))
  else $error("acg_jobq: the started entry is not the best pending entry");

  // Cover points
  logic [D-1:0] older_lower;
  logic [D-1:0] younger_equal;
  always_comb begin
    for (int unsigned i = 0; i < D; i++) begin
      older_lower[i] = ent_pend[i] && (ent_rank[i] < ent_rank[start_idx]) &&
          (ent_prio[i] < ent_prio[start_idx]);
      younger_equal[i] = ent_pend[i] && (ent_rank[i] > ent_rank[start_idx]) &&
          (ent_prio[i] == ent_prio[start_idx]);
    end
  end

  cp_jobq_priority_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start && (older_lower != '0));

  cp_jobq_age_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start && (younger_equal != '0));

  cp_jobq_quiesce :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i && !run_busy &&
      (ent_pend != '0));

  cp_jobq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ent_full);
`endif

endmodule
