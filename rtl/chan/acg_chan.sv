// acg_chan: channel state unit (core clock).
// Function: channel control and its context path: the ownership arbiter (acg_chan_own), the
//   initialization sequencer (acg_chan_init) and the host access (acg_chan_regs), and the
//   context path (acg_chan_ctx): state, configuration and NCO shadow RAMs with their port
//   arbitration, per-lane context loaders with the shadow commit, write-back acceptance, the
//   loop engine's configuration reads, the power controller's propagate requests and the
//   event multiplexer to the scheduler.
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
  localparam int unsigned TPL = (NCH >= 64) ? 4 : 2;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan: invalid configuration");
  end
  if (NCH < 2) begin : g_nch_check
    $error("acg_chan: at least two channels");
  end

  // ------------------------------------------------------------------------------------------
  // Signals
  // ------------------------------------------------------------------------------------------
  // RAM read data
  logic           [   BW-1:0]             st_rd_data;
  logic           [   BW-1:0]             cf_rd_data;
  // Context path: loads accepted, commit results, boundary captures, overruns
  logic           [   NL-1:0]             ld_acc;
  logic           [   NL-1:0]             ld_apply_clr;
  logic           [   NL-1:0][  IDXW-1:0] ld_apply_chan;
  logic           [   NL-1:0]             ld_apply_err;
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
  logic           [  NCH-1:0]             shadow_ok;

  // ------------------------------------------------------------------------------------------
  // Context path: RAMs, port arbitration, loaders, write-back, engine reads, propagation,
  // events to the scheduler
  // ------------------------------------------------------------------------------------------
  acg_chan_ctx #(
      .CFG         (CFG),
      .ctx_req_t   (ctx_req_t),
      .ctx_beat_t  (ctx_beat_t),
      .ctx_wb_t    (ctx_wb_t),
      .cfg_rd_req_t(cfg_rd_req_t),
      .nco_wb_t    (nco_wb_t),
      .chan_ev_t   (chan_ev_t),
      .prop_req_t  (prop_req_t)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctx_req_valid_i(ctx_req_valid_i),
      .ctx_req_ready_o(ctx_req_ready_o),
      .ctx_req_i      (ctx_req_i),
      .ctx_beat_o     (ctx_beat_o),
      .wb_valid_i     (wb_valid_i),
      .wb_ready_o     (wb_ready_o),
      .wb_i           (wb_i),
      .cfg_rd_valid_i (cfg_rd_valid_i),
      .cfg_rd_ready_o (cfg_rd_ready_o),
      .cfg_rd_i       (cfg_rd_i),
      .cfg_rd_beat_o  (cfg_rd_beat_o),
      .nco_wb_i       (nco_wb_i),
      .chan_ev_o      (chan_ev_o),
      .prop_valid_i   (prop_valid_i),
      .prop_ready_o   (prop_ready_o),
      .prop_i         (prop_i),
      .prop_busy_o    (prop_busy_o),
      .prop_err_o     (prop_err_o),
      .st_i           (st),
      .gen_i          (gen),
      .apply_i        (apply),
      .own_ev_valid_i (own_ev_valid),
      .own_ev_i       (own_ev),
      .own_ev_ready_o (own_ev_ready),
      .cap_valid_o    (cap_valid),
      .cap_chan_o     (cap_chan),
      .ovr_valid_o    (ovr_valid),
      .ovr_chan_o     (ovr_chan),
      .apply_clr_o    (ld_apply_clr),
      .apply_chan_o   (ld_apply_chan),
      .apply_err_o    (ld_apply_err),
      .shadow_ok_o    (shadow_ok),
      .ld_acc_o       (ld_acc),
      .init_req_i     (init_req),
      .init_kind_i    (init_kind),
      .init_chan_i    (init_chan),
      .init_busy_i    (init_busy),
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
      .in_chk_wr_i    (in_chk_wr),
      .in_chk_chan_i  (in_chk_chan),
      .in_chk_i       (in_chk),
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
      .h_chk_wr_i     (h_chk_wr),
      .h_chk_chan_i   (h_chk_chan),
      .h_chk_mask_i   (h_chk_mask),
      .h_chk_i        (h_chk),
      .st_rd_data_o   (st_rd_data),
      .cf_rd_data_o   (cf_rd_data)
  );


  // ------------------------------------------------------------------------------------------
  // Submodules
  // ------------------------------------------------------------------------------------------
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

`endif

endmodule
