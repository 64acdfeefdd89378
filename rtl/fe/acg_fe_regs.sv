// acg_fe_regs: register file of one front-end port (sample domain).
// Function: decodes the port's 4 KiB range (addr - BASE), holds the static and dynamic
//   registers and the event counters, raises the update request (CMD.APPLY), reads the
//   histogram banks and performs coefficient accesses as read-modify-write of a whole RAM row
//   (the RAM has no write mask); the interference registers are decoded by acg_fe_iregs
//   (sub-decoder port), MON_BIN by a read of the monitor's result RAM. Register rules and the
//   map are those of the front-end chapter of the specification.
// Latency: a register access is answered (ready) in the cycle after the request is first
//   seen; a coefficient access and a MON_BIN read in the third cycle; a CTRL write that
//   enables the port waits until the notch coefficients of the host values are ready. Writes
//   take effect at the edge that ends the cycle in which the request is first seen
//   (coefficients one cycle later).
// Handshakes: register port (acg_pkg protocol): request held until ready, ready one cycle,
//   next request at the earliest in the cycle after ready.
module acg_fe_regs #(
    parameter acg_pkg::acg_cfg_t                           CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter type                                         req_t = acg_pkg::acg_reg_req_t,
    parameter type                                         rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic              [acg_pkg::REG_ADDR_W-1:0] BASE  = 20'h1_0000
) (
    // Clock and reset
    input  logic                                                                     clk_i,
    input  logic                                                                     rst_ni,
    // Register port
    input  req_t                                                                     reg_req_i,
    output rsp_t                                                                     reg_rsp_o,
    // Configuration to the datapath
    output logic                                                                     run_o,
    output acg_fe_pkg::fe_stat_t                                                     stat_o,
    output acg_fe_pkg::fe_dyn_t                                                      dyn_o,
    output logic                                                                     apply_req_o,
    // Update status from the input stage
    input  logic                                                                     apply_take_i,
    input  logic                                                                     apply_busy_i,
    input  logic                      [                       acg_fe_pkg::IDX_W-1:0] apply_idx_i,
    // Events (one-cycle pulses)
    input  logic                                                                     blank_evt_i,
    input  logic                                                                     sat_i_evt_i,
    input  logic                                                                     sat_q_evt_i,
    input  logic                                                                     drop_evt_i,
    input  logic                                                                     word_evt_i,
    // Status
    input  logic                                                                     fifo_full_i,
    // Histograms
    input  acg_fe_pkg::fe_bins_t                                                     hist_in_i,
    input  acg_fe_pkg::fe_bins_t                                                     hist_out_i,
    input  logic                      [                       acg_fe_pkg::CNT_W-1:0] agc_in_cnt_i,
    input  logic                      [                       acg_fe_pkg::CNT_W-1:0] agc_out_cnt_i,
    // Interference register sub-decoder (acg_fe_iregs)
    output logic                      [                       acg_fe_pkg::OFF_W-1:0] sub_off_o,
    output logic                      [                     acg_pkg::REG_DATA_W-1:0] sub_wr_val_o,
    output logic                      [                     acg_pkg::REG_DATA_W-1:0] sub_w1c_o,
    output logic                                                                     sub_wr_go_o,
    output logic                                                                     cmd_clr_o,
    output logic                                                                     cmd_dump_o,
    input  logic                                                                     sub_hit_i,
    input  logic                                                                     sub_ro_i,
    input  logic                      [                     acg_pkg::REG_DATA_W-1:0] sub_rd_val_i,
    input  logic                                                                     sub_wr_err_i,
    input  logic                                                                     start_ready_i,
    input  acg_fe_pkg::fe_ncfg_t                                                     ncfg_i,
    input  acg_fe_pkg::fe_nhost_arr_t                                                notch_i,
    // Monitor result RAM read (MON_BIN)
    output logic                                                                     mon_rd_en_o,
    input  logic                      [                                        28:0] mon_rd_data_i,
    // Coefficient RAM host port
    output logic                                                                     hc_rd_en_o,
    output logic                      [                       acg_fe_pkg::ROW_W-1:0] hc_rd_row_o,
    input  logic                      [CFG.fe_taps_per_phase*acg_fe_pkg::COEF_W-1:0] hc_rd_data_i,
    output logic                                                                     hc_wr_en_o,
    output logic                      [                       acg_fe_pkg::ROW_W-1:0] hc_wr_row_o,
    output logic                      [CFG.fe_taps_per_phase*acg_fe_pkg::COEF_W-1:0] hc_wr_data_o
);

  import acg_fe_pkg::*;

  localparam int unsigned P = CFG.fe_taps_per_phase;
  localparam int unsigned NROW = CFG.fe_max_decim;
  localparam int unsigned DW = acg_pkg::REG_DATA_W;
  localparam int unsigned SW = acg_pkg::REG_STRB_W;
  localparam bit FMT2_ONLY = (CFG.smp_bits == 2);

  if (!acg_pkg::cfg_ok(CFG) || (P > P_MAX) || (NROW > DECIM_LIMIT)) begin : g_cfg_check
    $error("acg_fe_regs: configuration outside the register map");
  end
  if (BASE[OFF_W-1:0] != '0) begin : g_base_check
    $error("acg_fe_regs: BASE must be aligned to 4 KiB");
  end

  typedef enum logic [1:0] {
    ST_IDLE,  // waiting for a request, or the response is on the port
    ST_COEF,  // coefficient row read data available: merge and write back
    ST_MON    // monitor result RAM read data available
  } state_e;

  typedef logic [DW-1:0] word_t;

  state_e                      state_q;
  state_e                      state_d;
  logic                        req_new;
  logic                        in_range;
  logic        [    OFF_W-1:0] off;
  logic                        is_coef;
  logic                        is_hist;
  logic        [    ROW_W-1:0] coef_row;
  logic        [TAP_IDX_W-1:0] coef_tap;
  logic                        coef_ok;
  word_t                       rd_val;
  word_t                       wr_val;
  logic                        hit;
  logic                        ro;
  logic                        wr_err;
  logic                        wr_go;
  logic                        coef_go;
  logic                        mon_go;
  logic                        start_wait;
  word_t                       w1c_mask;
  logic                        resp_valid;
  logic                        resp_mapped;
  word_t                       resp_value;
  logic                        resp_access;
  // Registers
  logic                        en_q;
  logic                        fmt2_q;
  logic                        mix_en_q;
  logic                        blank_en_q;
  logic        [  DECIM_W-1:0] decim_q;
  logic        [  PHASE_W-1:0] freq_q;
  logic        [    THR_W-1:0] thr_q;
  logic        [    EXT_W-1:0] ext_q;
  logic        [    WIN_W-1:0] win_q;
  logic        [   GAIN_W-1:0] gain_q;
  logic        [  SHIFT_W-1:0] shift_q;
  logic        [    AGC_W-1:0] agc_in_win_q;
  logic        [    AGC_W-1:0] agc_out_win_q;
  logic                        apply_pend_q;
  logic                        apply_pend_d;
  logic                        cmd_apply;
  logic                        cmd_clr;
  logic        [    CNT_W-1:0] cnt_blank_q;
  logic        [    CNT_W-1:0] cnt_sat_i_q;
  logic        [    CNT_W-1:0] cnt_sat_q_q;
  logic        [    CNT_W-1:0] cnt_drop_q;
  logic        [    CNT_W-1:0] cnt_word_q;
  // Coefficient read-modify-write
  logic signed [   COEF_W-1:0] coef_old;
  logic        [   COEF_W-1:0] coef_new;

  function automatic word_t byte_merge(word_t old, word_t wdata, logic [SW-1:0] wstrb);
    word_t r;
    for (int unsigned b = 0; b < SW; b++) begin
      r[8*b+:8] = wstrb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  // The requester holds the request through the ready cycle: that cycle starts nothing.
  assign req_new = (state_q == ST_IDLE) & reg_req_i.valid & ~reg_rsp_o.ready;
  assign in_range = (reg_req_i.addr[acg_pkg::REG_ADDR_W-1:OFF_W] ==
                     BASE[acg_pkg::REG_ADDR_W-1:OFF_W]);
  assign off = {reg_req_i.addr[OFF_W-1:2], 2'b00};
  assign is_coef = in_range & (off[OFF_W-1] == FE_COEF[OFF_W-1]);
  assign is_hist = in_range & (off[OFF_W-1:7] == FE_HIST_IN[OFF_W-1:7]);
  assign coef_row = off[OFF_W-2:6];
  assign coef_tap = off[5:2];
  assign coef_ok = (32'(coef_row) < NROW) && (32'(coef_tap) < P);

  // Read value, hit and read-only class of the addressed register (not the coefficients).
  always_comb begin
    rd_val = '0;
    hit    = in_range;
    ro     = 1'b0;
    if (is_hist) begin
      ro = 1'b1;
      rd_val = (off[6] == FE_HIST_OUT[6]) ? word_t'(hist_out_i[off[5:2]]) :
          word_t'(hist_in_i[off[5:2]]);
    end else begin
      unique case (off)
        FE_CTRL:        rd_val = word_t'({blank_en_q, mix_en_q, fmt2_q, en_q});
        FE_CMD:         rd_val = '0;
        FE_STATUS: begin
          ro = 1'b1;
          rd_val = {
            8'd0,
            8'(NROW),
            8'(P),
            4'd0,
            (CFG.smp_bits == 4),
            fifo_full_i,
            apply_pend_q | apply_busy_i,
            en_q
          };
        end
        FE_DECIM:       rd_val = word_t'(decim_q);
        FE_NCO_FREQ:    rd_val = word_t'(freq_q);
        FE_BLANK_THR:   rd_val = word_t'(thr_q);
        FE_BLANK_EXT:   rd_val = word_t'(ext_q);
        FE_BLANK_WIN:   rd_val = word_t'(win_q);
        FE_GAIN:        rd_val = word_t'({shift_q, gain_q});
        FE_APPLY_IDX: begin
          ro     = 1'b1;
          rd_val = word_t'(apply_idx_i);
        end
        FE_AGC_IN_WIN:  rd_val = word_t'(agc_in_win_q);
        FE_AGC_OUT_WIN: rd_val = word_t'(agc_out_win_q);
        FE_AGC_IN_CNT: begin
          ro     = 1'b1;
          rd_val = agc_in_cnt_i;
        end
        FE_AGC_OUT_CNT: begin
          ro     = 1'b1;
          rd_val = agc_out_cnt_i;
        end
        FE_CNT_BLANK: begin
          ro     = 1'b1;
          rd_val = cnt_blank_q;
        end
        FE_CNT_SAT_I: begin
          ro     = 1'b1;
          rd_val = cnt_sat_i_q;
        end
        FE_CNT_SAT_Q: begin
          ro     = 1'b1;
          rd_val = cnt_sat_q_q;
        end
        FE_CNT_DROP: begin
          ro     = 1'b1;
          rd_val = cnt_drop_q;
        end
        FE_CNT_WORD: begin
          ro     = 1'b1;
          rd_val = cnt_word_q;
        end
        default: begin
          hit    = sub_hit_i;
          ro     = sub_ro_i;
          rd_val = sub_rd_val_i;
        end
      endcase
    end
  end

  // Written value (byte merge with the read value) and write errors: static registers while
  // running, fields outside their range.
  assign wr_val = byte_merge(rd_val, reg_req_i.wdata, reg_req_i.wstrb);

  always_comb begin
    wr_err = 1'b0;
    unique case (off)
      FE_DECIM: begin
        wr_err = en_q || (wr_val < DECIM_MIN) || (wr_val > NROW);
      end
      FE_BLANK_WIN: begin
        wr_err = en_q || (wr_val > BWIN_LOG_MAX);
      end
      FE_AGC_IN_WIN, FE_AGC_OUT_WIN: begin
        wr_err = en_q || (wr_val == '0) || (wr_val[DW-1:AGC_W] != '0);
      end
      FE_CTRL, FE_CMD, FE_NCO_FREQ, FE_BLANK_THR, FE_BLANK_EXT, FE_GAIN: wr_err = 1'b0;
      default:                                                           wr_err = sub_wr_err_i;
    endcase
  end

  // A write that enables the port waits for the notch coefficients of the host values.
  assign start_wait = reg_req_i.valid & reg_req_i.write & (off == FE_CTRL) & in_range &
      wr_val[0] & ~en_q & ~start_ready_i;

  assign wr_go = req_new & reg_req_i.write & ~is_coef & hit & ~ro & ~wr_err & ~start_wait;
  assign cmd_apply = wr_go & (off == FE_CMD) & wr_val[0];
  assign cmd_clr = wr_go & (off == FE_CMD) & wr_val[1];
  assign cmd_dump_o = wr_go & (off == FE_CMD) & wr_val[2] & en_q;

  // Write-one-to-clear value: the strobed bytes of the write data only.
  always_comb begin
    for (int unsigned b = 0; b < SW; b++) begin
      w1c_mask[8*b+:8] = reg_req_i.wstrb[b] ? reg_req_i.wdata[8*b+:8] : 8'd0;
    end
  end

  assign sub_off_o = off;
  assign sub_wr_val_o = wr_val;
  assign sub_w1c_o = w1c_mask;
  assign sub_wr_go_o = wr_go;
  assign cmd_clr_o = cmd_clr;

  // ------------------------------------------------------------------------------------------
  // Access sequencing and response
  // ------------------------------------------------------------------------------------------
  assign coef_go = req_new & is_coef & coef_ok & ~en_q;
  assign mon_go = req_new & in_range & ~is_coef & ~is_hist & (off == FE_MON_BIN) & ~reg_req_i.write;
  assign mon_rd_en_o = mon_go;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (coef_go) begin
          state_d = ST_COEF;
        end else if (mon_go) begin
          state_d = ST_MON;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // Coefficient: the addressed tap of the row read in ST_COEF, sign-extended, merged.
  assign coef_old = hc_rd_data_i[coef_tap*COEF_W+:COEF_W];
  // Byte merge of the 12-bit field: byte 0 holds bits [7:0], byte 1 bits [11:8].
  assign coef_new[7:0] = reg_req_i.wstrb[0] ? reg_req_i.wdata[7:0] : coef_old[7:0];
  assign coef_new[COEF_W-1:8] = reg_req_i.wstrb[1] ? reg_req_i.wdata[COEF_W-1:8] :
                                                     coef_old[COEF_W-1:8];

  always_comb begin
    hc_wr_data_o                          = hc_rd_data_i;
    hc_wr_data_o[coef_tap*COEF_W+:COEF_W] = coef_new;
  end

  assign hc_rd_en_o = coef_go;
  assign hc_rd_row_o = coef_row;
  assign hc_wr_en_o = (state_q == ST_COEF) & reg_req_i.write;
  assign hc_wr_row_o = coef_row;

  // Response: a register access (or a refused coefficient access) is offered to the response
  // stage in the cycle it is first seen; an allowed coefficient access in ST_COEF, with the
  // old coefficient sign-extended as its read value.
  assign resp_valid  = (state_q == ST_COEF) | (state_q == ST_MON) |
      (reg_req_i.valid & ~coef_go & ~mon_go & ~start_wait);

  always_comb begin
    if (state_q == ST_COEF) begin
      resp_mapped = 1'b1;
      resp_value  = word_t'(coef_old);
    end else if (state_q == ST_MON) begin
      resp_mapped = 1'b1;
      resp_value  = word_t'(mon_rd_data_i);
    end else if (is_coef) begin
      resp_mapped = 1'b0;
      resp_value  = '0;
    end else begin
      resp_mapped = hit & ~(reg_req_i.write & ~ro & wr_err);
      resp_value  = rd_val;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(resp_valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (resp_mapped),
      .rd_value_i (resp_value),
      .access_o   (resp_access)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q       <= 1'b0;
      fmt2_q     <= FMT2_ONLY;
      mix_en_q   <= 1'b0;
      blank_en_q <= 1'b0;
    end else if (wr_go && (off == FE_CTRL)) begin
      en_q <= wr_val[0];
      // The static fields change only while the port is disabled.
      if (!en_q) begin
        fmt2_q     <= FMT2_ONLY | wr_val[1];
        mix_en_q   <= wr_val[2];
        blank_en_q <= wr_val[3];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decim_q       <= DECIM_RST;
      win_q         <= WIN_RST;
      agc_in_win_q  <= AGC_IN_WIN_RST;
      agc_out_win_q <= AGC_OUT_WIN_RST;
    end else if (wr_go) begin
      if (off == FE_DECIM) decim_q <= wr_val[DECIM_W-1:0];
      if (off == FE_BLANK_WIN) win_q <= wr_val[WIN_W-1:0];
      if (off == FE_AGC_IN_WIN) agc_in_win_q <= wr_val[AGC_W-1:0];
      if (off == FE_AGC_OUT_WIN) agc_out_win_q <= wr_val[AGC_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q  <= '0;
      thr_q   <= THR_RST;
      ext_q   <= EXT_RST;
      gain_q  <= GAIN_RST;
      shift_q <= SHIFT_RST;
    end else if (wr_go) begin
      if (off == FE_NCO_FREQ) freq_q <= wr_val;
      if (off == FE_BLANK_THR) thr_q <= wr_val[THR_W-1:0];
      if (off == FE_BLANK_EXT) ext_q <= wr_val[EXT_W-1:0];
      if (off == FE_GAIN) begin
        gain_q  <= wr_val[GAIN_W-1:0];
        shift_q <= wr_val[GAIN_W+:SHIFT_W];
      end
    end
  end

  // Update request: held until the input stage takes it; dropped when the stream stops.
  always_comb begin
    apply_pend_d = (apply_pend_q & ~apply_take_i) | (cmd_apply & en_q);
    if (!en_q) begin
      apply_pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_pend_q <= 1'b0;
    end else begin
      apply_pend_q <= apply_pend_d;
    end
  end

  // Event counters (wrap); CMD.CLR_CNT wins over an event in the same cycle.
  function automatic logic [CNT_W-1:0] count_next(logic [CNT_W-1:0] c, logic clr, logic evt);
    if (clr) begin
      return '0;
    end
    return evt ? c + CNT_W'(1) : c;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_blank_q <= '0;
      cnt_sat_i_q <= '0;
      cnt_sat_q_q <= '0;
      cnt_drop_q  <= '0;
      cnt_word_q  <= '0;
    end else begin
      cnt_blank_q <= count_next(cnt_blank_q, cmd_clr, blank_evt_i);
      cnt_sat_i_q <= count_next(cnt_sat_i_q, cmd_clr, sat_i_evt_i);
      cnt_sat_q_q <= count_next(cnt_sat_q_q, cmd_clr, sat_q_evt_i);
      cnt_drop_q  <= count_next(cnt_drop_q, cmd_clr, drop_evt_i);
      cnt_word_q  <= count_next(cnt_word_q, cmd_clr, word_evt_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs to the datapath
  // ------------------------------------------------------------------------------------------
  assign run_o       = en_q;
  assign apply_req_o = apply_pend_q;

  always_comb begin
    stat_o.fmt2        = fmt2_q;
    stat_o.mix_en      = mix_en_q;
    stat_o.blank_en    = blank_en_q;
    stat_o.decim       = decim_q;
    stat_o.blank_win   = win_q;
    stat_o.agc_in_win  = agc_in_win_q;
    stat_o.agc_out_win = agc_out_win_q;
    dyn_o.freq         = freq_q;
    dyn_o.thr          = thr_q;
    dyn_o.ext          = ext_q;
    dyn_o.gain         = gain_q;
    dyn_o.shift        = shift_q;
    dyn_o.ncfg         = ncfg_i;
    dyn_o.notch        = notch_i;
  end

  // Unused: the byte offset within a word, and the response stage's access strobe (the
  // decode above starts accesses itself).
  logic unused_addr_lsb;
  assign unused_addr_lsb = ^{reg_req_i.addr[1:0], resp_access};

  // Assertions
`ifndef SYNTHESIS
  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  // An allowed coefficient access is answered from ST_COEF, one cycle after its RAM read.
  a_coef_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == ST_COEF) || (state_q == ST_MON)) |-> resp_access)
  else $error("acg_fe_regs: coefficient or MON_BIN access not answered from its state");

  a_coef_only_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ST_COEF) |-> !en_q)
  else $error("acg_fe_regs: coefficient access while running");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_fe_regs: unknown access state");
`endif

endmodule
