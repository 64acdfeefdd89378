// acg_chan: channel state unit (core clock).
// Function: state RAM (dynamic context, word 8 c + b), configuration RAM (bank k = 0 active,
//   1 shadow, word 8 (NCH k + c) + b) and NCO shadow RAM, all through acg_ram_1r1w; per-lane
//   context loaders (acg_chan_ld), write-back acceptance (acg_chan_wb), initialization
//   sequencer (acg_chan_init), ownership arbiter (acg_chan_own), host access (acg_chan_regs),
//   the power controller's propagate requests (acg_chan_prop), the RAM port arbitration
//   (acg_chan_arb: loads, and their commits, ahead of the engine's configuration reads), the
//   loop engine's configuration read sequencer, the per-channel EP_START, NCO-valid and
//   shadow-check flags, and the event multiplexer to the scheduler.
// Latency: context beats two cycles after each granted read; see the submodules.
// Handshakes: ctx_req, wb, cfg_rd, ho, prop valid/ready; ctx_beat, cfg_rd_beat, nco_wb,
//   chan_ev, ho_rsp, prop_err valid only; register port as acg_pkg.
module acg_chan #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type ctx_req_t = acg_pkg::acg_ctx_req_t,
    parameter type ctx_beat_t = acg_pkg::acg_ctx_beat_t,
    parameter type ctx_wb_t = acg_pkg::acg_ctx_wb_t,
    parameter type cfg_rd_req_t = acg_pkg::acg_cfg_rd_req_t,
    parameter type nco_wb_t = acg_pkg::acg_nco_wb_t,
    parameter type chan_ev_t = acg_pkg::acg_chan_ev_t,
    parameter type ho_req_t = acg_pkg::acg_ho_req_t,
    parameter type ho_rsp_t = acg_pkg::acg_ho_rsp_t,
    parameter type prop_req_t = acg_pkg::acg_prop_req_t,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h4_0000,
    localparam int unsigned NCH = CFG.num_chan,
    localparam int unsigned NL = CFG.num_lanes
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Lane context ports, one per lane
    input  logic        [ NL-1:0] ctx_req_valid_i,
    output logic        [ NL-1:0] ctx_req_ready_o,
    input  ctx_req_t    [ NL-1:0] ctx_req_i,
    output ctx_beat_t   [ NL-1:0] ctx_beat_o,
    input  logic        [ NL-1:0] wb_valid_i,
    output logic        [ NL-1:0] wb_ready_o,
    input  ctx_wb_t     [ NL-1:0] wb_i,
    // Loop engine
    input  logic                  cfg_rd_valid_i,
    output logic                  cfg_rd_ready_o,
    input  cfg_rd_req_t           cfg_rd_i,
    output ctx_beat_t             cfg_rd_beat_o,
    input  nco_wb_t               nco_wb_i,
    // Scheduler
    output chan_ev_t              chan_ev_o,
    input  logic        [NCH-1:0] sched_idle_i,
    // Handover (job queue)
    input  logic                  ho_valid_i,
    output logic                  ho_ready_o,
    input  ho_req_t               ho_i,
    output ho_rsp_t               ho_rsp_o,
    // Register port
    input  req_t                  reg_req_i,
    output rsp_t                  reg_rsp_o,
    // Power control: propagate requests
    input  logic                  prop_valid_i,
    output logic                  prop_ready_o,
    input  prop_req_t             prop_i,
    output logic                  prop_busy_o,
    output logic                  prop_err_o,
    // Status
    output logic        [NCH-1:0] run_o
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned BW = CTX_BEAT_W;
  localparam int unsigned SAW = IDXW + 3;
  localparam int unsigned CAW = IDXW + 4;
  localparam int unsigned NCOW = 2 * NCO_W + 2;
  localparam int unsigned TPL = (NCH >= 64) ? 4 : 2;
  localparam logic [CHK_W-1:0] CHK_RST = 4'b0011;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan: invalid configuration");
  end
  if (NCH < 2) begin : g_nch_check
    $error("acg_chan: at least two channels");
  end

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // RAM ports
  logic                                   st_rd_en;
  logic           [  SAW-1:0]             st_rd_addr;
  logic           [   BW-1:0]             st_rd_data;
  logic                                   st_wr_en;
  logic           [  SAW-1:0]             st_wr_addr;
  logic           [   BW-1:0]             st_wr_data;
  logic                                   cf_rd_en;
  logic           [  CAW-1:0]             cf_rd_addr;
  logic           [   BW-1:0]             cf_rd_data;
  logic                                   cf_wr_en;
  logic           [  CAW-1:0]             cf_wr_addr;
  logic           [   BW-1:0]             cf_wr_data;
  logic                                   nco_rd_en;
  logic           [ IDXW-1:0]             nco_rd_addr;
  logic           [ NCOW-1:0]             nco_rd_data;
  logic                                   nco_wr_en;
  // Loaders
  logic           [   NL-1:0]             ld_st_req;
  logic           [   NL-1:0][   SAW-1:0] ld_st_addr;
  logic           [   NL-1:0]             ld_st_gnt;
  logic           [   NL-1:0]             ld_cf_req;
  logic           [   NL-1:0][   CAW-1:0] ld_cf_addr;
  logic           [   NL-1:0]             ld_cf_nco;
  logic           [   NL-1:0]             ld_cf_gnt;
  logic           [   NL-1:0]             ld_cw_req;
  logic           [   NL-1:0][   CAW-1:0] ld_cw_addr;
  logic           [   NL-1:0][    BW-1:0] ld_cw_data;
  logic           [   NL-1:0]             ld_acc;
  logic           [   NL-1:0][  IDXW-1:0] ld_acc_chan;
  logic           [   NL-1:0]             ld_apply_clr;
  logic           [   NL-1:0][  IDXW-1:0] ld_apply_chan;
  logic           [   NL-1:0]             ld_apply_err;
  logic           [   NL-1:0]             ld_ev_valid;
  chan_ev_t       [   NL-1:0]             ld_ev;
  logic           [   NL-1:0]             ld_ev_ready;
  // Write-back
  logic                                   wb_wr_req;
  logic           [  SAW-1:0]             wb_wr_addr;
  logic           [   BW-1:0]             wb_wr_data;
  logic                                   wb_wr_gnt;
  logic                                   wb_wr_drop;
  logic                                   st_wr_keep;
  logic                                   cap_valid;
  logic           [ IDXW-1:0]             cap_chan;
  logic                                   ovr_valid;
  logic           [ IDXW-1:0]             ovr_chan;
  // Initialization
  logic                                   in_st_rd_req;
  logic           [  SAW-1:0]             in_st_rd_addr;
  logic                                   in_st_rd_gnt;
  logic                                   in_st_wr_req;
  logic           [  SAW-1:0]             in_st_wr_addr;
  logic           [   BW-1:0]             in_st_wr_data;
  logic                                   in_cf_rd_req;
  logic           [  CAW-1:0]             in_cf_rd_addr;
  logic                                   in_cf_rd_gnt;
  logic                                   in_cf_wr_req;
  logic           [  CAW-1:0]             in_cf_wr_addr;
  logic           [   BW-1:0]             in_cf_wr_data;
  logic                                   in_cf_wr_gnt;
  logic                                   init_busy;
  logic                                   init_rst_busy;
  logic                                   init_req;
  acg_init_kind_e                         init_kind;
  logic           [ IDXW-1:0]             init_chan;
  logic           [GEN_W-1:0]             init_gen;
  logic                                   init_done;
  chan_ev_t                               init_ev;
  logic                                   init_done_ack;
  logic                                   in_chk_wr;
  logic           [ IDXW-1:0]             in_chk_chan;
  logic           [CHK_W-1:0]             in_chk;
  // Host
  logic                                   h_st_rd_req;
  logic           [  SAW-1:0]             h_st_rd_addr;
  logic                                   h_st_rd_gnt;
  logic                                   h_st_wr_req;
  logic           [  SAW-1:0]             h_st_wr_addr;
  logic           [   BW-1:0]             h_st_wr_data;
  logic                                   h_st_wr_gnt;
  logic                                   h_cf_rd_req;
  logic           [  CAW-1:0]             h_cf_rd_addr;
  logic                                   h_cf_rd_gnt;
  logic                                   h_cf_wr_req;
  logic           [  CAW-1:0]             h_cf_wr_addr;
  logic           [   BW-1:0]             h_cf_wr_data;
  logic                                   h_cf_wr_gnt;
  logic                                   h_busy;
  logic                                   h_chk_wr;
  logic           [ IDXW-1:0]             h_chk_chan;
  logic           [CHK_W-1:0]             h_chk_mask;
  logic           [CHK_W-1:0]             h_chk;
  logic                                   op_valid;
  logic           [ IDXW-1:0]             op_chan;
  acg_chan_cmd_e                          op_cmd;
  logic                                   op_done;
  logic                                   op_err;
  logic                                   w1c_valid;
  logic           [ IDXW-1:0]             w1c_chan;
  logic           [      3:0]             w1c_mask;
  logic                                   shadow_err;
  logic           [ IDXW-1:0]             shadow_err_chan;
  logic                                   ho_en;
  logic           [  TPL-1:0][BANK_W-1:0] tpl;
  // Ownership
  acg_chan_st_e   [  NCH-1:0]             st;
  logic           [  NCH-1:0][       1:0] owner;
  logic           [  NCH-1:0][ GEN_W-1:0] gen;
  logic           [  NCH-1:0]             upd_pending;
  logic           [  NCH-1:0]             apply;
  logic           [  NCH-1:0][       3:0] sticky;
  logic           [  NCH-1:0]             free;
  logic           [     31:0]             ho_count;
  logic           [     31:0]             ho_fail;
  logic                                   own_ev_valid;
  chan_ev_t                               own_ev;
  logic                                   own_ev_ready;
  // Per-channel flags
  logic           [  NCH-1:0]             ep_start_q;
  logic           [  NCH-1:0]             nco_vld_q;
  logic           [  NCH-1:0][ CHK_W-1:0] chk_q;
  logic           [  NCH-1:0]             shadow_ok;
  // Engine configuration reads
  logic                                   er_busy_q;
  logic           [ IDXW-1:0]             er_chan_q;
  logic           [      1:0]             er_step_q;
  logic                                   er_req;
  logic           [  CAW-1:0]             er_addr;
  logic                                   er_gnt;
  logic                                   er_rd_q;
  logic           [      1:0]             er_rd_step_q;
  ctx_beat_t                              er_beat_q;
  // Arbitration
  chan_ev_t                               chan_ev_q;
  // Propagation
  logic                                   pr_st_rd_req;
  logic           [  SAW-1:0]             pr_st_rd_addr;
  logic                                   pr_st_rd_gnt;
  logic                                   pr_cf_rd_req;
  logic           [  CAW-1:0]             pr_cf_rd_addr;
  logic                                   pr_cf_rd_gnt;
  logic                                   pr_wr_req;
  logic           [  SAW-1:0]             pr_wr_addr;
  logic           [   BW-1:0]             pr_wr_data;
  logic                                   pr_wr_gnt;
  logic                                   pr_wr_pend;
  logic                                   pr_ev_valid;
  chan_ev_t                               pr_ev;
  logic                                   pr_ev_ready;

  // ------------------------------------------------------------------------------------------
  // RAMs
  // ------------------------------------------------------------------------------------------
  // A held write-back beat of a channel whose generation changed since its acceptance is
  // granted the port and not written.
  assign st_wr_keep = st_wr_en && !(wb_wr_gnt && wb_wr_drop);

  acg_ram_1r1w #(
      .WORDS(8 * NCH),
      .WIDTH(BW)
  ) u_state_ram (
      .clk_i    (clk_i),
      .wr_en_i  (st_wr_keep),
      .wr_addr_i(st_wr_addr),
      .wr_data_i(st_wr_data),
      .rd_en_i  (st_rd_en),
      .rd_addr_i(st_rd_addr),
      .rd_data_o(st_rd_data)
  );

  acg_ram_1r1w #(
      .WORDS(16 * NCH),
      .WIDTH(BW)
  ) u_cfg_ram (
      .clk_i    (clk_i),
      .wr_en_i  (cf_wr_en),
      .wr_addr_i(cf_wr_addr),
      .wr_data_i(cf_wr_data),
      .rd_en_i  (cf_rd_en),
      .rd_addr_i(cf_rd_addr),
      .rd_data_o(cf_rd_data)
  );

  // NCO shadow: the loop engine's last write-back per channel (car_fw, code_step, flip,
  // sec_reset); the valid bit is a flop.
  acg_ram_1r1w #(
      .WORDS(NCH),
      .WIDTH(NCOW)
  ) u_nco_ram (
      .clk_i    (clk_i),
      .wr_en_i  (nco_wr_en),
      .wr_addr_i(IDXW'(nco_wb_i.chan)),
      .wr_data_i({nco_wb_i.car_fw, nco_wb_i.code_step, nco_wb_i.phase_flip, nco_wb_i.sec_reset}),
      .rd_en_i  (nco_rd_en),
      .rd_addr_i(nco_rd_addr),
      .rd_data_o(nco_rd_data)
  );

  // A write-back of the current generation for a channel that still runs; stale ones and the
  // overrun close (no_update) are dropped.
  assign nco_wr_en = nco_wb_i.valid && !nco_wb_i.no_update &&
      (nco_wb_i.gen == gen[IDXW'(nco_wb_i.chan)]) &&
      ((st[IDXW'(nco_wb_i.chan)] == CH_RUN) || (st[IDXW'(nco_wb_i.chan)] == CH_STOPPING));

  // ------------------------------------------------------------------------------------------
  // RAM port arbitration
  // ------------------------------------------------------------------------------------------
  acg_chan_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_st_rd_req_i (in_st_rd_req),
      .in_st_rd_addr_i(in_st_rd_addr),
      .in_st_rd_gnt_o (in_st_rd_gnt),
      .in_st_wr_req_i (in_st_wr_req),
      .in_st_wr_addr_i(in_st_wr_addr),
      .in_st_wr_data_i(in_st_wr_data),
      .in_cf_rd_req_i (in_cf_rd_req),
      .in_cf_rd_addr_i(in_cf_rd_addr),
      .in_cf_rd_gnt_o (in_cf_rd_gnt),
      .in_cf_wr_req_i (in_cf_wr_req),
      .in_cf_wr_addr_i(in_cf_wr_addr),
      .in_cf_wr_data_i(in_cf_wr_data),
      .in_cf_wr_gnt_o (in_cf_wr_gnt),
      .init_busy_i    (init_busy),
      .h_busy_i       (h_busy),
      .h_st_rd_req_i  (h_st_rd_req),
      .h_st_rd_addr_i (h_st_rd_addr),
      .h_st_rd_gnt_o  (h_st_rd_gnt),
      .h_st_wr_req_i  (h_st_wr_req),
      .h_st_wr_addr_i (h_st_wr_addr),
      .h_st_wr_data_i (h_st_wr_data),
      .h_st_wr_gnt_o  (h_st_wr_gnt),
      .h_cf_rd_req_i  (h_cf_rd_req),
      .h_cf_rd_addr_i (h_cf_rd_addr),
      .h_cf_rd_gnt_o  (h_cf_rd_gnt),
      .h_cf_wr_req_i  (h_cf_wr_req),
      .h_cf_wr_addr_i (h_cf_wr_addr),
      .h_cf_wr_data_i (h_cf_wr_data),
      .h_cf_wr_gnt_o  (h_cf_wr_gnt),
      .ld_acc_i       (ld_acc),
      .ld_st_req_i    (ld_st_req),
      .ld_st_addr_i   (ld_st_addr),
      .ld_st_gnt_o    (ld_st_gnt),
      .ld_cf_req_i    (ld_cf_req),
      .ld_cf_addr_i   (ld_cf_addr),
      .ld_cf_nco_i    (ld_cf_nco),
      .ld_cf_gnt_o    (ld_cf_gnt),
      .ld_cw_req_i    (ld_cw_req),
      .ld_cw_addr_i   (ld_cw_addr),
      .ld_cw_data_i   (ld_cw_data),
      .wb_wr_req_i    (wb_wr_req),
      .wb_wr_addr_i   (wb_wr_addr),
      .wb_wr_data_i   (wb_wr_data),
      .wb_wr_gnt_o    (wb_wr_gnt),
      .er_req_i       (er_req),
      .er_addr_i      (er_addr),
      .er_gnt_o       (er_gnt),
      .pr_st_rd_req_i (pr_st_rd_req),
      .pr_st_rd_addr_i(pr_st_rd_addr),
      .pr_st_rd_gnt_o (pr_st_rd_gnt),
      .pr_cf_rd_req_i (pr_cf_rd_req),
      .pr_cf_rd_addr_i(pr_cf_rd_addr),
      .pr_cf_rd_gnt_o (pr_cf_rd_gnt),
      .pr_wr_req_i    (pr_wr_req),
      .pr_wr_pend_i   (pr_wr_pend),
      .pr_wr_addr_i   (pr_wr_addr),
      .pr_wr_data_i   (pr_wr_data),
      .pr_wr_gnt_o    (pr_wr_gnt),
      .st_rd_en_o     (st_rd_en),
      .st_rd_addr_o   (st_rd_addr),
      .st_wr_en_o     (st_wr_en),
      .st_wr_addr_o   (st_wr_addr),
      .st_wr_data_o   (st_wr_data),
      .cf_rd_en_o     (cf_rd_en),
      .cf_rd_addr_o   (cf_rd_addr),
      .cf_wr_en_o     (cf_wr_en),
      .cf_wr_addr_o   (cf_wr_addr),
      .cf_wr_data_o   (cf_wr_data),
      .nco_rd_en_o    (nco_rd_en),
      .nco_rd_addr_o  (nco_rd_addr)
  );

  // ------------------------------------------------------------------------------------------
  // Loop engine configuration reads: active words 0, 1, 5, 6 as beats 8, 9, 13, 14
  // ------------------------------------------------------------------------------------------
  assign er_req         = er_busy_q;
  assign er_addr        = {1'b0, er_chan_q, (er_step_q[1] ? 3'd5 : 3'd0) + 3'(er_step_q[0])};
  assign cfg_rd_ready_o = !er_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      er_busy_q    <= 1'b0;
      er_chan_q    <= '0;
      er_step_q    <= '0;
      er_rd_q      <= 1'b0;
      er_rd_step_q <= '0;
      er_beat_q    <= '0;
    end else begin
      er_rd_q      <= er_gnt;
      er_rd_step_q <= er_step_q;
      if (cfg_rd_valid_i && !er_busy_q) begin
        er_busy_q <= 1'b1;
        er_chan_q <= IDXW'(cfg_rd_i.chan);
        er_step_q <= '0;
      end else if (er_gnt) begin
        er_step_q <= er_step_q + 2'd1;
        if (er_step_q == 2'd3) begin
          er_busy_q <= 1'b0;
        end
      end
      er_beat_q       <= '0;
      er_beat_q.valid <= er_rd_q;
      er_beat_q.last  <= er_rd_q && (er_rd_step_q == 2'd3);
      er_beat_q.idx   <= CTX_IDX_W'((er_rd_step_q[1] ? 13 : 8) + 32'(er_rd_step_q[0]));
      er_beat_q.data  <= cf_rd_data;
    end
  end

  assign cfg_rd_beat_o = er_beat_q;

  // ------------------------------------------------------------------------------------------
  // Per-channel flags: EP_START mirror, NCO shadow valid, shadow check flags
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NCH; c++) begin : g_flag
    logic ld_here;
    logic restart;
    always_comb begin
      ld_here = 1'b0;
      for (int unsigned l = 0; l < NL; l++) begin
        ld_here = ld_here || (ld_acc[l] && (32'(ld_acc_chan[l]) == c));
      end
    end
    assign restart = init_req && (init_kind != INIT_COPY) && (32'(init_chan) == c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ep_start_q[c] <= 1'b0;
        nco_vld_q[c]  <= 1'b0;
        chk_q[c]      <= CHK_RST;
      end else begin
        // The load of an epoch start consumes both; a boundary capture and a new write-back
        // set them (never in the same cycle as a load of the channel).
        if (restart || ld_here) begin
          ep_start_q[c] <= 1'b0;
        end else if (cap_valid && (32'(cap_chan) == c)) begin
          ep_start_q[c] <= 1'b1;
        end
        if (restart || (ld_here && ep_start_q[c])) begin
          nco_vld_q[c] <= 1'b0;
        end else if (nco_wr_en && (32'(nco_wb_i.chan) == c)) begin
          nco_vld_q[c] <= 1'b1;
        end
        if (in_chk_wr && (32'(in_chk_chan) == c)) begin
          chk_q[c] <= in_chk;
        end else if (h_chk_wr && (32'(h_chk_chan) == c)) begin
          chk_q[c] <= (chk_q[c] & ~h_chk_mask) | (h_chk & h_chk_mask);
        end
      end
    end
    assign shadow_ok[c] = chk_ok(chk_q[c]);
  end

  // ------------------------------------------------------------------------------------------
  // Events to the scheduler: ownership first, then the loaders' commit events, then the
  // propagation events
  // ------------------------------------------------------------------------------------------
  assign pr_ev_ready = pr_ev_valid && !own_ev_valid && (ld_ev_valid == '0);

  always_comb begin
    own_ev_ready = own_ev_valid;
    ld_ev_ready  = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      if (!own_ev_valid && ld_ev_valid[l] && ((32'(l) == 0) ||
          ((ld_ev_valid & ((NL'(1) << l) - NL'(1))) == '0))) begin
        ld_ev_ready[l] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_ev_q <= '0;
    end else begin
      chan_ev_q <= '0;
      if (own_ev_valid) begin
        chan_ev_q <= own_ev;
      end else begin
        for (int unsigned l = 0; l < NL; l++) begin
          if (ld_ev_ready[l]) begin
            chan_ev_q <= ld_ev[l];
          end
        end
        if (pr_ev_ready) begin
          chan_ev_q <= pr_ev;
        end
      end
    end
  end

  assign chan_ev_o = chan_ev_q;

  // ------------------------------------------------------------------------------------------
  // Submodules
  // ------------------------------------------------------------------------------------------
  for (genvar l = 0; l < NL; l++) begin : g_ld
    acg_chan_ld #(
        .CFG(CFG),
        .ctx_req_t(ctx_req_t),
        .ctx_beat_t(ctx_beat_t),
        .chan_ev_t(chan_ev_t)
    ) u_ld (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .ctx_req_valid_i(ctx_req_valid_i[l]),
        .ctx_req_ready_o(ctx_req_ready_o[l]),
        .ctx_req_i      (ctx_req_i[l]),
        .ctx_beat_o     (ctx_beat_o[l]),
        .ep_start_i     (ep_start_q),
        .apply_i        (apply),
        .shadow_ok_i    (shadow_ok),
        .nco_valid_i    (nco_vld_q),
        .acc_o          (ld_acc[l]),
        .acc_chan_o     (ld_acc_chan[l]),
        .apply_clr_o    (ld_apply_clr[l]),
        .apply_chan_o   (ld_apply_chan[l]),
        .apply_err_o    (ld_apply_err[l]),
        .ev_valid_o     (ld_ev_valid[l]),
        .ev_o           (ld_ev[l]),
        .ev_ready_i     (ld_ev_ready[l]),
        .st_rd_req_o    (ld_st_req[l]),
        .st_rd_addr_o   (ld_st_addr[l]),
        .st_rd_gnt_i    (ld_st_gnt[l]),
        .st_rd_data_i   (st_rd_data),
        .cf_rd_req_o    (ld_cf_req[l]),
        .cf_rd_addr_o   (ld_cf_addr[l]),
        .cf_rd_nco_o    (ld_cf_nco[l]),
        .cf_rd_gnt_i    (ld_cf_gnt[l]),
        .cf_rd_data_i   (cf_rd_data),
        .nco_rd_data_i  (nco_rd_data),
        .cf_wr_req_o    (ld_cw_req[l]),
        .cf_wr_addr_o   (ld_cw_addr[l]),
        .cf_wr_data_o   (ld_cw_data[l])
    );
  end

  acg_chan_prop #(
      .CFG(CFG),
      .chan_ev_t(chan_ev_t),
      .prop_req_t(prop_req_t)
  ) u_prop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .prop_valid_i(prop_valid_i),
      .prop_ready_o(prop_ready_o),
      .prop_i      (prop_i),
      .busy_o      (prop_busy_o),
      .err_o       (prop_err_o),
      .st_i        (st),
      .gen_i       (gen),
      .st_rd_req_o (pr_st_rd_req),
      .st_rd_addr_o(pr_st_rd_addr),
      .st_rd_gnt_i (pr_st_rd_gnt),
      .st_rd_data_i(st_rd_data),
      .cf_rd_req_o (pr_cf_rd_req),
      .cf_rd_addr_o(pr_cf_rd_addr),
      .cf_rd_gnt_i (pr_cf_rd_gnt),
      .cf_rd_data_i(cf_rd_data),
      .st_wr_req_o (pr_wr_req),
      .st_wr_pend_o(pr_wr_pend),
      .st_wr_addr_o(pr_wr_addr),
      .st_wr_data_o(pr_wr_data),
      .st_wr_gnt_i (pr_wr_gnt),
      .ev_valid_o  (pr_ev_valid),
      .ev_o        (pr_ev),
      .ev_ready_i  (pr_ev_ready)
  );

  acg_chan_wb #(
      .CFG(CFG),
      .ctx_wb_t(ctx_wb_t)
  ) u_wb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wb_valid_i(wb_valid_i),
      .wb_ready_o(wb_ready_o),
      .wb_i      (wb_i),
      .st_i      (st),
      .gen_i     (gen),
      .cap_o     (cap_valid),
      .cap_chan_o(cap_chan),
      .ovr_o     (ovr_valid),
      .ovr_chan_o(ovr_chan),
      .wr_req_o  (wb_wr_req),
      .wr_addr_o (wb_wr_addr),
      .wr_data_o (wb_wr_data),
      .wr_drop_o (wb_wr_drop),
      .wr_gnt_i  (wb_wr_gnt)
  );

  acg_chan_init #(
      .CFG(CFG),
      .chan_ev_t(chan_ev_t),
      .ho_req_t(ho_req_t)
  ) u_init (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (init_req),
      .kind_i      (init_kind),
      .chan_i      (init_chan),
      .gen_i       (init_gen),
      .ho_i        (ho_i),
      .tpl_i       (tpl[ho_i.tpl[$clog2(TPL)-1:0]]),
      .busy_o      (init_busy),
      .rst_busy_o  (init_rst_busy),
      .done_o      (init_done),
      .done_ev_o   (init_ev),
      .done_ack_i  (init_done_ack),
      .chk_wr_o    (in_chk_wr),
      .chk_chan_o  (in_chk_chan),
      .chk_o       (in_chk),
      .st_rd_req_o (in_st_rd_req),
      .st_rd_addr_o(in_st_rd_addr),
      .st_rd_gnt_i (in_st_rd_gnt),
      .st_wr_req_o (in_st_wr_req),
      .st_wr_addr_o(in_st_wr_addr),
      .st_wr_data_o(in_st_wr_data),
      .st_wr_gnt_i (in_st_wr_req),
      .st_rd_data_i(st_rd_data),
      .cf_rd_req_o (in_cf_rd_req),
      .cf_rd_addr_o(in_cf_rd_addr),
      .cf_rd_gnt_i (in_cf_rd_gnt),
      .cf_wr_req_o (in_cf_wr_req),
      .cf_wr_addr_o(in_cf_wr_addr),
      .cf_wr_data_o(in_cf_wr_data),
      .cf_wr_gnt_i (in_cf_wr_gnt),
      .cf_rd_data_i(cf_rd_data)
  );

  acg_chan_own #(
      .CFG(CFG),
      .chan_ev_t(chan_ev_t),
      .ho_rsp_t(ho_rsp_t)
  ) u_own (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_valid_i       (op_valid),
      .op_chan_i        (op_chan),
      .op_cmd_i         (op_cmd),
      .op_done_o        (op_done),
      .op_err_o         (op_err),
      .ho_valid_i       (ho_valid_i),
      .ho_ready_o       (ho_ready_o),
      .ho_job_i         (ho_i.job_id),
      .ho_en_i          (ho_en),
      .ho_block_i       (h_busy || init_rst_busy),
      .ho_rsp_o         (ho_rsp_o),
      .init_busy_i      (init_busy),
      .init_req_o       (init_req),
      .init_kind_o      (init_kind),
      .init_chan_o      (init_chan),
      .init_gen_o       (init_gen),
      .init_done_i      (init_done),
      .init_ev_i        (init_ev),
      .init_done_ack_o  (init_done_ack),
      .sched_idle_i     (sched_idle_i),
      .ev_valid_o       (own_ev_valid),
      .ev_o             (own_ev),
      .ev_ready_i       (own_ev_ready),
      .shadow_ok_i      (shadow_ok),
      .cap_valid_i      (cap_valid),
      .cap_chan_i       (cap_chan),
      .ovr_valid_i      (ovr_valid),
      .ovr_chan_i       (ovr_chan),
      .apply_clr_i      (ld_apply_clr),
      .apply_chan_i     (ld_apply_chan),
      .apply_err_i      (ld_apply_err),
      .shadow_err_i     (shadow_err),
      .shadow_err_chan_i(shadow_err_chan),
      .w1c_valid_i      (w1c_valid),
      .w1c_chan_i       (w1c_chan),
      .w1c_mask_i       (w1c_mask),
      .st_o             (st),
      .owner_o          (owner),
      .gen_o            (gen),
      .upd_pending_o    (upd_pending),
      .apply_o          (apply),
      .sticky_o         (sticky),
      .free_o           (free),
      .run_o            (run_o),
      .ho_count_o       (ho_count),
      .ho_fail_o        (ho_fail)
  );

  acg_chan_regs #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .BASE_ADDR(BASE_ADDR)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .op_valid_o       (op_valid),
      .op_chan_o        (op_chan),
      .op_cmd_o         (op_cmd),
      .op_done_i        (op_done),
      .op_err_i         (op_err),
      .w1c_valid_o      (w1c_valid),
      .w1c_chan_o       (w1c_chan),
      .w1c_mask_o       (w1c_mask),
      .shadow_err_o     (shadow_err),
      .shadow_err_chan_o(shadow_err_chan),
      .busy_o           (h_busy),
      .ho_en_o          (ho_en),
      .init_busy_i      (init_busy),
      .st_i             (st),
      .owner_i          (owner),
      .gen_i            (gen),
      .upd_pending_i    (upd_pending),
      .apply_i          (apply),
      .sticky_i         (sticky),
      .free_i           (free),
      .run_i            (run_o),
      .ho_count_i       (ho_count),
      .ho_fail_i        (ho_fail),
      .tpl_o            (tpl),
      .chk_wr_o         (h_chk_wr),
      .chk_chan_o       (h_chk_chan),
      .chk_mask_o       (h_chk_mask),
      .chk_o            (h_chk),
      .st_rd_req_o      (h_st_rd_req),
      .st_rd_addr_o     (h_st_rd_addr),
      .st_rd_gnt_i      (h_st_rd_gnt),
      .st_rd_data_i     (st_rd_data),
      .st_wr_req_o      (h_st_wr_req),
      .st_wr_addr_o     (h_st_wr_addr),
      .st_wr_data_o     (h_st_wr_data),
      .st_wr_gnt_i      (h_st_wr_gnt),
      .cf_rd_req_o      (h_cf_rd_req),
      .cf_rd_addr_o     (h_cf_rd_addr),
      .cf_rd_gnt_i      (h_cf_rd_gnt),
      .cf_rd_data_i     (cf_rd_data),
      .cf_wr_req_o      (h_cf_wr_req),
      .cf_wr_addr_o     (h_cf_wr_addr),
      .cf_wr_data_o     (h_cf_wr_data),
      .cf_wr_gnt_i      (h_cf_wr_gnt)
  );

  // Assertions
`ifndef SYNTHESIS
  a_ev_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {own_ev_ready, ld_ev_ready, pr_ev_ready}
  ))
  else $error("acg_chan: two events taken in one cycle");

  for (genvar l = 0; l < NL; l++) begin : g_lane_chk
    a_no_load_while_wb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_req_valid_i[l] |-> !(wb_valid_i[l] && (wb_i[l].chan == ctx_req_i[l].chan) &&
        (wb_i[l].gen == ctx_req_i[l].gen)))
    else $error("acg_chan: load of a channel whose write-back is not complete");
  end

  // INIT length (channel chapter, Throughput and latency): its steps (8 or 14) take at most
  // 24 cycles of their own; every further cycle is one in which a load's read, a commit copy
  // or a host access forced before the INIT held a port the step needs. Each load takes at
  // most 21 such cycles (14 reads, 7 copies), each forced host access at most 2.
  localparam int unsigned INIT_OWN_MAX = 24;
  localparam int unsigned INIT_LD_MAX = 21;

  logic       init_job;
  logic       init_lost;
  logic [9:0] init_cyc_q;
  logic [9:0] init_lost_q;
  logic [5:0] init_loads_q;

  assign init_job = init_busy && !init_rst_busy && !init_done;
  assign init_lost = init_job && (
      (in_st_rd_req && !in_st_rd_gnt) || (in_cf_rd_req && !in_cf_rd_gnt) ||
      (in_cf_wr_req && !in_cf_wr_gnt));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_cyc_q   <= '0;
      init_lost_q  <= '0;
      init_loads_q <= '0;
    end else if (!init_job) begin
      init_cyc_q   <= '0;
      init_lost_q  <= '0;
      // Loads in progress when an INIT starts count as meeting it.
      init_loads_q <= 6'(NL);
    end else begin
      init_cyc_q   <= init_cyc_q + 10'd1;
      init_lost_q  <= init_lost_q + 10'(init_lost);
      init_loads_q <= init_loads_q + 6'($countones(ld_acc));
    end
  end

  a_init_own_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      init_cyc_q <= 10'(INIT_OWN_MAX) + init_lost_q)
  else $error("acg_chan: INIT took more than 24 cycles besides those the loads took");

  a_init_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(init_lost_q) <= INIT_LD_MAX * 32'(init_loads_q) + 2)
  else $error("acg_chan: INIT waited more than its loads and a forced host access explain");

  // A held write-back beat of an old generation is granted the port but never written.
  a_no_stale_wb_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_wr_gnt && wb_wr_drop) |-> !st_wr_keep)
  else $error("acg_chan: write-back beat of an old generation written");

  // A write-back beat held for its write is never read before it is written (host reads wait).
  a_no_read_of_held_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_rd_en && wb_wr_req && !wb_wr_drop) |-> (st_rd_addr != wb_wr_addr))
  else $error("acg_chan: state read of a word whose write-back write is pending");
`endif

endmodule
