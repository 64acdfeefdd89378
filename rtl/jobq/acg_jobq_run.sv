// acg_jobq_run: run sequencer of the acquisition job queue (one job at a time).
// Function: starts the selected pending entry (the tree's result, when current, with no
//   quiesce and no HOLD); reads descriptor words 0 .. 14 out of the descriptor RAM into
//   acg_acq_job_t (START all ones: start_now); hands the job to the engine. A host abort of
//   this entry before the engine has taken the job ends it at once: the read-out stops, the
//   offer is withdrawn, the START words are read again for a STATUS 5 record; after that
//   abort_o is raised until the engine's result. A confirmed result (STATUS 2) of a job with
//   HO_EN and valid start values raises the handover request (template TPL, the job's band and
//   code fields with the peak group's memory slot and LFSR 2 fields, the result's start
//   values); the answer gives STATUS 3 (channel, generation) or 4. Sends the record of
//   8 + ceil(S / 2) beats on ring 1 with JOB_DONE (JOB_ERR for 4 to 7); the entry is DONE.
// Latency: start to job_valid_o 17 cycles (15 RAM reads, one cycle of read latency, one to
//   finish the capture); result to handover request 1 cycle; answer to the first record
//   beat 1 cycle; record 8 + ceil(S / 2) consecutive cycles; without a handover the first
//   beat follows the result by 1 cycle; an abort before the engine took the job: first beat
//   5 cycles after the request.
// Handshakes: job_valid_o / job_ready_i (job_o held until taken); res_valid_i valid only;
//   ho_valid_o / ho_ready_i (ho_o held until taken), ho_rsp_i valid only (in or after the
//   acceptance cycle); rec_o valid only; abort_o a level. The RAM read port is this module's
//   whenever rd_en_o is high (the register block reads in the other cycles).
module acg_jobq_run #(
    parameter  int unsigned D        = 16,
    parameter  int unsigned S        = 16,
    parameter  type         job_t    = acg_pkg::acg_acq_job_t,
    parameter  type         res_t    = acg_pkg::acg_acq_res_t,
    parameter  type         ho_req_t = acg_pkg::acg_ho_req_t,
    parameter  type         ho_rsp_t = acg_pkg::acg_ho_rsp_t,
    localparam int unsigned IW       = $clog2(D),
    localparam int unsigned AW       = IW + acg_jobq_pkg::WORD_IDX_W
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Selection (tree result and its freshness), start conditions
    input  logic                            sel_valid_i,
    input  logic                   [IW-1:0] sel_idx_i,
    input  logic                            fresh_i,
    input  logic                            quiesce_i,
    input  logic                            hold_i,
    // Entry table: start and done
    output logic                            start_o,
    output logic                   [IW-1:0] start_idx_o,
    output logic                            done_o,
    output logic                   [IW-1:0] done_idx_o,
    output logic                   [   3:0] done_status_o,
    // Descriptor RAM read port (data one cycle after rd_en_o)
    output logic                            rd_en_o,
    output logic                   [AW-1:0] rd_addr_o,
    input  logic                   [  31:0] rd_data_i,
    // Host abort request (register block)
    input  logic                            abort_req_i,
    input  logic                   [IW-1:0] abort_idx_i,
    // Acquisition engine
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output job_t                            job_o,
    output logic                            abort_o,
    input  logic                            res_valid_i,
    input  res_t                            res_i,
    // Handover (channel unit)
    output logic                            ho_valid_o,
    input  logic                            ho_ready_i,
    output ho_req_t                         ho_o,
    input  ho_rsp_t                         ho_rsp_i,
    // Result record (DMA ring 1) and events
    output acg_pkg::acg_rec_beat_t          rec_o,
    output logic                            job_done_evt_o,
    output logic                            job_err_evt_o,
    // Status and measurements
    output logic                            busy_o,
    output logic                   [IW-1:0] entry_o,
    output logic                   [   7:0] job_id_o,
    output logic                            abort_pend_o,
    output logic                            ho_wait_o,
    output logic                            ho_done_o,
    output logic                            ho_ok_o,
    output logic                   [  15:0] ho_raise_lat_o,
    output logic                   [  15:0] ho_acc_lat_o
);

  import acg_pkg::*;
  import acg_jobq_pkg::*;

  typedef enum logic [3:0] {
    R_IDLE   = 4'd0,
    R_READ   = 4'd1,   // RAM reads of words 0 .. 14
    R_LAST   = 4'd2,   // capture of word 14
    R_JOB    = 4'd3,   // job offered to the engine
    R_ENG    = 4'd4,   // engine running
    R_HO     = 4'd5,   // handover request raised
    R_HO_RSP = 4'd6,   // handover accepted, answer pending
    R_REC    = 4'd7,   // record beats
    R_ABT_LO = 4'd8,   // aborted before the engine: read of START_LO for the record
    R_ABT_HI = 4'd9,   // read of START_HI
    R_ABT_C  = 4'd10,  // capture of START_HI
    R_ABT    = 4'd11   // STATUS 5 result of the aborted job
  } run_st_e;

  run_st_e                  st_q;
  run_st_e                  st_d;
  logic    [        IW-1:0] entry_q;
  logic    [WORD_IDX_W-1:0] rd_word_q;
  logic                     cap_vld_q;
  logic    [WORD_IDX_W-1:0] cap_word_q;
  job_t                     job_q;
  logic    [           7:0] job_id_q;
  logic                     ho_en_q;
  logic    [           1:0] tpl_q;
  logic                     abort_q;
  res_t                     res_q;
  logic    [           3:0] status_q;
  logic    [ CHAN_ID_W-1:0] ho_chan_q;
  logic    [     GEN_W-1:0] ho_gen_q;
  logic    [REC_BEAT_W-1:0] beat_q;
  logic    [          15:0] lat_q;
  logic                     ho_first_q;
  logic                     start;
  logic                     abort_hit;
  logic                     abort_early;
  logic                     res_take;
  logic                     ho_need;
  logic                     ho_ans;
  logic                     rec_last;
  logic    [DMA_BEAT_W-1:0] beat_data;

  // ------------------------------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------------------------------
  assign start = (st_q == R_IDLE) && sel_valid_i && fresh_i && !quiesce_i && !hold_i;
  // A host abort of the running entry; in the start cycle the entry is the one being started.
  assign abort_hit = abort_req_i && (((st_q == R_IDLE) && start && (abort_idx_i == sel_idx_i)) ||
      ((st_q != R_IDLE) && (abort_idx_i == entry_q)));
  // Before the engine has taken the job (read-out or offer): the job ends in the queue. The
  // offer is withdrawn in the abort's cycle, so the engine never takes an aborted job.
  assign abort_early = ((st_q == R_READ) || (st_q == R_LAST) || (st_q == R_JOB)) &&
      (abort_hit || abort_q);
  assign res_take = (st_q == R_ENG) && res_valid_i;
  // Handover only for a confirmed peak of a job with HO_EN and valid start values.
  assign ho_need = (res_i.status == ACQ_ST_CONFIRMED) && ho_en_q && res_i.ho_valid;
  // The channel unit's answer: in the acceptance cycle or later.
  assign ho_ans = (((st_q == R_HO) && ho_ready_i) || (st_q == R_HO_RSP)) && ho_rsp_i.valid;
  assign rec_last = (st_q == R_REC) && (beat_q == REC_BEAT_W'(rec_beats(S) - 1));

  always_comb begin : p_next
    st_d = st_q;
    case (st_q)
      R_IDLE: begin
        if (start) begin
          st_d = R_READ;
        end
      end
      R_READ: begin
        if (abort_early) begin
          st_d = R_ABT_LO;
        end else if (rd_word_q == 4'(RD_WORDS - 1)) begin
          st_d = R_LAST;
        end
      end
      R_LAST:   st_d = abort_early ? R_ABT_LO : R_JOB;
      R_JOB: begin
        if (abort_early) begin
          st_d = R_ABT_LO;
        end else if (job_ready_i) begin
          st_d = R_ENG;
        end
      end
      R_ABT_LO: st_d = R_ABT_HI;
      R_ABT_HI: st_d = R_ABT_C;
      R_ABT_C:  st_d = R_ABT;
      R_ABT:    st_d = R_REC;
      R_ENG: begin
        if (res_valid_i) begin
          st_d = ho_need ? R_HO : R_REC;
        end
      end
      R_HO: begin
        if (ho_ready_i) begin
          st_d = ho_rsp_i.valid ? R_REC : R_HO_RSP;
        end
      end
      R_HO_RSP: begin
        if (ho_rsp_i.valid) begin
          st_d = R_REC;
        end
      end
      R_REC: begin
        if (rec_last) begin
          st_d = R_IDLE;
        end
      end
      default:  st_d = R_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= R_IDLE;
    end else begin
      st_q <= st_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (start) begin
      entry_q <= sel_idx_i;
    end
  end

  // Abort: a host abort of this entry from its start cycle to the engine's result. Raised in
  // the start cycle it makes the first read cycle (the CTRL word, for JOB_ID) the only one;
  // during the engine's job it is held to the engine until the result; it falls with the
  // record of an aborted job or with the engine's result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else if (((st_q == R_IDLE) && !start) || res_take || (st_q == R_REC)) begin
      abort_q <= 1'b0;
    end else if (abort_hit && ((st_q == R_IDLE) || (st_q == R_READ) || (st_q == R_LAST) ||
                               (st_q == R_JOB) || (st_q == R_ENG))) begin
      abort_q <= 1'b1;
    end
  end

  assign abort_o = abort_q && (st_q == R_ENG);

  // ------------------------------------------------------------------------------------------
  // Descriptor read-out
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_word_q  <= '0;
      cap_vld_q  <= 1'b0;
      cap_word_q <= '0;
    end else begin
      cap_vld_q <= rd_en_o;
      if (rd_en_o) begin
        cap_word_q <= rd_addr_o[WORD_IDX_W-1:0];
      end
      if (st_q == R_READ) begin
        rd_word_q <= rd_word_q + WORD_IDX_W'(1);
      end else begin
        rd_word_q <= '0;
      end
    end
  end

  // An aborted job reads only its START words again (for the record's START_SIDX), whatever
  // the read-out had reached.
  logic [WORD_IDX_W-1:0] rd_word;

  assign rd_word = (st_q == R_ABT_LO) ? W_START_LO : ((st_q == R_ABT_HI) ? W_START_HI : rd_word_q);
  assign rd_en_o = (st_q == R_READ) || (st_q == R_ABT_LO) || (st_q == R_ABT_HI);
  assign rd_addr_o = {entry_q, rd_word};

  // The running job's identifier as the host reads it (JQ_STATUS.JOB_ID): reset, unlike the
  // datapath copy in job_q, because the register reads 0 after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_id_q <= '0;
    end else if (cap_vld_q && (cap_word_q == W_CTRL)) begin
      job_id_q <= rd_data_i[CTRL_JOB_ID+:8];
    end
  end

  // Word w of the descriptor into the job fields (descriptor table of the job queue chapter).
  always_ff @(posedge clk_i) begin
    if (cap_vld_q) begin
      case (cap_word_q)
        W_CTRL: begin
          ho_en_q         <= rd_data_i[CTRL_HO_EN];
          tpl_q           <= rd_data_i[CTRL_TPL+:2];
          job_q.map_dump  <= rd_data_i[CTRL_MAP_DUMP];
          job_q.verify_en <= rd_data_i[CTRL_VERIFY_EN];
          job_q.band      <= rd_data_i[CTRL_BAND+:PORT_ID_W];
          job_q.log2_spc  <= rd_data_i[CTRL_LOG2_SPC+:2];
          job_q.group     <= rd_data_i[CTRL_GROUP+:3];
          job_q.job_id    <= rd_data_i[CTRL_JOB_ID+:8];
        end
        W_CODE_CFG: begin
          job_q.code_src <= rd_data_i[0];
          job_q.boc_en   <= rd_data_i[1];
          job_q.mem_slot <= rd_data_i[7:2];
          job_q.code_len <= rd_data_i[8+:CODE_IDX_W];
        end
        W_L1_TAPS: begin
          job_q.l1_fb  <= rd_data_i[13:0];
          job_q.l1_out <= rd_data_i[29:16];
        end
        W_L1_INIT: begin
          job_q.l1_init  <= rd_data_i[13:0];
          job_q.l1_short <= rd_data_i[29:16];
        end
        W_L2_TAPS: begin
          job_q.l2_fb  <= rd_data_i[13:0];
          job_q.l2_out <= rd_data_i[29:16];
        end
        W_L2_INIT: begin
          job_q.l2_init  <= rd_data_i[13:0];
          job_q.l2_short <= rd_data_i[29:16];
        end
        W_PHASE: begin
          job_q.phase_start <= rd_data_i[15:0];
          job_q.phase_count <= rd_data_i[31:16];
        end
        W_DOP_CENTRE: job_q.dop_centre <= rd_data_i;
        W_DOP_STEP:   job_q.dop_step <= rd_data_i;
        W_DWELL: begin
          job_q.coh        <= rd_data_i[7:0];
          job_q.noncoh     <= rd_data_i[23:8];
          job_q.dop_passes <= rd_data_i[31:24];
        end
        W_START_LO:   job_q.start_sidx[31:0] <= rd_data_i;
        W_START_HI: begin
          job_q.start_sidx[SIDX_W-1:32] <= rd_data_i[SIDX_W-33:0];
          // START all ones: the engine starts at the writer's index.
          job_q.start_now <= (job_q.start_sidx[31:0] == '1) && (rd_data_i[SIDX_W-33:0] == '1);
        end
        W_THRESH: begin
          job_q.det_thr  <= rd_data_i[15:0];
          job_q.conf_thr <= rd_data_i[31:16];
        end
        W_CODE_STEP:  job_q.code_step <= rd_data_i;
        W_ACQ_CFG: begin
          job_q.rq_shift  <= rd_data_i[3:0];
          job_q.sec_en    <= rd_data_i[4];
          job_q.sec_len   <= rd_data_i[11:5];
          job_q.sec_start <= rd_data_i[18:12];
        end
        default:      ;
      endcase
    end
  end

  assign job_valid_o = (st_q == R_JOB) && !abort_hit;
  assign job_o       = job_q;

  // ------------------------------------------------------------------------------------------
  // Result and handover
  // ------------------------------------------------------------------------------------------
  // An abort before the engine took the job gives a result of STATUS 5 with the descriptor's
  // START and every other field 0: no sample was read and no cycle counted.
  always_ff @(posedge clk_i) begin
    if (res_take) begin
      res_q <= res_i;
    end else if (st_q == R_ABT) begin
      res_q            <= '0;
      res_q.status     <= ACQ_ST_ABORTED;
      res_q.start_sidx <= job_q.start_sidx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q  <= '0;
      ho_chan_q <= '0;
      ho_gen_q  <= '0;
    end else if (res_take) begin
      status_q  <= res_i.status;
      ho_chan_q <= '0;
      ho_gen_q  <= '0;
    end else if (st_q == R_ABT) begin
      status_q  <= ACQ_ST_ABORTED;
      ho_chan_q <= '0;
      ho_gen_q  <= '0;
    end else if (ho_ans) begin
      status_q  <= ho_rsp_i.ok ? ACQ_ST_HANDED : ACQ_ST_HO_FAIL;
      ho_chan_q <= ho_rsp_i.ok ? ho_rsp_i.chan : '0;
      ho_gen_q  <= ho_rsp_i.ok ? ho_rsp_i.gen : '0;
    end
  end

  always_comb begin : p_ho
    ho_o           = '0;
    ho_o.job_id    = job_q.job_id;
    ho_o.tpl       = tpl_q;
    ho_o.band      = job_q.band;
    ho_o.start     = res_q.ho_sidx;
    ho_o.cp_frac   = res_q.ho_cp_frac;
    ho_o.car_fw    = res_q.ho_fw;
    ho_o.code_step = res_q.ho_step;
    ho_o.code_src  = job_q.code_src;
    ho_o.boc_en    = job_q.boc_en;
    ho_o.mem_slot  = res_q.ho_mem_slot;
    ho_o.code_len  = job_q.code_len;
    ho_o.l1_fb     = job_q.l1_fb;
    ho_o.l1_out    = job_q.l1_out;
    ho_o.l1_init   = job_q.l1_init;
    ho_o.l1_short  = job_q.l1_short;
    ho_o.l2_fb     = job_q.l2_fb;
    ho_o.l2_out    = res_q.ho_l2_out;
    ho_o.l2_init   = res_q.ho_l2_init;
    ho_o.l2_short  = job_q.l2_short;
  end

  assign ho_valid_o = (st_q == R_HO);

  // Handover latency: cycles from the engine's result (cycle 0) to the request (raise) and to
  // its acceptance, saturating.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_q          <= '0;
      ho_first_q     <= 1'b0;
      ho_raise_lat_o <= '0;
      ho_acc_lat_o   <= '0;
    end else begin
      if (res_take) begin
        lat_q      <= 16'd1;
        ho_first_q <= 1'b1;
      end else if (lat_q != '1) begin
        lat_q <= lat_q + 16'd1;
      end
      if (st_q == R_HO) begin
        ho_first_q <= 1'b0;
        if (ho_first_q) begin
          ho_raise_lat_o <= lat_q;
        end
        if (ho_ready_i) begin
          ho_acc_lat_o <= lat_q;
        end
      end
    end
  end

  assign ho_done_o = ho_ans;
  assign ho_ok_o   = ho_rsp_i.ok;

  // ------------------------------------------------------------------------------------------
  // Record
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (st_q == R_REC) begin
      beat_q <= beat_q + 1'b1;
    end else begin
      beat_q <= '0;
    end
  end

  acg_jobq_rec #(
      .S    (S),
      .res_t(res_t)
  ) u_rec (
      .res_i    (res_q),
      .job_id_i (job_q.job_id),
      .status_i (status_q),
      .ho_chan_i(ho_chan_q),
      .ho_gen_i (ho_gen_q),
      .beat_i   (beat_q),
      .data_o   (beat_data)
  );

  always_comb begin : p_rec
    rec_o       = '0;
    rec_o.valid = (st_q == R_REC);
    rec_o.last  = rec_last;
    rec_o.data  = (st_q == R_REC) ? beat_data : '0;
  end

  assign job_done_evt_o = rec_last;
  // Statuses 4 to 7: handover failed, aborted, overrun, descriptor error.
  assign job_err_evt_o  = rec_last && (status_q[3:2] == 2'b01);

  assign done_o         = rec_last;
  assign done_idx_o     = entry_q;
  assign done_status_o  = status_q;
  assign start_o        = start;
  assign start_idx_o    = sel_idx_i;

  assign busy_o         = (st_q != R_IDLE);
  assign entry_o        = entry_q;
  assign job_id_o       = job_id_q;
  assign abort_pend_o   = abort_q;
  assign ho_wait_o      = (st_q == R_HO) || (st_q == R_HO_RSP);

  // Fields of the handover answer used only through ho_ans; the result's valid bit repeats
  // res_valid_i.
  logic unused_rsp;
  assign unused_rsp = ^{ho_rsp_i.job_id, res_i.valid};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The offer is withdrawn only by an abort of the job.
  a_job_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (job_valid_o && !job_ready_i) |=> ((job_valid_o || abort_hit) && $stable(
      job_o
  )))
  else $error("acg_jobq_run: job withdrawn or changed before it was taken");

  a_abort_no_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_early |-> !job_valid_o)
  else $error("acg_jobq_run: aborted job offered to the engine");

  a_abort_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_early |=> (st_q == R_ABT_LO))
  else $error("acg_jobq_run: read-out continued after an abort");

  a_abort_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_en_o && (st_q != R_READ)) |->
      ((rd_addr_o[WORD_IDX_W-1:0] == W_START_LO) || (rd_addr_o[WORD_IDX_W-1:0] == W_START_HI)))
  else $error("acg_jobq_run: descriptor read after an abort other than the START words");

  a_abort_first_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_en_o && abort_q && (st_q == R_READ)) |-> (rd_word_q == W_CTRL))
  else $error("acg_jobq_run: descriptor read after an abort in the start cycle");

  a_abort_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_q == R_ABT) |=> ((st_q == R_REC) && (status_q == 4'(ACQ_ST_ABORTED))))
  else $error("acg_jobq_run: aborted job without its STATUS 5 record");

  a_abort_engine_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((st_q == R_ABT_LO) || (st_q == R_ABT_HI) || (st_q == R_ABT_C) || (st_q == R_ABT)) |->
      (!abort_o && !job_valid_o))
  else $error("acg_jobq_run: engine abort raised for a job the engine never took");

  a_ho_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ho_valid_o && !ho_ready_i) |=> (ho_valid_o && $stable(
      ho_o
  )))
  else $error("acg_jobq_run: handover request withdrawn or changed before it was taken");

  a_res_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> (st_q == R_ENG))
  else $error("acg_jobq_run: engine result without a running job");

  a_res_valid_field :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |-> res_i.valid)
  else $error("acg_jobq_run: result valid bit differs from res_valid_i");

  a_res_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i |->
      ((res_i.status != ACQ_ST_HANDED) && (res_i.status != ACQ_ST_HO_FAIL)))
  else $error("acg_jobq_run: engine result with a handover status");

  a_ho_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ho_rsp_i.valid |->
      (((st_q == R_HO) && ho_ready_i) || (st_q == R_HO_RSP)))
  else $error("acg_jobq_run: handover answer without an accepted request");

  a_ho_rsp_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ho_ans |->
      (ho_rsp_i.job_id == job_q.job_id))
  else $error("acg_jobq_run: handover answer for another job");

  a_ho_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ho_valid_o && ho_first_q) |->
      (lat_q <= 16'd4))
  else $error("acg_jobq_run: handover request later than 4 cycles after the result");

  a_rd_only_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_en_o |-> (32'(rd_addr_o[WORD_IDX_W-1:0]) < RD_WORDS))
  else $error("acg_jobq_run: descriptor read beyond word 14");

  a_rec_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rec_o.valid && !rec_o.last) |=>
      rec_o.valid)
  else $error("acg_jobq_run: gap inside a result record");

  // Cover points
  cp_handover_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ho_ans && ho_rsp_i.ok);

  cp_handover_no_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ho_ans && !ho_rsp_i.ok);

  cp_jobq_abort_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_o);

  cp_jobq_abort_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_early && (st_q == R_READ));

  cp_jobq_abort_offer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_early && (st_q == R_JOB));
`endif

endmodule
