// acg_trk_iter: iterative form of the tracking-loop engine's datapath (CFG.dp_iter[DPI_TRK]).
// Function: replaces the pipelined discriminators, filters and output stage of acg_trk with one
//   fixed micro-sequence per message (acg_trk_pkg::iter_step, k = 0 .. 194 cycles after the
//   issue) on shared units: acg_trk_iter_disc (negation unit, leading-zero count, shifters,
//   iterative CORDIC and divider) and acg_trk_iter_alu (one multiplier, one shifter, one
//   adder). A message may issue every ITER_P = 96 cycles (the frame counter at 0) or once
//   IK_DONE = 195 cycles have passed since the previous issue; the steps of messages issued 96
//   and 192 cycles apart never use one unit in the same cycle (checked at elaboration), so up
//   to three messages overlap. Per-message fields live in the slot RAMs of the pipelined form
//   (acg_trk_slots, read and written once per message in issue order) and in a discriminator
//   word register set written at issue.
// Latency (k after the issue): lock request 71, lock response 167, NCO write-back and loop
//   state write 187, record beats 187 .. 194.
// Handshakes: issue_o takes the fetch when fetch_ready_i; lock_req_o, nco_wb_o, rec_o valid
//   only; lock_rsp_i valid only, exactly LOCK_LAT cycles after each request (checked when
//   LOCK_PRESENT).
module acg_trk_iter #(
    parameter  acg_pkg::acg_cfg_t CFG          = acg_pkg::ACG_CFG_SMALL,
    parameter  bit                LOCK_PRESENT = 1'b1,
    parameter  type               lock_req_t   = acg_pkg::acg_lock_req_t,
    parameter  type               lock_rsp_t   = acg_pkg::acg_lock_rsp_t,
    parameter  type               nco_wb_t     = acg_pkg::acg_nco_wb_t,
    parameter  type               rec_beat_t   = acg_pkg::acg_rec_beat_t,
    localparam int unsigned       NF           = CFG.num_fingers,
    localparam int unsigned       CH_W         = $clog2(CFG.num_chan)
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Free-running cycle count
    input  logic                            [     31:0] cycle_i,
    // Issue: a complete fetch and its slot words (the issue stage of acg_trk)
    input  logic                                        fetch_ready_i,
    output logic                                        issue_o,
    input  acg_trk_pkg::acg_trk_slot_filt_t             filt_i,
    input  acg_trk_pkg::acg_trk_slot_code_t             code_i,
    input  acg_trk_pkg::acg_trk_slot_out_t              out_i,
    input  logic                            [NF*64-1:0] acc_i,
    input  acg_trk_pkg::acg_trk_disc_word_t             disc_i,
    // Lock unit
    output lock_req_t                                   lock_req_o,
    input  lock_rsp_t                                   lock_rsp_i,
    // NCO write-back (valid only)
    output nco_wb_t                                     nco_wb_o,
    // Loop state RAM write port
    output logic                                        st_wr_en_o,
    output logic                            [ CH_W-1:0] st_wr_addr_o,
    output acg_trk_pkg::acg_trk_state_t                 st_wr_data_o,
    // Epoch records (valid only)
    output rec_beat_t                                   rec_o,
    // Status: acceptance-to-write-back latency, record end, a message in flight
    output logic                                        lat_valid_o,
    output logic                            [     31:0] lat_o,
    output logic                                        rec_done_o,
    output logic                                        busy_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned NCH = CFG.num_chan;
  localparam int unsigned F_W = $clog2(ITER_P);
  localparam int unsigned SINCE_W = 8;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam logic [7:0] REC_TYPE = 8'h01;
  localparam logic [3:0] REC_LEN_M1 = 4'd7;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_trk_iter: invalid configuration");
  end
  // The micro-sequence is a modulo-ITER_P schedule: steps ITER_P apart share no unit.
  if (!iter_sched_ok()) begin : g_sched_check
    $error("acg_trk_iter: two steps ITER_P apart use one unit");
  end
  // Worst case, every channel closing in one cycle: NCH x ITER_P + ITER_FIX_LAT cycles from
  // the epoch close to the last write-back.
  if ((NCH * ITER_P + ITER_FIX_LAT) > DP_ITER_BOUND) begin : g_bound_check
    $error(
        "acg_trk_iter: %0d channels x %0d cycles + %0d exceed DP_ITER_BOUND (%0d)",
        NCH,
        ITER_P,
        ITER_FIX_LAT,
        DP_ITER_BOUND
    );
  end
  if ((IK_DONE >= (1 << SINCE_W)) || (IK_DONE > ITER_AGES * ITER_P)) begin : g_age_check
    $error("acg_trk_iter: the micro-sequence is longer than the tracked ages");
  end
  // Three messages overlap: at least three slots (acg_trk_slots holds min(NCH, 20)).
  if (NCH < ITER_AGES) begin : g_slot_check
    $error("acg_trk_iter: at least three channels are needed");
  end

  // ------------------------------------------------------------------------------------------
  // Issue rule and frame: f_q = k mod ITER_P of the messages in flight, age_q[a] a message
  // issued a frames before the current one (k = f_q + a ITER_P), since_q cycles since the last
  // issue (saturating).
  // ------------------------------------------------------------------------------------------
  logic          [      F_W-1:0] f_q;
  logic          [      F_W-1:0] f_d;
  logic          [ITER_AGES-1:0] age_q;
  logic          [ITER_AGES-1:0] age_d;
  logic          [  SINCE_W-1:0] since_q;
  logic                          slot_free;
  logic                          grid;
  logic                          issue;
  acg_trk_step_t                 step_d;
  acg_trk_step_t                 step_q;

  assign grid    = (f_q == '0);
  assign issue   = fetch_ready_i && slot_free && (grid || (since_q >= SINCE_W'(IK_DONE)));
  assign issue_o = issue;

  always_comb begin
    f_d   = (f_q == F_W'(ITER_P - 1)) ? '0 : f_q + 1'b1;
    age_d = (f_q == F_W'(ITER_P - 1)) ? {age_q[ITER_AGES-2:0], 1'b0} : age_q;
    if (issue) begin
      f_d   = F_W'(1);
      // At a frame start the older messages go on; otherwise all of them are done.
      age_d = grid ? {age_q[ITER_AGES-1:1], 1'b1} : ITER_AGES'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_q     <= '0;
      age_q   <= '0;
      since_q <= SINCE_MAX;
    end else begin
      f_q     <= f_d;
      age_q   <= age_d;
      since_q <= issue ? SINCE_W'(1) : ((since_q == SINCE_MAX) ? since_q : since_q + 1'b1);
    end
  end

  // Step decode for the next cycle: the union of the steps of the messages in flight (at most
  // one operation per unit, by the schedule check).
  acg_trk_step_t step_at[IK_DONE];

  for (genvar k = 0; k < IK_DONE; k++) begin : g_step
    localparam acg_trk_step_t STEP = iter_step(k);
    assign step_at[k] = ((f_d == F_W'(k % ITER_P)) && age_d[k/ITER_P]) ? STEP : '0;
  end

  always_comb begin
    step_d = '0;
    for (int unsigned k = 1; k < IK_DONE; k++) begin
      step_d = acg_trk_step_t'(step_d | step_at[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  assign busy_o = (since_q < SINCE_W'(IK_DONE));

  // ------------------------------------------------------------------------------------------
  // Per-message storage: the slot RAMs (issue order) and the discriminator word
  // ------------------------------------------------------------------------------------------
  acg_trk_slot_filt_t slot_filt;
  acg_trk_slot_code_t slot_code;
  acg_trk_slot_out_t  slot_out;
  acg_trk_slot_acc_t  slot_acc;
  acg_trk_slot_cf_t   slot_cf;
  acg_trk_slot_cd_t   slot_cd;
  acg_trk_slot_cf_t   cf_wr_data;
  acg_trk_slot_cd_t   cd_wr_data;
  acg_trk_disc_word_t disc_q;

  acg_trk_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (issue),
      .slot_free_o(slot_free),
      .filt_i     (filt_i),
      .code_i     (code_i),
      .out_i      (out_i),
      .acc_i      (acc_i),
      .cf_wr_i    (step_q.cf_wr),
      .cf_i       (cf_wr_data),
      .cd_wr_i    (step_q.cd_wr),
      .cd_i       (cd_wr_data),
      .filt_rd_i  (step_q.filt_rd),
      .code_rd_i  (step_q.code_rd),
      .out_rd_i   (step_q.out_rd),
      .acc_rd_i   (step_q.acc_rd),
      .filt_o     (slot_filt),
      .code_o     (slot_code),
      .out_o      (slot_out),
      .acc_o      (slot_acc),
      .cf_o       (slot_cf),
      .cd_o       (slot_cd)
  );

  // The discriminator word is used from k = 2 to 75, so one register set serves messages
  // ITER_P apart.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      disc_q <= disc_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Discriminators and the shared arithmetic
  // ------------------------------------------------------------------------------------------
  logic signed [15:0] e_p;
  logic signed [15:0] e_f;
  logic               fll_valid;
  logic signed [16:0] d;
  logic signed [16:0] dd;
  logic signed [10:0] fa;
  logic signed [10:0] fb;
  logic signed [10:0] fc;
  logic signed [10:0] fd;
  logic        [25:0] me;
  logic        [25:0] ml;
  logic signed [35:0] acc_hi;
  logic        [31:0] acc_lo;
  logic signed [63:0] sat;

  // Result registers
  logic signed [63:0] a_new_q;
  logic signed [63:0] v_mid_q;
  logic signed [31:0] fw_loop_q;
  logic signed [63:0] ci_new_q;
  logic signed [31:0] code_corr_q;
  lock_rsp_t          rsp_q;
  logic signed [31:0] fl_q;
  logic signed [31:0] fw_next_q;
  logic signed [32:0] fd_q;
  logic signed [63:0] v_new_q;
  logic signed [29:0] caid_q;
  logic        [31:0] cs_next_q;
  logic        [31:0] lat_q;

  acg_trk_iter_disc u_disc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .step_i     (step_q),
      .dw_i       (disc_q),
      .acc_hi_i   (acc_hi),
      .e_p_o      (e_p),
      .e_f_o      (e_f),
      .fll_valid_o(fll_valid),
      .d_o        (d),
      .dd_o       (dd),
      .fa_o       (fa),
      .fb_o       (fb),
      .fc_o       (fc),
      .fd_o       (fd),
      .me_o       (me),
      .ml_o       (ml)
  );

  acg_trk_iter_alu u_alu (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .step_i   (step_q),
      .filt_i   (slot_filt),
      .code_i   (slot_code),
      .out_i    (slot_out),
      .cf_i     (slot_cf),
      .cd_i     (slot_cd),
      .e_p_i    (e_p),
      .e_f_i    (e_f),
      .dd_i     (dd),
      .fa_i     (fa),
      .fb_i     (fb),
      .fc_i     (fc),
      .fd_i     (fd),
      .me_i     (me),
      .ml_i     (ml),
      .a_new_i  (a_new_q),
      .v_mid_i  (v_mid_q),
      .fl_i     (fl_q),
      .fw_next_i(fw_next_q),
      .fd_q_i   (fd_q),
      .caid_i   (caid_q),
      .acc_hi_o (acc_hi),
      .acc_lo_o (acc_lo),
      .sat_o    (sat)
  );

  // ------------------------------------------------------------------------------------------
  // Filter results (carrier: slot_filt flags; code: slot_code flags)
  // ------------------------------------------------------------------------------------------
  logic car_alt;

  // Carrier override without RESUME or OVERRUN: v_mid = sat_32(CARR_FW_HOST - aid) << 32.
  assign car_alt = slot_filt.ovr_carr & ~slot_filt.hold;

  always_ff @(posedge clk_i) begin
    unique case (step_q.rdst)
      RD_CI_NEW: ci_new_q <= sat;
      RD_CORR:   code_corr_q <= slot_code.no_corr ? '0 : sat[63:32];
      RD_A_NEW:  a_new_q <= sat;
      RD_V_MID:  v_mid_q <= car_alt ? {sat[63:32], 32'd0} : sat;
      RD_FW_LOOP: begin
        if (slot_filt.hold) begin
          fw_loop_q <= '0;
        end else if (slot_filt.ovr_carr) begin
          fw_loop_q <= v_mid_q[63:32];
        end else begin
          fw_loop_q <= sat[63:32];
        end
      end
      default:   ;
    endcase
  end

  always_comb begin
    cf_wr_data.a_new     = a_new_q;
    cf_wr_data.v_mid     = v_mid_q;
    cf_wr_data.fw_loop   = fw_loop_q;
    cf_wr_data.e_p       = e_p;
    cf_wr_data.e_f       = e_f;
    cf_wr_data.fll_valid = fll_valid;
    cd_wr_data.d         = d;
    cd_wr_data.ci_new    = ci_new_q;
    cd_wr_data.code_corr = code_corr_q;
    cd_wr_data.i_p       = slot_code.i_p;
    cd_wr_data.q_p       = slot_code.q_p;
  end

  // ------------------------------------------------------------------------------------------
  // Lock request (k = 71): the code slot word and CODE_CORR
  // ------------------------------------------------------------------------------------------
  always_comb begin
    lock_req_o           = '0;
    lock_req_o.valid     = step_q.lock_req;
    lock_req_o.chan      = slot_code.chan;
    lock_req_o.gen       = slot_code.gen;
    lock_req_o.first     = slot_code.first;
    lock_req_o.overrun   = slot_code.overrun;
    lock_req_o.bs_en     = slot_code.bs_en;
    lock_req_o.sc_en     = slot_code.sc_en;
    lock_req_o.fl_en     = slot_code.fl_en;
    lock_req_o.cn0_en    = slot_code.cn0_en;
    lock_req_o.sym_en    = slot_code.sym_en;
    lock_req_o.i_p       = slot_code.i_p;
    lock_req_o.q_p       = slot_code.q_p;
    lock_req_o.code_corr = code_corr_q;
    lock_req_o.sec_len   = slot_code.sec_len;
    lock_req_o.sec_code  = slot_code.sec_code;
    lock_req_o.sec_idx   = slot_code.sec_idx;
    lock_req_o.prof      = slot_code.prof;
  end

  // ------------------------------------------------------------------------------------------
  // Join (k = 167) and write-back arithmetic (output slot word flags)
  // ------------------------------------------------------------------------------------------
  logic        hold_wb;
  logic        normal_wb;
  logic [31:0] cs_clamp;

  assign hold_wb   = slot_out.resume | slot_out.overrun;
  assign normal_wb = ~hold_wb;

  // FL_CORR applies only with a false-lock event, not under override, not without an update.
  always_ff @(posedge clk_i) begin
    if (step_q.rsp_join) begin
      rsp_q <= lock_rsp_i.valid ? lock_rsp_i : '0;
      fl_q <= (lock_rsp_i.valid && lock_rsp_i.false_lock && !slot_out.ovr_carr && normal_wb) ?
          lock_rsp_i.fl_corr : '0;
    end
  end

  always_comb begin
    if (acc_hi < 36'sd1) begin
      cs_clamp = 32'd1;
    end else if (acc_hi > 36'sh0_FFFF_FFFF) begin
      cs_clamp = 32'hFFFF_FFFF;
    end else begin
      cs_clamp = acc_hi[31:0];
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (step_q.rdst)
      RD_FW_NEXT: begin
        if (slot_out.overrun) begin
          fw_next_q <= '0;
        end else if (slot_out.resume) begin
          fw_next_q <= slot_out.car_fw;
        end else if (slot_out.ovr_carr) begin
          fw_next_q <= slot_out.carr_fw_host;
        end else begin
          fw_next_q <= sat[63:32];
        end
      end
      RD_FD:    fd_q <= acc_hi[32:0];
      // v_mid + (FL_CORR << 32); FL_CORR is 0 under override, RESUME and OVERRUN.
      RD_V_NEW: v_new_q <= sat;
      // (fd x CAR_AID) >>> 28: bits 57 .. 28 of the resolved 64-bit sum
      RD_CAID:  caid_q <= {acc_hi[25:0], acc_lo[31:28]};
      RD_CS_NEXT: begin
        if (slot_out.overrun) begin
          cs_next_q <= '0;
        end else if (slot_out.resume) begin
          cs_next_q <= slot_out.code_step;
        end else if (slot_out.ovr_code) begin
          cs_next_q <= slot_out.code_step_host;
        end else begin
          cs_next_q <= cs_clamp;
        end
        lat_q <= cycle_i + 32'd1 - slot_out.ts;
      end
      default:  ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // NCO write-back and loop state write (k = 187)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    nco_wb_o            = '0;
    nco_wb_o.valid      = step_q.wb;
    nco_wb_o.chan       = slot_out.chan;
    nco_wb_o.gen        = slot_out.gen;
    nco_wb_o.car_fw     = fw_next_q;
    nco_wb_o.code_step  = cs_next_q;
    nco_wb_o.phase_flip = normal_wb && rsp_q.sec_new && rsp_q.sec_neg;
    nco_wb_o.sec_reset  = normal_wb && rsp_q.sec_new;
    nco_wb_o.no_update  = slot_out.overrun;
  end

  assign st_wr_en_o              = step_q.wb && !slot_out.overrun;
  assign st_wr_addr_o            = CH_W'(slot_out.chan);
  assign st_wr_data_o.a          = slot_cf.a_new;
  assign st_wr_data_o.v          = v_new_q;
  assign st_wr_data_o.ci         = slot_cd.ci_new;
  assign st_wr_data_o.prev_i     = slot_cd.i_p;
  assign st_wr_data_o.prev_q     = slot_cd.q_p;
  assign st_wr_data_o.prev_valid = ~slot_out.resume;
  assign lat_valid_o             = step_q.wb;
  assign lat_o                   = lat_q;

  // ------------------------------------------------------------------------------------------
  // Record (formats chapter, epoch record): beat b registered at k = 186 + b, emitted at
  // k = 187 + b. OVERRUN records carry zero loop fields.
  // ------------------------------------------------------------------------------------------
  logic [127:0] beat;
  logic [511:0] acc_flat;
  logic         rec_valid_q;
  logic         rec_last_q;
  logic [127:0] rec_data_q;
  logic         unused_rsp;

  assign acc_flat = slot_acc;

  always_comb begin
    beat = '0;
    unique case (step_q.rec_beat)
      3'd0: begin
        beat[7:0]     = REC_TYPE;
        beat[11:8]    = REC_LEN_M1;
        beat[15:12]   = slot_out.gen;
        beat[22:16]   = slot_out.chan;
        beat[25:24]   = slot_out.band;
        beat[63:32]   = slot_out.epoch_cnt;
        beat[111:64]  = slot_out.tag_sidx;
        beat[125:112] = slot_out.tag_cp_idx;
      end
      3'd1: begin
        beat[31:0]   = slot_out.tag_cp_frac;
        beat[38:32]  = slot_out.tag_sec_idx;
        beat[43:39]  = rsp_q.bit_pos;
        beat[59:44]  = rsp_q.sym_soft;
        beat[95:64]  = slot_out.tag_car_phase;
        beat[127:96] = slot_out.car_fw;
      end
      3'd2: begin
        beat[31:0]    = slot_out.code_step;
        // An OVERRUN record repeats the epoch's own words as CAR_FW_NEXT and CODE_STEP_NEXT.
        beat[63:32]   = slot_out.overrun ? slot_out.car_fw : fw_next_q;
        beat[95:64]   = slot_out.overrun ? slot_out.code_step : cs_next_q;
        beat[111:96]  = slot_out.overrun ? '0 : slot_cf.e_p;
        beat[127:112] = slot_out.overrun ? '0 : slot_cf.e_f;
      end
      3'd3: begin
        beat[16:0]   = slot_out.overrun ? '0 : slot_cd.d;
        beat[17]     = slot_out.resume;
        beat[63:32]  = slot_out.overrun ? '0 : slot_cd.code_corr;
        beat[95:64]  = slot_out.overrun ? '0 : slot_cf.fw_loop;
        beat[111:96] = rsp_q.cn0;
        beat[112]    = slot_out.overrun;
        beat[113]    = slot_out.first;
        beat[114]    = slot_cf.fll_valid && !slot_out.overrun;
        beat[115]    = rsp_q.opt_lock;
        beat[116]    = rsp_q.pess_lock;
        beat[117]    = rsp_q.false_lock;
        beat[118]    = rsp_q.bit_sync;
        beat[119]    = rsp_q.sec_sync;
        beat[120]    = rsp_q.cn0_valid;
        beat[121]    = rsp_q.sym_valid;
        beat[122]    = rsp_q.sym_bit;
        beat[123]    = slot_out.bank;
        beat[124]    = slot_out.ovr_carr | slot_out.ovr_code;
        beat[125]    = slot_out.sat;
        beat[126]    = rsp_q.sec_neg;
        beat[127]    = slot_out.cfg_err;
      end
      default: beat = acc_flat[128*step_q.rec_beat[1:0]+:128];  // beats 4 .. 7
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_last_q  <= 1'b0;
    end else begin
      rec_valid_q <= step_q.rec;
      rec_last_q  <= step_q.rec && (step_q.rec_beat == 3'(REC_BEATS - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q.rec) begin
      rec_data_q <= beat;
    end
  end

  assign rec_o.valid = rec_valid_q;
  assign rec_o.last  = rec_last_q;
  assign rec_o.data  = rec_data_q;
  assign rec_done_o  = rec_valid_q & rec_last_q;
  // The join checks channel and generation on the live response; FL_CORR is taken there.
  assign unused_rsp  = ^{rsp_q.valid, rsp_q.chan, rsp_q.gen, rsp_q.fl_corr, acc_lo[27:0]};

  // Assertions
`ifndef SYNTHESIS
  if (LOCK_PRESENT) begin : g_lock_chk
    a_lock_rsp_at_join :
    assert property (@(posedge clk_i) disable iff (!rst_ni) step_q.rsp_join == lock_rsp_i.valid)
    else $error("acg_trk_iter: lock response not exactly LOCK_LAT cycles after the request");

    a_lock_rsp_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_q.rsp_join |->
        ((lock_rsp_i.chan == slot_out.chan) && (lock_rsp_i.gen == slot_out.gen)))
    else $error("acg_trk_iter: lock response for another channel or generation");
  end

  // Issues on the frame grid (96 or 192 cycles apart) or after the previous message is done.
  a_issue_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> ((since_q == SINCE_W'(ITER_P)) || (since_q == SINCE_W'(2 * ITER_P)) ||
                 (since_q >= SINCE_W'(IK_DONE))))
  else $error("acg_trk_iter: issue off the frame grid while a message is in flight");

  // The latency bound of the iterative form: acceptance to write-back within DP_ITER_BOUND.
  a_latency_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lat_valid_o |-> (lat_o <= 32'(DP_ITER_BOUND)))
  else $error("acg_trk_iter: acceptance to write-back %0d cycles, above DP_ITER_BOUND", lat_o);

  a_cf_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_q.cf_wr && step_q.out_rd))
  else $error("acg_trk_iter: carrier result written and read in one cycle");

  a_no_state_write_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q.wb && slot_out.overrun) |-> !st_wr_en_o)
  else $error("acg_trk_iter: loop state written for an OVERRUN message");

  a_record_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q.rec && (step_q.rec_beat == '0)) |=> nco_wb_o.valid)
  else $error("acg_trk_iter: record beat 0 off the write-back cycle");

  // Cover points
  cp_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue && (since_q == SINCE_W'(ITER_P)));

  cp_three_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &age_q);

  cp_false_lock_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      step_q.add && (step_q.add_b == AB_FL) && (fl_q != '0));

  cp_code_step_clamp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (step_q.rdst == RD_CS_NEXT) && normal_wb && !slot_out.ovr_code &&
      ((acc_hi < 36'sd1) || (acc_hi > 36'sh0_FFFF_FFFF)));
`endif

endmodule
