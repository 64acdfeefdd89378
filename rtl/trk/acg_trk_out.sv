// acg_trk_out: output side of the tracking-loop engine: lock join, NCO words, write-back,
//   loop state write and epoch record.
// Function: joins the lock response (false-lock correction FL_CORR, synchronization actions,
//   lock flags, C/N0, symbol) with the message's filter results: v_new = sat_64(v_mid +
//   (FL_CORR << 32)), FW_next = sat_32(FW_loop + aid + FL_CORR) (CARR_FW_HOST under
//   OVR_CARR, CAR_FW of the epoch for RESUME), carrier-aided code step CODE_STEP_next =
//   clamp(CODE_STEP_NOM + ((FW_next - IF_FW) * CAR_AID >>> 28) + CODE_CORR, 1, 2^32 - 1)
//   (CODE_STEP_HOST under OVR_CODE, CODE_STEP of the epoch for RESUME); sends the NCO
//   write-back, writes the loop state (not for OVERRUN) and emits the 8-beat epoch record.
// Latency: j = 0 .. 13 from join_i (k = 143, lock response): FW_next and v_new at j = 0,
//   fd at 1, aid partial products at 2, their sum at 3 .. 4, CODE_STEP sum at 5, clamp at 6;
//   write-back and state write valid at j = 7 (k = 150); record beats at j = 7 .. 14.
// Handshakes: valid only. out_i, cf_i, cd_i are valid for 8 cycles from join_i, acc_i for
//   8 cycles from j = 10; lock_rsp_i must be valid in the join cycle (LOCK_PRESENT).
module acg_trk_out #(
    parameter  acg_pkg::acg_cfg_t CFG          = acg_pkg::ACG_CFG_MAIN,
    parameter  bit                LOCK_PRESENT = 1'b1,
    parameter  type               lock_rsp_t   = acg_pkg::acg_lock_rsp_t,
    parameter  type               nco_wb_t     = acg_pkg::acg_nco_wb_t,
    parameter  type               rec_beat_t   = acg_pkg::acg_rec_beat_t,
    localparam int unsigned       CH_W         = $clog2(CFG.num_chan)
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Free-running cycle count
    input  logic                           [    31:0] cycle_i,
    // Join of a message (k = 143) with its slot words
    input  logic                                      join_i,
    input  acg_trk_pkg::acg_trk_slot_out_t            out_i,
    input  acg_trk_pkg::acg_trk_slot_cf_t             cf_i,
    input  acg_trk_pkg::acg_trk_slot_cd_t             cd_i,
    input  acg_trk_pkg::acg_trk_slot_acc_t            acc_i,
    // Lock-unit response (valid only)
    input  lock_rsp_t                                 lock_rsp_i,
    // NCO write-back (valid only)
    output nco_wb_t                                   nco_wb_o,
    // Loop state RAM write port
    output logic                                      st_wr_en_o,
    output logic                           [CH_W-1:0] st_wr_addr_o,
    output acg_trk_pkg::acg_trk_state_t               st_wr_data_o,
    // Epoch records (valid only)
    output rec_beat_t                                 rec_o,
    // Status: acceptance-to-write-back latency with the write-back, record end
    output logic                                      lat_valid_o,
    output logic                           [    31:0] lat_o,
    output logic                                      rec_done_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned STEPS = 14;  // j = 0 .. 13
  localparam int unsigned J_WB = 6;  // write-back registered at j = 6, valid at j = 7
  localparam int unsigned J_ACC = 10;  // first finger-sum beat registered
  localparam logic [7:0] REC_TYPE = 8'h01;
  localparam logic [3:0] REC_LEN_M1 = 4'd7;

  logic           [STEPS-1:0] jq;
  logic                       jv             [STEPS];
  logic                       hold;
  logic                       normal;
  logic signed    [     31:0] fl_corr;
  lock_rsp_t                  rsp_q;
  logic signed    [     63:0] v_new_q;
  logic signed    [     31:0] fw_next_q;
  logic signed    [     32:0] fd_q;
  logic signed    [     45:0] pp_lo_q;
  logic signed    [     45:0] pp_hi_q;
  logic                       aid_carry;
  logic           [     27:0] unused_aid_low;
  logic                       aid_carry_q;
  logic signed    [     17:0] pp_lo_top_q;
  logic signed    [     29:0] pp_hi_top_q;
  logic signed    [     29:0] aid_code_q;
  logic signed    [     34:0] cs_sum_q;
  logic           [     31:0] cs_clamp;
  logic           [     31:0] cs_next;
  logic signed    [     32:0] v_hi_sum;
  logic                       wb_valid_q;
  nco_wb_t                    wb_q;
  logic                       st_wr_en_q;
  logic           [ CH_W-1:0] st_wr_addr_q;
  acg_trk_state_t             st_wr_data_q;
  logic           [     31:0] lat_q;
  logic           [    127:0] beat0;
  logic           [    127:0] hb_q           [  1:3];
  logic           [    127:0] beat_hold      [  1:3];
  logic                       rec_valid_q;
  logic                       rec_last_q;
  logic           [    127:0] rec_data_q;
  logic           [      1:0] acc_beat_q;
  logic           [    511:0] acc_flat;
  logic                       unused_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jq <= '0;
    end else begin
      jq <= {jq[STEPS-2:0], join_i};
    end
  end

  always_comb begin
    jv[0] = join_i;
    for (int j = 1; j < STEPS; j++) begin
      jv[j] = jq[j-1];
    end
  end

  assign hold = out_i.resume | out_i.overrun;
  assign normal = ~hold;

  // ------------------------------------------------------------------------------------------
  // j = 0: lock join. FL_CORR applies only with a false-lock event, not under override and
  // not without a filter update.
  // ------------------------------------------------------------------------------------------
  assign fl_corr = (lock_rsp_i.valid && lock_rsp_i.false_lock && !out_i.ovr_carr && normal) ?
      lock_rsp_i.fl_corr : '0;

  // v_mid + (FL_CORR << 32) leaves the low 32 bits unchanged: a 33-bit add, then sat_64.
  assign v_hi_sum = 33'($signed(cf_i.v_mid[63:32])) + 33'(fl_corr);

  always_ff @(posedge clk_i) begin
    if (jv[0]) begin
      rsp_q <= lock_rsp_i.valid ? lock_rsp_i : '0;
      if (out_i.ovr_carr || hold) begin
        v_new_q <= cf_i.v_mid;
      end else if ((v_hi_sum[32:31] != 2'b00) && (v_hi_sum[32:31] != 2'b11)) begin
        v_new_q <= v_hi_sum[32] ? {1'b1, 63'd0} : {1'b0, {63{1'b1}}};
      end else begin
        v_new_q <= {v_hi_sum[31:0], cf_i.v_mid[31:0]};
      end
      if (out_i.overrun) begin
        fw_next_q <= '0;
      end else if (out_i.resume) begin
        fw_next_q <= out_i.car_fw;
      end else if (out_i.ovr_carr) begin
        fw_next_q <= out_i.carr_fw_host;
      end else begin
        fw_next_q <= sat32(34'($signed(cf_i.fw_loop)) + 34'($signed(out_i.aid)) + 34'(fl_corr));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // j = 1 .. 6: carrier aiding of the code loop and CODE_STEP_next.
  //   fd = FW_next - IF_FW (33 bits); aid = (fd * CAR_AID) >>> 28, the 33 x 24 product in
  //   two 33 x 12 halves.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (jv[1]) begin
      fd_q <= 33'(fw_next_q) - 33'($signed(out_i.if_fw));
    end
  end

  always_ff @(posedge clk_i) begin
    if (jv[2]) begin
      pp_lo_q <= 46'(fd_q) * 46'($signed({1'b0, out_i.car_aid[11:0]}));
      pp_hi_q <= 46'(fd_q) * 46'($signed({1'b0, out_i.car_aid[23:12]}));
    end
  end

  // (pp_lo + (pp_hi << 12)) >>> 28: the carry out of bits 27 .. 0 at j = 3, the upper bits
  // with that carry at j = 4.
  assign {aid_carry, unused_aid_low} = 29'(pp_lo_q[27:0]) + 29'({pp_hi_q[15:0], 12'd0});

  always_ff @(posedge clk_i) begin
    if (jv[3]) begin
      aid_carry_q <= aid_carry;
      pp_lo_top_q <= pp_lo_q[45:28];
      pp_hi_top_q <= pp_hi_q[45:16];
    end
  end

  always_ff @(posedge clk_i) begin
    if (jv[4]) begin
      aid_code_q <= 30'(pp_lo_top_q) + pp_hi_top_q + 30'(aid_carry_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (jv[5]) begin
      cs_sum_q <= 35'($signed({1'b0, out_i.code_step_nom})) + 35'(aid_code_q) +
          35'($signed(cd_i.code_corr));
    end
  end

  always_comb begin
    if (cs_sum_q < 35'sd1) begin
      cs_clamp = 32'd1;
    end else if (cs_sum_q > 35'sh0_FFFF_FFFF) begin
      cs_clamp = 32'hFFFF_FFFF;
    end else begin
      cs_clamp = cs_sum_q[31:0];
    end
  end

  always_comb begin
    if (out_i.overrun) begin
      cs_next = '0;
    end else if (out_i.resume) begin
      cs_next = out_i.code_step;
    end else if (out_i.ovr_code) begin
      cs_next = out_i.code_step_host;
    end else begin
      cs_next = cs_clamp;
    end
  end

  // ------------------------------------------------------------------------------------------
  // j = 6: write-back, loop state word, latency; record beats 1 .. 3 held for emission.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      st_wr_en_q <= 1'b0;
    end else begin
      wb_valid_q <= jv[J_WB];
      st_wr_en_q <= jv[J_WB] && !out_i.overrun;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jv[J_WB]) begin
      wb_q.valid              <= 1'b1;  // replaced by wb_valid_q at the port
      wb_q.chan               <= out_i.chan;
      wb_q.gen                <= out_i.gen;
      wb_q.car_fw             <= fw_next_q;
      wb_q.code_step          <= cs_next;
      wb_q.phase_flip         <= normal && rsp_q.sec_new && rsp_q.sec_neg;
      wb_q.sec_reset          <= normal && rsp_q.sec_new;
      wb_q.no_update          <= out_i.overrun;
      st_wr_addr_q            <= CH_W'(out_i.chan);
      st_wr_data_q.a          <= cf_i.a_new;
      st_wr_data_q.v          <= v_new_q;
      st_wr_data_q.ci         <= cd_i.ci_new;
      st_wr_data_q.prev_i     <= cd_i.i_p;
      st_wr_data_q.prev_q     <= cd_i.q_p;
      st_wr_data_q.prev_valid <= ~out_i.resume;
      lat_q                   <= cycle_i + 32'd1 - out_i.ts;
    end
  end

  always_comb begin
    nco_wb_o       = wb_q;
    nco_wb_o.valid = wb_valid_q;
  end

  assign st_wr_en_o   = st_wr_en_q;
  assign st_wr_addr_o = st_wr_addr_q;
  assign st_wr_data_o = st_wr_data_q;
  assign lat_valid_o  = wb_valid_q;
  assign lat_o        = lat_q;

  // Record beats (formats chapter, epoch record). OVERRUN records carry zero loop fields.
  always_comb begin
    beat0          = '0;
    beat0[7:0]     = REC_TYPE;
    beat0[11:8]    = REC_LEN_M1;
    beat0[15:12]   = out_i.gen;
    beat0[22:16]   = out_i.chan;
    beat0[25:24]   = out_i.band;
    beat0[63:32]   = out_i.epoch_cnt;
    beat0[111:64]  = out_i.tag_sidx;
    beat0[125:112] = out_i.tag_cp_idx;
  end

  always_comb begin
    beat_hold[1]          = '0;
    beat_hold[1][31:0]    = out_i.tag_cp_frac;
    beat_hold[1][38:32]   = out_i.tag_sec_idx;
    beat_hold[1][43:39]   = rsp_q.bit_pos;
    beat_hold[1][59:44]   = rsp_q.sym_soft;
    beat_hold[1][95:64]   = out_i.tag_car_phase;
    beat_hold[1][127:96]  = out_i.car_fw;

    beat_hold[2]          = '0;
    beat_hold[2][31:0]    = out_i.code_step;
    // An OVERRUN record repeats the epoch's own words as CAR_FW_NEXT and CODE_STEP_NEXT; its
    // write-back (no_update) carries zeros.
    beat_hold[2][63:32]   = out_i.overrun ? out_i.car_fw : fw_next_q;
    beat_hold[2][95:64]   = out_i.overrun ? out_i.code_step : cs_next;
    beat_hold[2][111:96]  = out_i.overrun ? '0 : cf_i.e_p;
    beat_hold[2][127:112] = out_i.overrun ? '0 : cf_i.e_f;

    beat_hold[3]          = '0;
    beat_hold[3][16:0]    = out_i.overrun ? '0 : cd_i.d;
    beat_hold[3][17]      = out_i.resume;
    beat_hold[3][63:32]   = out_i.overrun ? '0 : cd_i.code_corr;
    beat_hold[3][95:64]   = out_i.overrun ? '0 : cf_i.fw_loop;
    beat_hold[3][111:96]  = rsp_q.cn0;
    beat_hold[3][112]     = out_i.overrun;
    beat_hold[3][113]     = out_i.first;
    beat_hold[3][114]     = cf_i.fll_valid && !out_i.overrun;
    beat_hold[3][115]     = rsp_q.opt_lock;
    beat_hold[3][116]     = rsp_q.pess_lock;
    beat_hold[3][117]     = rsp_q.false_lock;
    beat_hold[3][118]     = rsp_q.bit_sync;
    beat_hold[3][119]     = rsp_q.sec_sync;
    beat_hold[3][120]     = rsp_q.cn0_valid;
    beat_hold[3][121]     = rsp_q.sym_valid;
    beat_hold[3][122]     = rsp_q.sym_bit;
    beat_hold[3][123]     = out_i.bank;
    beat_hold[3][124]     = out_i.ovr_carr | out_i.ovr_code;
    beat_hold[3][125]     = out_i.sat;
    beat_hold[3][126]     = rsp_q.sec_neg;
    beat_hold[3][127]     = out_i.cfg_err;
  end

  always_ff @(posedge clk_i) begin
    if (jv[J_WB]) begin
      for (int b = 1; b <= 3; b++) begin
        hb_q[b] <= beat_hold[b];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Record port: beat 0 registered at j = 6, beats 1 .. 3 at j = 7 .. 9, finger sums
  // (beats 4 .. 7) at j = 10 .. 13; one beat a cycle, last on beat 7.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_last_q  <= 1'b0;
      acc_beat_q  <= '0;
    end else begin
      rec_valid_q <= |{jv[13], jv[12], jv[11], jv[10], jv[9], jv[8], jv[7], jv[6]};
      rec_last_q  <= jv[13];
      if (jv[J_ACC]) begin
        acc_beat_q <= 2'd1;
      end else if (acc_beat_q != 2'd0) begin
        acc_beat_q <= acc_beat_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jv[6]) begin
      rec_data_q <= beat0;
    end else if (jv[7]) begin
      rec_data_q <= hb_q[1];
    end else if (jv[8]) begin
      rec_data_q <= hb_q[2];
    end else if (jv[9]) begin
      rec_data_q <= hb_q[3];
    end else if (jv[10] || (acc_beat_q != 2'd0)) begin
      rec_data_q <= acc_flat[128*acc_beat_q+:128];
    end
  end

  assign acc_flat    = acc_i;
  assign rec_o.valid = rec_valid_q;
  assign rec_o.last  = rec_last_q;
  assign rec_o.data  = rec_data_q;
  // The join checks channel and generation on the live response; FL_CORR is applied there.
  assign unused_rsp  = ^{rsp_q.valid, rsp_q.chan, rsp_q.gen, rsp_q.fl_corr};
  assign rec_done_o  = rec_valid_q & rec_last_q;

  // Assertions
`ifndef SYNTHESIS
  if (LOCK_PRESENT) begin : g_lock_chk
    a_lock_rsp_at_join :
    assert property (@(posedge clk_i) disable iff (!rst_ni) join_i == lock_rsp_i.valid)
    else $error("acg_trk_out: lock response not exactly LOCK_LAT cycles after the request");

    a_lock_rsp_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        join_i |-> ((lock_rsp_i.chan == out_i.chan) && (lock_rsp_i.gen == out_i.gen)))
    else $error("acg_trk_out: lock response for another channel or generation");
  end

  a_join_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) join_i |-> (jq[TRK_II-2:0] == '0))
  else $error("acg_trk_out: joins closer than the initiation interval");

  a_no_state_write_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jv[J_WB] && out_i.overrun |=> !st_wr_en_o)
  else $error("acg_trk_out: loop state written for an OVERRUN message");

  a_last_only_beat7 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.last |-> rec_o.valid)
  else $error("acg_trk_out: record last without valid");

  // Cover points
  cp_false_lock_applied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jv[0] && (fl_corr != '0));

  cp_sec_phase_flip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_q && wb_q.phase_flip);

  cp_code_step_clamp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      jv[6] && normal && !out_i.ovr_code && ((cs_sum_q < 35'sd1) ||
      (cs_sum_q > 35'sh0_FFFF_FFFF)));

  cp_overrun_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jv[J_WB] && out_i.overrun);
`endif

endmodule
