// acg_chan_ctx: context path of the channel unit (core clock).
// Function: the state RAM (dynamic context, word 8 c + b), the configuration RAM (bank k = 0
//   active, 1 shadow, word 8 (NCH k + c) + b) and the NCO shadow RAM with the loop engine's
//   write-back acceptance, all through acg_ram_1r1w, and their port arbitration (acg_chan_arb);
//   the per-lane context loaders with the shadow commit at the epoch start (acg_chan_ld) and
//   the per-channel EP_START, NCO-valid and shadow-check flags they use (acg_chan_flags); the
//   write-back acceptance (acg_chan_wb); the loop engine's configuration read sequencer
//   (acg_chan_cfg_rd); the power controller's propagate requests (acg_chan_prop); the event
//   multiplexer to the scheduler (ownership first, then the loaders' commit events, then the
//   propagation events).
// Latency: context beats two cycles after each granted read; engine configuration beats two
//   cycles after each granted read; events one cycle after they are taken.
// Handshakes: ctx_req, wb, cfg_rd and prop valid/ready; ctx_beat, cfg_rd_beat, nco_wb,
//   chan_ev and the ownership event valid only (own_ev_ready_o the cycle it is taken); the
//   initialization and host RAM ports request/grant as acg_chan_arb.
module acg_chan_ctx #(
    parameter  acg_pkg::acg_cfg_t CFG          = acg_pkg::ACG_CFG_MAIN,
    parameter  type               ctx_req_t    = acg_pkg::acg_ctx_req_t,
    parameter  type               ctx_beat_t   = acg_pkg::acg_ctx_beat_t,
    parameter  type               ctx_wb_t     = acg_pkg::acg_ctx_wb_t,
    parameter  type               cfg_rd_req_t = acg_pkg::acg_cfg_rd_req_t,
    parameter  type               nco_wb_t     = acg_pkg::acg_nco_wb_t,
    parameter  type               chan_ev_t    = acg_pkg::acg_chan_ev_t,
    parameter  type               prop_req_t   = acg_pkg::acg_prop_req_t,
    localparam int unsigned       NCH          = CFG.num_chan,
    localparam int unsigned       NL           = CFG.num_lanes,
    localparam int unsigned       IDXW         = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       BW           = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       SAW          = IDXW + 3,
    localparam int unsigned       CAW          = IDXW + 4,
    localparam int unsigned       CHK_W        = acg_chan_pkg::CHK_W
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Lane context ports, one per lane
    input logic [NL-1:0] ctx_req_valid_i,
    output logic [NL-1:0] ctx_req_ready_o,
    input ctx_req_t [NL-1:0] ctx_req_i,
    output ctx_beat_t [NL-1:0] ctx_beat_o,
    input logic [NL-1:0] wb_valid_i,
    output logic [NL-1:0] wb_ready_o,
    input ctx_wb_t [NL-1:0] wb_i,
    // Loop engine
    input logic cfg_rd_valid_i,
    output logic cfg_rd_ready_o,
    input cfg_rd_req_t cfg_rd_i,
    output ctx_beat_t cfg_rd_beat_o,
    input nco_wb_t nco_wb_i,
    // Scheduler
    output chan_ev_t chan_ev_o,
    // Power control: propagate requests
    input logic prop_valid_i,
    output logic prop_ready_o,
    input prop_req_t prop_i,
    output logic prop_busy_o,
    output logic prop_err_o,
    // Ownership arbiter: channel state, generation, pending commits and its event
    input acg_chan_pkg::acg_chan_st_e [NCH-1:0] st_i,
    input logic [NCH-1:0][acg_pkg::GEN_W-1:0] gen_i,
    input logic [NCH-1:0] apply_i,
    input logic own_ev_valid_i,
    input chan_ev_t own_ev_i,
    output logic own_ev_ready_o,
    // To the ownership arbiter: boundary captures, overruns, commit results, shadow checks
    output logic cap_valid_o,
    output logic [IDXW-1:0] cap_chan_o,
    output logic ovr_valid_o,
    output logic [IDXW-1:0] ovr_chan_o,
    output logic [NL-1:0] apply_clr_o,
    output logic [NL-1:0][IDXW-1:0] apply_chan_o,
    output logic [NL-1:0] apply_err_o,
    output logic [NCH-1:0] shadow_ok_o,
    output logic [NL-1:0] ld_acc_o,  // load accepted
    // Initialization sequencer: restart of a channel's flags, RAM ports, shadow-check write
    input logic init_req_i,
    input acg_chan_pkg::acg_init_kind_e init_kind_i,
    input logic [IDXW-1:0] init_chan_i,
    input logic init_busy_i,
    input logic in_st_rd_req_i,
    input logic [SAW-1:0] in_st_rd_addr_i,
    output logic in_st_rd_gnt_o,
    input logic in_st_wr_req_i,
    input logic [SAW-1:0] in_st_wr_addr_i,
    input logic [BW-1:0] in_st_wr_data_i,
    input logic in_cf_rd_req_i,
    input logic [CAW-1:0] in_cf_rd_addr_i,
    output logic in_cf_rd_gnt_o,
    input logic in_cf_wr_req_i,
    input logic [CAW-1:0] in_cf_wr_addr_i,
    input logic [BW-1:0] in_cf_wr_data_i,
    output logic in_cf_wr_gnt_o,
    input logic in_chk_wr_i,
    input logic [IDXW-1:0] in_chk_chan_i,
    input logic [CHK_W-1:0] in_chk_i,
    // Host access: RAM ports and shadow-check write
    input logic h_busy_i,
    input logic h_st_rd_req_i,
    input logic [SAW-1:0] h_st_rd_addr_i,
    output logic h_st_rd_gnt_o,
    input logic h_st_wr_req_i,
    input logic [SAW-1:0] h_st_wr_addr_i,
    input logic [BW-1:0] h_st_wr_data_i,
    output logic h_st_wr_gnt_o,
    input logic h_cf_rd_req_i,
    input logic [CAW-1:0] h_cf_rd_addr_i,
    output logic h_cf_rd_gnt_o,
    input logic h_cf_wr_req_i,
    input logic [CAW-1:0] h_cf_wr_addr_i,
    input logic [BW-1:0] h_cf_wr_data_i,
    output logic h_cf_wr_gnt_o,
    input logic h_chk_wr_i,
    input logic [IDXW-1:0] h_chk_chan_i,
    input logic [CHK_W-1:0] h_chk_mask_i,
    input logic [CHK_W-1:0] h_chk_i,
    // RAM read data (one cycle after a granted read)
    output logic [BW-1:0] st_rd_data_o,
    output logic [BW-1:0] cf_rd_data_o
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned NCOW = 2 * NCO_W + 2;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_ctx: invalid configuration");
  end
  if (NCH < 2) begin : g_nch_check
    $error("acg_chan_ctx: at least two channels");
  end

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // RAM ports
  logic                          st_rd_en;
  logic     [ SAW-1:0]           st_rd_addr;
  logic                          st_wr_en;
  logic     [ SAW-1:0]           st_wr_addr;
  logic     [  BW-1:0]           st_wr_data;
  logic                          cf_rd_en;
  logic     [ CAW-1:0]           cf_rd_addr;
  logic                          cf_wr_en;
  logic     [ CAW-1:0]           cf_wr_addr;
  logic     [  BW-1:0]           cf_wr_data;
  logic                          nco_rd_en;
  logic     [IDXW-1:0]           nco_rd_addr;
  logic     [NCOW-1:0]           nco_rd_data;
  logic                          nco_wr_en;
  // Loaders
  logic     [  NL-1:0]           ld_st_req;
  logic     [  NL-1:0][ SAW-1:0] ld_st_addr;
  logic     [  NL-1:0]           ld_st_gnt;
  logic     [  NL-1:0]           ld_cf_req;
  logic     [  NL-1:0][ CAW-1:0] ld_cf_addr;
  logic     [  NL-1:0]           ld_cf_nco;
  logic     [  NL-1:0]           ld_cf_gnt;
  logic     [  NL-1:0]           ld_cw_req;
  logic     [  NL-1:0][ CAW-1:0] ld_cw_addr;
  logic     [  NL-1:0][  BW-1:0] ld_cw_data;
  logic     [  NL-1:0]           ld_ev_valid;
  chan_ev_t [  NL-1:0]           ld_ev;
  logic     [  NL-1:0]           ld_ev_ready;
  // Write-back
  logic                          wb_wr_req;
  logic     [ SAW-1:0]           wb_wr_addr;
  logic     [  BW-1:0]           wb_wr_data;
  logic                          wb_wr_gnt;
  logic                          wb_wr_drop;
  logic                          st_wr_keep;
  // Per-channel flags
  logic     [ NCH-1:0]           ep_start;
  logic     [ NCH-1:0]           nco_vld;
  // Engine configuration reads
  logic                          er_req;
  logic     [ CAW-1:0]           er_addr;
  logic                          er_gnt;
  // Events to the scheduler
  chan_ev_t                      chan_ev_q;
  // Propagation
  logic                          pr_st_rd_req;
  logic     [ SAW-1:0]           pr_st_rd_addr;
  logic                          pr_st_rd_gnt;
  logic                          pr_cf_rd_req;
  logic     [ CAW-1:0]           pr_cf_rd_addr;
  logic                          pr_cf_rd_gnt;
  logic                          pr_wr_req;
  logic     [ SAW-1:0]           pr_wr_addr;
  logic     [  BW-1:0]           pr_wr_data;
  logic                          pr_wr_gnt;
  logic                          pr_wr_pend;
  logic                          pr_ev_valid;
  chan_ev_t                      pr_ev;
  logic                          pr_ev_ready;
  logic     [  NL-1:0][IDXW-1:0] ld_acc_chan;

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
      .rd_data_o(st_rd_data_o)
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
      .rd_data_o(cf_rd_data_o)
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
      (nco_wb_i.gen == gen_i[IDXW'(nco_wb_i.chan)]) &&
      ((st_i[IDXW'(nco_wb_i.chan)] == CH_RUN) || (st_i[IDXW'(nco_wb_i.chan)] == CH_STOPPING));

  // ------------------------------------------------------------------------------------------
  // RAM port arbitration
  // ------------------------------------------------------------------------------------------
  acg_chan_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_st_rd_req_i (in_st_rd_req_i),
      .in_st_rd_addr_i(in_st_rd_addr_i),
      .in_st_rd_gnt_o (in_st_rd_gnt_o),
      .in_st_wr_req_i (in_st_wr_req_i),
      .in_st_wr_addr_i(in_st_wr_addr_i),
      .in_st_wr_data_i(in_st_wr_data_i),
      .in_cf_rd_req_i (in_cf_rd_req_i),
      .in_cf_rd_addr_i(in_cf_rd_addr_i),
      .in_cf_rd_gnt_o (in_cf_rd_gnt_o),
      .in_cf_wr_req_i (in_cf_wr_req_i),
      .in_cf_wr_addr_i(in_cf_wr_addr_i),
      .in_cf_wr_data_i(in_cf_wr_data_i),
      .in_cf_wr_gnt_o (in_cf_wr_gnt_o),
      .init_busy_i    (init_busy_i),
      .h_busy_i       (h_busy_i),
      .h_st_rd_req_i  (h_st_rd_req_i),
      .h_st_rd_addr_i (h_st_rd_addr_i),
      .h_st_rd_gnt_o  (h_st_rd_gnt_o),
      .h_st_wr_req_i  (h_st_wr_req_i),
      .h_st_wr_addr_i (h_st_wr_addr_i),
      .h_st_wr_data_i (h_st_wr_data_i),
      .h_st_wr_gnt_o  (h_st_wr_gnt_o),
      .h_cf_rd_req_i  (h_cf_rd_req_i),
      .h_cf_rd_addr_i (h_cf_rd_addr_i),
      .h_cf_rd_gnt_o  (h_cf_rd_gnt_o),
      .h_cf_wr_req_i  (h_cf_wr_req_i),
      .h_cf_wr_addr_i (h_cf_wr_addr_i),
      .h_cf_wr_data_i (h_cf_wr_data_i),
      .h_cf_wr_gnt_o  (h_cf_wr_gnt_o),
      .ld_acc_i       (ld_acc_o),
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
  // Loop engine configuration reads
  // ------------------------------------------------------------------------------------------
  acg_chan_cfg_rd #(
      .CFG         (CFG),
      .cfg_rd_req_t(cfg_rd_req_t),
      .ctx_beat_t  (ctx_beat_t)
  ) u_cfg_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_rd_valid_i(cfg_rd_valid_i),
      .cfg_rd_ready_o(cfg_rd_ready_o),
      .cfg_rd_i      (cfg_rd_i),
      .cfg_rd_beat_o (cfg_rd_beat_o),
      .rd_req_o      (er_req),
      .rd_addr_o     (er_addr),
      .rd_gnt_i      (er_gnt),
      .rd_data_i     (cf_rd_data_o)
  );

  // ------------------------------------------------------------------------------------------
  // Per-channel flags: EP_START mirror, NCO shadow valid, shadow check flags
  // ------------------------------------------------------------------------------------------
  acg_chan_flags #(
      .CFG(CFG)
  ) u_flags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_acc_i     (ld_acc_o),
      .ld_acc_chan_i(ld_acc_chan),
      .cap_valid_i  (cap_valid_o),
      .cap_chan_i   (cap_chan_o),
      .nco_wr_i     (nco_wr_en),
      .nco_chan_i   (IDXW'(nco_wb_i.chan)),
      .init_req_i   (init_req_i),
      .init_kind_i  (init_kind_i),
      .init_chan_i  (init_chan_i),
      .in_chk_wr_i  (in_chk_wr_i),
      .in_chk_chan_i(in_chk_chan_i),
      .in_chk_i     (in_chk_i),
      .h_chk_wr_i   (h_chk_wr_i),
      .h_chk_chan_i (h_chk_chan_i),
      .h_chk_mask_i (h_chk_mask_i),
      .h_chk_i      (h_chk_i),
      .ep_start_o   (ep_start),
      .nco_vld_o    (nco_vld),
      .shadow_ok_o  (shadow_ok_o)
  );

  // ------------------------------------------------------------------------------------------
  // Events to the scheduler: ownership first, then the loaders' commit events, then the
  // propagation events
  // ------------------------------------------------------------------------------------------
  assign pr_ev_ready = pr_ev_valid && !own_ev_valid_i && (ld_ev_valid == '0);

  always_comb begin
    own_ev_ready_o = own_ev_valid_i;
    ld_ev_ready    = '0;
    for (int l = NL - 1; l >= 0; l--) begin
      if (!own_ev_valid_i && ld_ev_valid[l] && ((32'(l) == 0) ||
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
      if (own_ev_valid_i) begin
        chan_ev_q <= own_ev_i;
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
        .ep_start_i     (ep_start),
        .apply_i        (apply_i),
        .shadow_ok_i    (shadow_ok_o),
        .nco_valid_i    (nco_vld),
        .acc_o          (ld_acc_o[l]),
        .acc_chan_o     (ld_acc_chan[l]),
        .apply_clr_o    (apply_clr_o[l]),
        .apply_chan_o   (apply_chan_o[l]),
        .apply_err_o    (apply_err_o[l]),
        .ev_valid_o     (ld_ev_valid[l]),
        .ev_o           (ld_ev[l]),
        .ev_ready_i     (ld_ev_ready[l]),
        .st_rd_req_o    (ld_st_req[l]),
        .st_rd_addr_o   (ld_st_addr[l]),
        .st_rd_gnt_i    (ld_st_gnt[l]),
        .st_rd_data_i   (st_rd_data_o),
        .cf_rd_req_o    (ld_cf_req[l]),
        .cf_rd_addr_o   (ld_cf_addr[l]),
        .cf_rd_nco_o    (ld_cf_nco[l]),
        .cf_rd_gnt_i    (ld_cf_gnt[l]),
        .cf_rd_data_i   (cf_rd_data_o),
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
      .st_i        (st_i),
      .gen_i       (gen_i),
      .st_rd_req_o (pr_st_rd_req),
      .st_rd_addr_o(pr_st_rd_addr),
      .st_rd_gnt_i (pr_st_rd_gnt),
      .st_rd_data_i(st_rd_data_o),
      .cf_rd_req_o (pr_cf_rd_req),
      .cf_rd_addr_o(pr_cf_rd_addr),
      .cf_rd_gnt_i (pr_cf_rd_gnt),
      .cf_rd_data_i(cf_rd_data_o),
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
      .st_i      (st_i),
      .gen_i     (gen_i),
      .cap_o     (cap_valid_o),
      .cap_chan_o(cap_chan_o),
      .ovr_o     (ovr_valid_o),
      .ovr_chan_o(ovr_chan_o),
      .wr_req_o  (wb_wr_req),
      .wr_addr_o (wb_wr_addr),
      .wr_data_o (wb_wr_data),
      .wr_drop_o (wb_wr_drop),
      .wr_gnt_i  (wb_wr_gnt)
  );

  // Assertions
`ifndef SYNTHESIS
  a_ev_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {own_ev_ready_o, ld_ev_ready, pr_ev_ready}
  ))
  else $error("acg_chan_ctx: two events taken in one cycle");

  for (genvar l = 0; l < NL; l++) begin : g_lane_chk
    a_no_load_while_wb :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_req_valid_i[l] |-> !(wb_valid_i[l] && (wb_i[l].chan == ctx_req_i[l].chan) &&
        (wb_i[l].gen == ctx_req_i[l].gen)))
    else $error("acg_chan_ctx: load of a channel whose write-back is not complete");
  end

  // A held write-back beat of an old generation is granted the port but never written.
  a_no_stale_wb_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_wr_gnt && wb_wr_drop) |-> !st_wr_keep)
  else $error("acg_chan_ctx: write-back beat of an old generation written");

  // A write-back beat held for its write is never read before it is written (host reads wait).
  a_no_read_of_held_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_rd_en && wb_wr_req && !wb_wr_drop) |-> (st_rd_addr != wb_wr_addr))
  else $error("acg_chan_ctx: state read of a word whose write-back write is pending");
`endif

endmodule
