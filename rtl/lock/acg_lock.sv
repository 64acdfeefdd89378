// acg_lock: lock, C/N0 and bit-sync unit (doc/units/lock.rst).
// Function: per lock request (one per epoch close of the loop engine) reads the channel's
//   lock state (main word, C/N0 average word, lock flags), runs the phase-lock detectors,
//   the C/N0 estimator, the false-lock detector, bit synchronization with a pool of search
//   contexts, secondary-code synchronization and symbol extraction in the order of the
//   formats chapter, writes the state back and answers. FIRST resets the channel's state
//   before the update; OVERRUN (report only) changes nothing. Keeps PESS_LOCK per channel for
//   the loop engine's bank selection, the change mask and the lock-change event, and the
//   registers. State store in acg_lock_state, write-back and response in acg_lock_rsp.
// Latency: lock_rsp_o exactly LOCK_LAT = 96 cycles after each request; fixed schedule in
//   acg_lock_pkg (state read at 0, main word written at 24, average word read at 30 and
//   written at 74, CN0 at 74).
// Handshakes: lock_req_i valid only, at most one request per 8 cycles and one per channel per
//   150 cycles (asserted); lock_rsp_o valid only; acg_pkg register port.
module acg_lock #(
    parameter  acg_pkg::acg_cfg_t                           CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t      = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t      = acg_pkg::acg_reg_rsp_t,
    parameter  type                                         lock_req_t = acg_pkg::acg_lock_req_t,
    parameter  type                                         lock_rsp_t = acg_pkg::acg_lock_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR  = 20'h9_8000,
    localparam int unsigned                                 NCH        = CFG.num_chan
) (
    // Clock and reset (core clock, gated with the loop engine)
    input  logic                clk_i,
    input  logic                rst_ni,
    // Lock requests and responses (loop engine)
    input  lock_req_t           lock_req_i,
    output lock_rsp_t           lock_rsp_o,
    // Pessimistic lock per channel (loop engine bank selection)
    output logic      [NCH-1:0] pess_lock_o,
    // Channels in RUN (channel unit): a stopped channel's search context is released
    input  logic      [NCH-1:0] run_i,
    // Lock-change event (IRQB_LOCK_CHANGE)
    output logic                lock_evt_o,
    // Register port
    input  req_t                reg_req_i,
    output rsp_t                reg_rsp_o
);

  import acg_pkg::*;
  import acg_lock_pkg::*;

  localparam int unsigned CH_W = $clog2(NCH);
  localparam int unsigned NCTX = bs_ctx(CFG.num_chan);
  localparam int unsigned CN0_OUT = C_CN0 + CN0_LAT;  // 74; CN0 hops c82 .. c97

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lock: invalid configuration");
  end
  // Each consumer reads its producer's registers within their 8-cycle hold window (the merge:
  // acg_lock_det; the response hops: acg_lock_rsp).
  if ((C_PLL + PLL_LAT > C_BS) || (C_BS + 5 > C_REQ2 + 8) || (C_REQ2 + 8 != C_MRG) ||
      (C_BS + BS_LAT != C_SYM) || (C_SYM + SYM_LAT > C_ASM) || (C_ASM > C_MRG + 8) ||
      (C_WR != C_ASM + 1) || (C_BS + 3 - (C_CN0 + 2) >= LOCK_II)) begin : g_sched_check
    $error("acg_lock: inconsistent schedule in acg_lock_pkg");
  end

  typedef logic [CH_W-1:0] ch_t;

  // ------------------------------------------------------------------------------------------
  // Request valid pipeline: v[c] is the request valid c cycles later.
  // ------------------------------------------------------------------------------------------
  logic [LOCK_LAT:1] vq;
  logic [LOCK_LAT:0] v;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vq <= '0;
    end else begin
      vq <= {vq[LOCK_LAT-1:1], lock_req_i.valid};
    end
  end

  always_comb begin
    v[0] = lock_req_i.valid;
    for (int i = 1; i <= LOCK_LAT; i++) begin
      v[i] = vq[i];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Lock state store (acg_lock_state) and its write port (acg_lock_rsp)
  // ------------------------------------------------------------------------------------------
  acg_lock_st_t            st_rd_data;
  logic                    st_ok;
  logic                    st_wr_en;
  ch_t                     st_wr_chan;
  acg_lock_st_t            st_wr_data;
  acg_lock_lflags_t        flg_wr;
  logic                    chg_valid;
  acg_lock_avg_t           avg_rd_data;
  logic                    avg_rd_en_cn0;
  ch_t                     avg_rd_addr_cn0;
  logic                    avg_wr_en;
  ch_t                     avg_wr_addr;
  acg_lock_avg_t           avg_wr_data;
  logic                    rb_req;
  logic                    rb_avg;
  ch_t                     rb_chan;
  logic                    rb_gnt;
  logic             [ 7:0] rb_flags;
  logic                    rb_search;

  // ------------------------------------------------------------------------------------------
  // c0 .. c1: request, state read, FIRST reset, magnitudes.
  //   req_q holds c1 .. c8; st_q, flg_q, abs and bs_align hold c2 .. c9.
  // ------------------------------------------------------------------------------------------
  lock_req_t               req_q;
  logic                    unused_req;  // valid is v[0]; the other fields are read by the stages
  ch_t                     chan1;
  acg_lock_st_t            st_q;
  acg_lock_flags_t         flg_q;
  logic             [31:0] abs_i_q;
  logic             [31:0] abs_q_q;
  logic                    bs_align_q;
  logic                    fresh;
  logic                    fresh_q;
  acg_lock_flags_t         flg_rd;
  logic             [ 4:0] bpos_inc;

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      req_q <= lock_req_i;
    end
  end

  assign chan1 = ch_t'(req_q.chan);
  assign unused_req = req_q.valid;
  assign fresh = req_q.first || !st_ok;
  assign bpos_inc = ((6'(st_rd_data.bit_pos) + 6'd1) >= 6'(req_q.prof.bs_epochs)) ? '0 :
      st_rd_data.bit_pos + 5'd1;

  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      st_q       <= fresh ? '0 : st_rd_data;
      flg_q      <= fresh ? '0 : flg_rd;
      fresh_q    <= fresh;
      abs_i_q    <= req_q.i_p[31] ? -req_q.i_p : req_q.i_p;
      abs_q_q    <= req_q.q_p[31] ? -req_q.q_p : req_q.q_p;
      // This epoch is the first of a data bit of a synchronized channel (C/N0 alignment).
      bs_align_q <= !fresh && flg_rd.l.bit_sync && (bpos_inc == '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phase lock (c2 .. c10), false lock (c2 .. c11), secondary code (c4 .. c9), C/N0 (c5 ..).
  // ------------------------------------------------------------------------------------------
  logic             [LF_W-9:0] pll_li_sh;
  logic             [LF_W-9:0] pll_lq_sh;
  acg_lock_mrg_t               mrg_q;
  acg_lock_cn0_st_t            cn0_st;
  logic                        cn0_sq_use;
  logic signed      [SI_W-1:0] cn0_sq_i;
  logic signed      [SI_W-1:0] cn0_sq_q;
  logic signed      [SI_W-1:0] bs_sq_i;
  logic signed      [SI_W-1:0] bs_sq_q;
  logic                        bs_sq_use;
  logic signed      [SI_W-1:0] sq_op_i;
  logic signed      [SI_W-1:0] sq_op_q;
  logic             [SQ_W-1:0] sq_i;
  logic             [SQ_W-1:0] sq_q;
  // The sub-units' valid outputs: the fixed schedule (v) times every stage; each sub-unit
  // checks its own schedule.
  logic             [     3:0] unused_valid;
  logic                        cn0_valid_out;
  logic             [    15:0] cn0_out;

  acg_lock_det #(
      .CFG(CFG)
  ) u_det (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pll_v_i     (v[C_PLL]),
      .fl_v_i      (v[C_FL]),
      .ss_v_i      (v[C_SS]),
      .mrg_v_i     (v[C_MRG]),
      .update_i    (!req_q.overrun),
      .fl_en_i     (req_q.fl_en),
      .sc_en_i     (req_q.sc_en),
      .neg_i       (req_q.i_p[31]),
      .code_corr_i (req_q.code_corr),
      .sec_len_i   (req_q.sec_len),
      .sec_code_i  (req_q.sec_code),
      .k1_i        (req_q.prof.k1),
      .k2_i        (req_q.prof.k2),
      .lo_i        (req_q.prof.lo),
      .lp_i        (req_q.prof.lp),
      .fl_log2n_i  (req_q.prof.fl_log2n),
      .fl_ratio_i  (req_q.prof.fl_ratio),
      .fl_thr_i    (req_q.prof.fl_thr),
      .sc_err_i    (req_q.prof.sc_err),
      .sc_confirm_i(req_q.prof.sc_confirm),
      .pll_st_i    (st_q.pll),
      .fl_st_i     (st_q.fl),
      .ss_st_i     (st_q.ss),
      .opt_i       (flg_q.l.opt),
      .pess_i      (flg_q.l.pess),
      .sec_sync_i  (flg_q.l.sec_sync),
      .abs_i_i     (abs_i_q),
      .abs_q_i     (abs_q_q),
      .cn0_st_i    (cn0_st),
      .li_sh_o     (pll_li_sh),
      .lq_sh_o     (pll_lq_sh),
      .mrg_o       (mrg_q)
  );

  acg_lock_cn0 #(
      .CFG(CFG)
  ) u_cn0 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (v[C_CN0]),
      .update_i     (!req_q.overrun),
      .first_i      (fresh_q),
      .cn0_en_i     (req_q.cn0_en),
      .chan_i       (chan1),
      .st_i         (st_q.cn0),
      .cn0_valid_i  (flg_q.cn0_valid),
      .li_sh_i      (st_q.pll.li[LF_W-1:8]),
      .lq_sh_i      (st_q.pll.lq[LF_W-1:8]),
      .abs_i_i      (abs_i_q),
      .abs_q_i      (abs_q_q),
      .i_p_i        (req_q.i_p),
      .q_p_i        (req_q.q_p),
      .bs_align_i   (bs_align_q),
      .m_i          (req_q.prof.cn0_m),
      .log2k_i      (req_q.prof.cn0_log2k),
      .ofs_i        (req_q.prof.cn0_ofs),
      .sq_use_o     (cn0_sq_use),
      .sq_i_o       (cn0_sq_i),
      .sq_q_o       (cn0_sq_q),
      .sq_i_i       (sq_i),
      .sq_q_i       (sq_q),
      .valid_e_o    (unused_valid[0]),
      .st_o         (cn0_st),
      .avg_rd_en_o  (avg_rd_en_cn0),
      .avg_rd_addr_o(avg_rd_addr_cn0),
      .avg_rd_data_i(avg_rd_data),
      .avg_wr_en_o  (avg_wr_en),
      .avg_wr_addr_o(avg_wr_addr),
      .avg_wr_data_o(avg_wr_data),
      .valid_o      (unused_valid[1]),
      .cn0_valid_o  (cn0_valid_out),
      .cn0_o        (cn0_out)
  );

  // ------------------------------------------------------------------------------------------
  // c8: second copy of the request fields (holds c9 .. c16) for bit sync and symbols;
  // c16: merged early results and a third copy (both hold c17 .. c24).
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    ch_t              chan;
    logic [GEN_W-1:0] gen;
    logic             first;
    logic             update;
    logic             bs_en;
    logic             sym_en;
    logic [31:0]      i_p;
    logic [31:0]      q_p;
    logic [31:0]      abs_i;
    logic [31:0]      abs_q;
    logic [6:0]       sec_idx;
    logic [4:0]       bs_epochs;
    logic [6:0]       bs_win;
    logic [2:0]       bs_confirm;
    logic [3:0]       bs_max;
    logic [4:0]       sym_epochs;
    logic [4:0]       sym_shift;
    acg_lock_flags_t  flg;
    logic [4:0]       bit_pos;
    acg_lock_sym_st_t sym;
  } req2_t;

  // Fields of the third copy (symbols, state write, response).
  typedef struct packed {
    ch_t              chan;
    logic [GEN_W-1:0] gen;
    logic             first;
    logic             update;
    logic             sym_en;
    logic [31:0]      i_p;
    logic [6:0]       sec_idx;
    logic [4:0]       sym_epochs;
    logic [4:0]       sym_shift;
    acg_lock_flags_t  flg;
    acg_lock_sym_st_t sym;
  } req3_t;

  req2_t req2_q;
  req3_t req3_q;

  always_ff @(posedge clk_i) begin
    if (v[C_REQ2]) begin
      req2_q.chan       <= chan1;
      req2_q.gen        <= req_q.gen;
      req2_q.first      <= req_q.first;
      req2_q.update     <= !req_q.overrun;
      req2_q.bs_en      <= req_q.bs_en;
      req2_q.sym_en     <= req_q.sym_en;
      req2_q.i_p        <= req_q.i_p;
      req2_q.q_p        <= req_q.q_p;
      req2_q.abs_i      <= abs_i_q;
      req2_q.abs_q      <= abs_q_q;
      req2_q.sec_idx    <= req_q.sec_idx;
      req2_q.bs_epochs  <= req_q.prof.bs_epochs;
      req2_q.bs_win     <= req_q.prof.bs_win;
      req2_q.bs_confirm <= req_q.prof.bs_confirm;
      req2_q.bs_max     <= req_q.prof.bs_max;
      req2_q.sym_epochs <= req_q.prof.sym_epochs;
      req2_q.sym_shift  <= req_q.prof.sym_shift;
      req2_q.flg        <= flg_q;
      req2_q.bit_pos    <= st_q.bit_pos;
      req2_q.sym        <= st_q.sym;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[C_MRG]) begin
      req3_q.chan       <= req2_q.chan;
      req3_q.gen        <= req2_q.gen;
      req3_q.first      <= req2_q.first;
      req3_q.update     <= req2_q.update;
      req3_q.sym_en     <= req2_q.sym_en;
      req3_q.i_p        <= req2_q.i_p;
      req3_q.sec_idx    <= req2_q.sec_idx;
      req3_q.sym_epochs <= req2_q.sym_epochs;
      req3_q.sym_shift  <= req2_q.sym_shift;
      req3_q.flg        <= req2_q.flg;
      req3_q.sym        <= req2_q.sym;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bit synchronization (c11 .. c17) and symbols (c18 .. c20).
  // ------------------------------------------------------------------------------------------
  logic                        bs_sync;
  logic                        bs_fail;
  logic             [     4:0] bs_pos;
  logic                        bs_new;
  logic             [NCTX-1:0] bs_busy;
  acg_lock_sym_st_t            sym_st;
  logic                        sym_valid;
  logic                        sym_bit;
  logic             [    15:0] sym_soft;

  acg_lock_bsync #(
      .CFG(CFG)
  ) u_bsync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .valid_i     (v[C_BS]),
      .update_i    (req2_q.update),
      .first_i     (req2_q.first),
      .bs_en_i     (req2_q.bs_en),
      .chan_i      (req2_q.chan),
      .bit_sync_i  (req2_q.flg.l.bit_sync),
      .bs_fail_i   (req2_q.flg.l.bs_fail),
      .bit_pos_i   (req2_q.bit_pos),
      .i_p_i       (req2_q.i_p),
      .q_p_i       (req2_q.q_p),
      .abs_i_i     (req2_q.abs_i),
      .abs_q_i     (req2_q.abs_q),
      .li_sh_i     (pll_li_sh),
      .lq_sh_i     (pll_lq_sh),
      .nb_i        (req2_q.bs_epochs),
      .win_i       (req2_q.bs_win),
      .confirm_i   (req2_q.bs_confirm),
      .max_i       (req2_q.bs_max),
      .sq_use_o    (bs_sq_use),
      .sq_i_o      (bs_sq_i),
      .sq_q_o      (bs_sq_q),
      .sq_i_i      (sq_i),
      .sq_q_i      (sq_q),
      .valid_o     (unused_valid[2]),
      .bit_sync_o  (bs_sync),
      .bs_fail_o   (bs_fail),
      .bit_pos_o   (bs_pos),
      .bs_new_o    (bs_new),
      .busy_o      (bs_busy),
      .reg_chan_i  (rb_chan),
      .reg_search_o(rb_search)
  );

  // Shared squarers: the C/N0 estimator's I'^2, Q'^2 (c7) and SI^2, SQ^2 (c8), and bit
  // synchronization's SX^2, SY^2 (c14). Uses of one request are at distinct cycles, and those
  // of requests 8 or more cycles apart cannot meet (the uses span less than LOCK_II cycles).
  assign sq_op_i = bs_sq_use ? bs_sq_i : cn0_sq_i;
  assign sq_op_q = bs_sq_use ? bs_sq_q : cn0_sq_q;
  assign sq_i    = SQ_W'(sq_op_i * sq_op_i);
  assign sq_q    = SQ_W'(sq_op_q * sq_op_q);

  acg_lock_sym u_sym (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (v[C_SYM]),
      .update_i   (req3_q.update),
      .sym_en_i   (req3_q.sym_en),
      .st_i       (req3_q.sym),
      .i_p_i      (req3_q.i_p),
      .epochs_i   (req3_q.sym_epochs),
      .shift_i    (req3_q.sym_shift),
      .bs_new_i   (bs_new),
      .bit_sync_i (bs_sync),
      .bit_pos_i  (bs_pos),
      .sec_new_i  (mrg_q.sec_new),
      .sec_sync_i (mrg_q.sec_sync),
      .sec_idx_i  (req3_q.sec_idx),
      .valid_o    (unused_valid[3]),
      .st_o       (sym_st),
      .sym_valid_o(sym_valid),
      .sym_bit_o  (sym_bit),
      .sym_soft_o (sym_soft)
  );

  // ------------------------------------------------------------------------------------------
  // c23: state word, flags, change, response fields; c24: write; response at c96.
  // ------------------------------------------------------------------------------------------
  logic [RSP_HOPS-1:0] rsp_hop_v;
  logic [CN0_HOPS-1:0] cn0_hop_v;

  always_comb begin
    for (int h = 0; h < RSP_HOPS; h++) begin
      rsp_hop_v[h] = v[C_ASM+8*h];
    end
    for (int h = 0; h < CN0_HOPS; h++) begin
      cn0_hop_v[h] = v[CN0_OUT+7+8*h];
    end
  end

  acg_lock_rsp #(
      .CFG       (CFG),
      .lock_rsp_t(lock_rsp_t)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hop_v_i    (rsp_hop_v),
      .cn0_hop_v_i(cn0_hop_v),
      .out_v_i    (v[LOCK_LAT-1]),
      .chan_i     (req3_q.chan),
      .gen_i      (req3_q.gen),
      .first_i    (req3_q.first),
      .update_i   (req3_q.update),
      .flg_i      (req3_q.flg.l),
      .mrg_i      (mrg_q),
      .bit_sync_i (bs_sync),
      .bs_fail_i  (bs_fail),
      .bit_pos_i  (bs_pos),
      .bs_new_i   (bs_new),
      .sym_st_i   (sym_st),
      .sym_valid_i(sym_valid),
      .sym_bit_i  (sym_bit),
      .sym_soft_i (sym_soft),
      .cn0_valid_i(cn0_valid_out),
      .cn0_i      (cn0_out),
      .wr_en_o    (st_wr_en),
      .wr_chan_o  (st_wr_chan),
      .wr_data_o  (st_wr_data),
      .wr_flg_o   (flg_wr),
      .chg_valid_o(chg_valid),
      .lock_rsp_o (lock_rsp_o)
  );

  // ------------------------------------------------------------------------------------------
  // Lock state store
  // ------------------------------------------------------------------------------------------
  acg_lock_state #(
      .CFG(CFG)
  ) u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_en_i      (lock_req_i.valid),
      .rd_chan_i    (ch_t'(lock_req_i.chan)),
      .rd_data_o    (st_rd_data),
      .flg_chan_i   (chan1),
      .flg_o        (flg_rd),
      .st_ok_o      (st_ok),
      .wr_en_i      (st_wr_en),
      .wr_chan_i    (st_wr_chan),
      .wr_data_i    (st_wr_data),
      .wr_flg_i     (flg_wr),
      .avg_rd_en_i  (avg_rd_en_cn0),
      .avg_rd_addr_i(avg_rd_addr_cn0),
      .avg_rd_data_o(avg_rd_data),
      .avg_wr_en_i  (avg_wr_en),
      .avg_wr_addr_i(avg_wr_addr),
      .avg_wr_data_i(avg_wr_data),
      .avg_wr_cn0v_i(cn0_valid_out),
      .rb_req_i     (rb_req),
      .rb_avg_i     (rb_avg),
      .rb_chan_i    (rb_chan),
      .rb_search_i  (rb_search),
      .rb_gnt_o     (rb_gnt),
      .rb_flags_o   (rb_flags),
      .pess_lock_o  (pess_lock_o)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_lock_regs #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o),
      .chg_valid_i(chg_valid),
      .chg_chan_i (st_wr_chan),
      .lock_evt_o (lock_evt_o),
      .bs_busy_i  (bs_busy),
      .rb_req_o   (rb_req),
      .rb_avg_o   (rb_avg),
      .rb_chan_o  (rb_chan),
      .rb_gnt_i   (rb_gnt),
      .rb_st_i    (st_rd_data),
      .rb_avg_i   (avg_rd_data),
      .rb_flags_i (rb_flags)
  );

  // Assertions
`ifndef SYNTHESIS
  a_req_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_req_i.valid |-> (vq[LOCK_II-1:1] == '0))
  else $error("acg_lock: requests closer than 8 cycles");

  a_req_chan_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_req_i.valid |-> (32'(lock_req_i.chan) < NCH))
  else $error("acg_lock: request for a channel beyond CFG.num_chan");

  a_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_rsp_o.valid == v[LOCK_LAT])
  else $error("acg_lock: response not exactly LOCK_LAT cycles after the request");

  a_squarer_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cn0_sq_use && bs_sq_use))
  else $error("acg_lock: shared squarers used by two stages in one cycle");

  // One channel's requests are at least SAME_CH_GAP cycles apart, so every state write of a
  // request precedes the next state read of its channel and no bypass is needed.
  logic [   31:0] cycle_q;
  logic [   31:0] last_req_q[NCH];
  logic [NCH-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      seen_q  <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
      if (lock_req_i.valid) begin
        seen_q[ch_t'(lock_req_i.chan)]     <= 1'b1;
        last_req_q[ch_t'(lock_req_i.chan)] <= cycle_q;
      end
    end
  end

  a_same_chan_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock_req_i.valid && seen_q[ch_t'(lock_req_i.chan)] |->
      ((cycle_q - last_req_q[ch_t'(lock_req_i.chan)]) >= 32'(SAME_CH_GAP)))
  else $error("acg_lock: requests of one channel closer than %0d cycles", SAME_CH_GAP);

`endif

endmodule
