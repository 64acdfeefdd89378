// acg_pwr_core: core-domain power controller (duty-cycled tracking idle and quiesce).
// Function: phases RUN, PARK, IDLE, PROP, RELEASE (power chapter). RUN counts R epoch closes
//   of the reference channel (lane slot ends); PARK raises the scheduler's park_o and waits
//   for parked_i and an idle loop engine; IDLE counts reference epochs k on the reference
//   band's write index (PWR_CTRL.G held from the run phase); PROP scans the running
//   channels one a cycle and sends one propagate request each (gap k: G, or more after a
//   quiesce); RELEASE keeps park_o for REL_CYCLES so that the scheduler has taken the last
//   CHEV_PROP, then drops it. A quiesce request (quiesce_req_i, already synchronized into the
//   core domain by the register block) parks the same way; quiesce_done_o is high in IDLE
//   while it is requested and no job runs.
//   work_pending_o feeds QACTIVE, job_running_o the register block's deny decision.
//   lane_clk_en_o (an extra enable of the lanes' clock gates) falls with the entry into IDLE
//   and rises at the edge at which park_o falls, one cycle before the scheduler can grant.
// Latency: quiesce_done_o, work_pending_o, job_running_o, park_o, jobq_quiesce_o and
//   lane_clk_en_o are flops.
//   Register answers one cycle after the request.
// Handshakes: prop_valid_o / prop_ready_i (request held until taken); done_i, wstat_i,
//   busy and run inputs are levels or valid-only; register port as acg_pkg.
module acg_pwr_core #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h6_1000,
    localparam int unsigned                                 NCH       = CFG.num_chan,
    localparam int unsigned                                 NL        = CFG.num_lanes,
    localparam int unsigned                                 NP        = CFG.num_ports
) (
    // Clock and reset (core)
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Register port (0x61000 - 0x61FFF)
    input  req_t                               reg_req_i,
    output rsp_t                               reg_rsp_o,
    // Quiesce: request (core-domain level), answers (flops, synchronized by the register block)
    input  logic                               quiesce_req_i,
    output logic                               quiesce_done_o,
    output logic                               work_pending_o,
    output logic                               job_running_o,
    // Scheduler: park at each channel's boundary; slot ends of the lanes
    output logic                               park_o,
    input  logic                               parked_i,
    // Lane and code-generator clock enable: low while parked for an idle or a quiesce
    output logic                               lane_clk_en_o,
    input  acg_pkg::acg_slot_done_t  [ NL-1:0] done_i,
    // Writer status of the bands
    input  acg_pkg::acg_sbuf_wstat_t [ NP-1:0] wstat_i,
    // Loop engine (and lock unit) work in flight
    input  logic                               trk_busy_i,
    // Job queue and acquisition engine
    output logic                               jobq_quiesce_o,
    input  logic                               jobq_busy_i,
    input  logic                               jobq_pending_i,
    input  logic                               acq_busy_i,
    // Channel unit: channels in RUN, propagate requests
    input  logic                     [NCH-1:0] run_i,
    output logic                               prop_valid_o,
    input  logic                               prop_ready_i,
    output acg_pkg::acg_prop_req_t             prop_o,
    input  logic                               prop_busy_i,
    input  logic                               prop_err_i
);

  import acg_pkg::*;

  localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam int unsigned BW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned GW = PROP_G_W;
  localparam int unsigned REL_CYCLES = 4;  // event through the channel unit and the scheduler
  localparam int unsigned WORD_W = 10;  // word offset inside the 4 KiB window

  typedef enum logic [2:0] {
    PH_RUN     = 3'd0,
    PH_PARK    = 3'd1,
    PH_IDLE    = 3'd2,
    PH_PROP    = 3'd3,
    PH_RELEASE = 3'd4
  } phase_e;

  // Register word offsets
  localparam logic [WORD_W-1:0] W_CTRL = WORD_W'(10'h000 >> 2);
  localparam logic [WORD_W-1:0] W_REF = WORD_W'(10'h004 >> 2);
  localparam logic [WORD_W-1:0] W_REF_EPS = WORD_W'(10'h008 >> 2);
  localparam logic [WORD_W-1:0] W_STATUS = WORD_W'(10'h00C >> 2);
  localparam logic [WORD_W-1:0] W_GAP = WORD_W'(10'h010 >> 2);
  localparam logic [WORD_W-1:0] W_PERIODS = WORD_W'(10'h014 >> 2);
  localparam logic [WORD_W-1:0] W_PROP_CNT = WORD_W'(10'h018 >> 2);
  localparam logic [EPSMP_W-1:0] REF_EPS_RESET = EPSMP_W'(4092);
  localparam int unsigned ST_PROP_ERR = 8;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_pwr_core: invalid configuration");
  end
  if (BASE_ADDR[11:0] != 12'h000) begin : g_base_check
    $error("acg_pwr_core: BASE_ADDR must be 4 KiB aligned");
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic                    access;
  logic                    wr_access;
  logic                    in_block;
  logic   [    WORD_W-1:0] word;
  logic                    mapped;
  logic   [REG_DATA_W-1:0] rd_value;
  logic   [REG_DATA_W-1:0] wmask;
  // The reserved bits of a written word are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic   [REG_DATA_W-1:0] wval_ctrl;
  logic   [REG_DATA_W-1:0] wval_ref;
  logic   [REG_DATA_W-1:0] wval_eps;
  // verilator lint_on UNUSEDSIGNAL
  logic                    en_q;
  logic   [           7:0] r_q;
  logic   [           7:0] g_q;
  logic   [ CHAN_ID_W-1:0] ref_chan_q;
  logic   [ PORT_ID_W-1:0] ref_band_q;
  logic   [   EPSMP_W-1:0] ref_eps_q;
  logic                    prop_err_q;
  logic   [          31:0] periods_q;
  logic   [        GW-1:0] gap_q;
  logic   [          31:0] prop_cnt_q;
  phase_e                  phase_q;
  logic                    q_req;
  logic                    q_done_q;
  logic                    work_q;

  assign in_block  = (reg_req_i.addr[REG_ADDR_W-1:12] == BASE_ADDR[REG_ADDR_W-1:12]);
  assign word      = reg_req_i.addr[11:2];
  assign wr_access = access && reg_req_i.write;

  logic unused_addr;
  assign unused_addr = ^reg_req_i.addr[1:0];

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
    end
  end

  always_comb begin
    mapped = 1'b0;
    if (in_block) begin
      unique case (word)
        W_CTRL, W_REF, W_REF_EPS, W_STATUS, W_GAP, W_PERIODS, W_PROP_CNT: mapped = 1'b1;
        default:                                                          mapped = 1'b0;
      endcase
    end
  end

  // Present values of the writable words (read-modify-write by byte strobes)
  logic [REG_DATA_W-1:0] ctrl_word;
  logic [REG_DATA_W-1:0] ref_word;
  logic [REG_DATA_W-1:0] eps_word;
  logic [REG_DATA_W-1:0] status_word;

  always_comb begin
    ctrl_word                = '0;
    ctrl_word[0]             = en_q;
    ctrl_word[15:8]          = r_q;
    ctrl_word[23:16]         = g_q;
    ref_word                 = '0;
    ref_word[6:0]            = ref_chan_q;
    ref_word[9:8]            = ref_band_q;
    eps_word                 = '0;
    eps_word[23:0]           = ref_eps_q;
    status_word              = '0;
    status_word[2:0]         = phase_q;
    status_word[3]           = park_o && parked_i;
    status_word[4]           = q_req;
    status_word[5]           = q_done_q;
    status_word[6]           = work_q;
    status_word[ST_PROP_ERR] = prop_err_q;
  end

  assign wval_ctrl = (ctrl_word & ~wmask) | (reg_req_i.wdata & wmask);
  assign wval_ref  = (ref_word & ~wmask) | (reg_req_i.wdata & wmask);
  assign wval_eps  = (eps_word & ~wmask) | (reg_req_i.wdata & wmask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q       <= 1'b0;
      r_q        <= '0;
      g_q        <= '0;
      ref_chan_q <= '0;
      ref_band_q <= '0;
      ref_eps_q  <= REF_EPS_RESET;
    end else if (wr_access && mapped) begin
      if (word == W_CTRL) begin
        en_q <= wval_ctrl[0];
        r_q  <= wval_ctrl[15:8];
        g_q  <= wval_ctrl[23:16];
      end
      if (word == W_REF) begin
        ref_chan_q <= wval_ref[6:0];
        ref_band_q <= wval_ref[9:8];
      end
      if (word == W_REF_EPS) begin
        ref_eps_q <= wval_eps[23:0];
      end
    end
  end

  always_comb begin
    rd_value = '0;
    unique case (word)
      W_CTRL:     rd_value = ctrl_word;
      W_REF:      rd_value = ref_word;
      W_REF_EPS:  rd_value = eps_word;
      W_STATUS:   rd_value = status_word;
      W_GAP:      rd_value = REG_DATA_W'(gap_q);
      W_PERIODS:  rd_value = periods_q;
      W_PROP_CNT: rd_value = prop_cnt_q;
      default:    rd_value = '0;
    endcase
  end

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_i.valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (mapped),
      .rd_value_i (rd_value),
      .access_o   (access)
  );

  assign q_req = quiesce_req_i;

  // ------------------------------------------------------------------------------------------
  // Reference epoch closes (lane slot ends with closed = 1 for REF_CHAN)
  // ------------------------------------------------------------------------------------------
  logic              ref_close;
  logic [SIDX_W-1:0] ref_bnd;

  always_comb begin
    ref_close = 1'b0;
    ref_bnd   = done_i[0].next_sidx;
    for (int unsigned l = 0; l < NL; l++) begin
      if (done_i[l].valid && done_i[l].closed && !done_i[l].overrun &&
          (IDXW'(done_i[l].chan) == IDXW'(ref_chan_q))) begin
        ref_close = 1'b1;
        ref_bnd   = done_i[l].next_sidx;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reference band write index and the epoch counter of the idle phase
  // ------------------------------------------------------------------------------------------
  logic [SIDX_W-1:0] wr_q;  // registered write index of REF_BAND
  logic [SIDX_W-1:0] thr_q;  // B + (k + 1) * REF_EPS
  logic [SIDX_W-1:0] bnd_q;  // B
  logic              reach_q;  // wr_q had reached thr_q (one cycle old)
  logic              thr_upd_q;  // thr_q changed in the previous cycle: reach_q is stale
  logic [    GW-1:0] k_q;
  logic [SIDX_W-1:0] wr_diff;
  logic              duty_q;  // this park is a duty-cycle park (B from the reference close)
  logic [       7:0] g_per_q;  // G of this period: PWR_CTRL.G in the last cycle of the run phase
  logic [       7:0] run_cnt_q;
  logic [       7:0] r_eff;
  logic [    GW-1:0] g_eff;
  logic [    GW-1:0] k_next;
  logic              idle_enter;
  logic              idle_exit;
  logic [    GW-1:0] g_prop;

  assign r_eff   = (r_q == '0) ? 8'd1 : r_q;
  assign g_eff   = (g_per_q == '0) ? GW'(1) : GW'(g_per_q);
  assign wr_diff = wr_q - thr_q;
  assign k_next  = (k_q == '1) ? k_q : k_q + 1'b1;

  always_ff @(posedge clk_i) begin
    wr_q <= wstat_i[BW'(ref_band_q)].wr_sidx;
  end

  // Idle ends without a quiesce at k = G (duty cycle); after a quiesce (or for a quiesce park)
  // at the exit and not before k = G of a duty-cycle park.
  assign idle_exit = (phase_q == PH_IDLE) && !q_req && (!duty_q || (k_q >= g_eff));
  // The gap is the k whole reference epochs that passed since the park: after a quiesce the
  // channels catch up the rest from the buffer, and k = 0 releases without a propagation. A
  // duty-cycle idle without a quiesce ends at k = G exactly (G is held for the period in
  // g_per_q, and k grows by one at a time from 0 with no exit before k >= G), so its gap is G.
  assign g_prop    = k_q;
  // parked_i is one cycle old: it is taken once park_o has been high for two cycles, so
  // that it cannot reflect a decision made before the park.
  logic park_q;
  logic park_d1_q;
  assign idle_enter = (phase_q == PH_PARK) && park_q && park_d1_q && parked_i && !trk_busy_i &&
      (duty_q || q_req);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_q   <= 1'b0;
      thr_upd_q <= 1'b0;
      k_q       <= '0;
    end else begin
      reach_q   <= (phase_q == PH_IDLE) && !wr_diff[SIDX_W-1];
      thr_upd_q <= 1'b0;
      if (idle_enter) begin
        k_q       <= '0;
        thr_upd_q <= 1'b1;
      end else if ((phase_q == PH_IDLE) && reach_q && !thr_upd_q) begin
        k_q       <= k_next;
        thr_upd_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_RUN) && ref_close) begin
      bnd_q <= ref_bnd;
    end
    if (idle_enter) begin
      // A quiesce park measures from the write index at the park.
      thr_q <= (duty_q ? bnd_q : wr_q) + SIDX_W'(ref_eps_q);
    end else if ((phase_q == PH_IDLE) && reach_q && !thr_upd_q) begin
      thr_q <= thr_q + SIDX_W'(ref_eps_q);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phase sequencer
  // ------------------------------------------------------------------------------------------
  logic [                IDXW:0] scan_q;  // next channel to look at; NCH: scan done
  logic                          pv_q;
  logic [              IDXW-1:0] pchan_q;
  logic [$clog2(REL_CYCLES)-1:0] rel_cnt_q;
  logic                          scan_done;
  logic                          take_next;

  assign scan_done = scan_q[IDXW];
  assign take_next = (phase_q == PH_PROP) && (!pv_q || prop_ready_i) && !scan_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q    <= PH_RUN;
      run_cnt_q  <= '0;
      duty_q     <= 1'b0;
      g_per_q    <= '0;
      scan_q     <= '0;
      pv_q       <= 1'b0;
      pchan_q    <= '0;
      rel_cnt_q  <= '0;
      gap_q      <= '0;
      periods_q  <= '0;
      prop_cnt_q <= '0;
    end else begin
      unique case (phase_q)
        PH_RUN: begin
          // A G written during a park, idle, propagation or release applies from the next run
          // phase: the period's idle and gap use the G of the run phase's last cycle.
          g_per_q <= g_q;
          if (q_req) begin
            phase_q <= PH_PARK;
            duty_q  <= 1'b0;
          end else if (en_q && ref_close && ((run_cnt_q + 8'd1) >= r_eff)) begin
            phase_q <= PH_PARK;
            duty_q  <= 1'b1;
          end else if (!en_q) begin
            // the count starts when EN is set
            run_cnt_q <= '0;
          end else if (ref_close) begin
            run_cnt_q <= run_cnt_q + 8'd1;
          end
        end
        PH_PARK: begin
          if (idle_enter) begin
            phase_q <= PH_IDLE;
          end else if (!duty_q && !q_req) begin
            // The quiesce was withdrawn before the park completed: release without a gap.
            phase_q   <= PH_RELEASE;
            rel_cnt_q <= '0;
          end
        end
        PH_IDLE: begin
          if (idle_exit && (g_prop == '0)) begin
            phase_q   <= PH_RELEASE;
            rel_cnt_q <= '0;
            gap_q     <= '0;
          end else if (idle_exit) begin
            phase_q    <= PH_PROP;
            periods_q  <= periods_q + 32'd1;
            gap_q      <= g_prop;
            scan_q     <= '0;
            prop_cnt_q <= '0;
          end
        end
        PH_PROP: begin
          if (pv_q && prop_ready_i) begin
            pv_q       <= 1'b0;
            prop_cnt_q <= prop_cnt_q + 32'd1;
          end
          if (take_next) begin
            scan_q <= scan_q + 1'b1;
            if (run_i[scan_q[IDXW-1:0]]) begin
              pv_q    <= 1'b1;
              pchan_q <= scan_q[IDXW-1:0];
            end
          end
          if (scan_done && !pv_q && !prop_busy_i) begin
            phase_q   <= PH_RELEASE;
            rel_cnt_q <= '0;
          end
        end
        PH_RELEASE: begin
          rel_cnt_q <= rel_cnt_q + 1'b1;
          if (32'(rel_cnt_q) == REL_CYCLES - 1) begin
            phase_q   <= PH_RUN;
            run_cnt_q <= '0;
          end
        end
        default: phase_q <= PH_RUN;
      endcase
    end
  end

  // Fields of the inputs that the controller does not use
  logic unused_inputs;
  always_comb begin
    unused_inputs = 1'b0;
    for (int unsigned l = 0; l < NL; l++) begin
      unused_inputs ^= ^done_i[l].gen;
    end
    for (int unsigned p = 0; p < NP; p++) begin
      unused_inputs ^= wstat_i[p].active;
    end
  end

  assign prop_valid_o  = pv_q;
  assign prop_o.chan   = CHAN_ID_W'(pchan_q);
  assign prop_o.epochs = gap_q;

  // park_o: high from the park decision until the end of the release (a flop). The lanes'
  // clocks stop from the entry into IDLE (the scheduler parked, the loop engine idle: no
  // slot, word, context transfer or close message is left in a lane) and restart at the
  // edge at which park_o falls: the scheduler sees park_i low in the cycle after that edge
  // and decides a grant at the earliest at its end, so the gate cell (one cycle from enable
  // to edge) delivers the lane's first edge one cycle before a grant can be offered.
  logic park_d;
  logic lane_clk_off_q;

  assign park_d = (phase_q != PH_RUN) && !((phase_q == PH_RELEASE) &&
      (32'(rel_cnt_q) == REL_CYCLES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_clk_off_q <= 1'b0;
    end else begin
      lane_clk_off_q <= park_d && (lane_clk_off_q || idle_enter);
    end
  end

  assign lane_clk_en_o = !lane_clk_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q         <= 1'b0;
      park_d1_q      <= 1'b0;
      q_done_q       <= 1'b0;
      work_q         <= 1'b0;
      job_running_o  <= 1'b0;
      jobq_quiesce_o <= 1'b0;
    end else begin
      park_q         <= park_d;
      park_d1_q      <= park_q;
      q_done_q       <= (phase_q == PH_IDLE) && q_req && !jobq_busy_i && !acq_busy_i;
      work_q         <= (|run_i) || jobq_busy_i || jobq_pending_i || acq_busy_i;
      job_running_o  <= jobq_busy_i;
      jobq_quiesce_o <= q_req;
    end
  end

  assign park_o         = park_q;
  assign quiesce_done_o = q_done_q;
  assign work_pending_o = work_q;

  // PROP_ERR: sticky, write 1 to clear (an error in the same cycle keeps it set)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_err_q <= 1'b0;
    end else if (prop_err_i) begin
      prop_err_q <= 1'b1;
    end else if (wr_access && mapped && (word == W_STATUS) && reg_req_i.wstrb[1] &&
                 reg_req_i.wdata[ST_PROP_ERR]) begin
      prop_err_q <= 1'b0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_prop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_valid_o && !prop_ready_i) |=> (prop_valid_o && $stable(
      prop_o
  )))
  else $error("acg_pwr_core: propagate request withdrawn or changed before it was taken");

  a_prop_only_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prop_valid_o |-> (park_o && parked_i))
  else $error("acg_pwr_core: propagate request while the scheduler is not parked");

  a_lane_clk_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lane_clk_en_o |-> (park_o && parked_i))
  else $error("acg_pwr_core: lane clocks stopped while the scheduler is not parked");

  // Assertion state: a quiesce was requested during this park (from the park decision on).
  logic chk_q_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_q_seen_q <= 1'b0;
    end else if (phase_q == PH_RUN) begin
      chk_q_seen_q <= q_req;
    end else if (q_req) begin
      chk_q_seen_q <= 1'b1;
    end
  end

  // A duty-cycle idle without a quiesce ends at k = G of its period, so its gap is G.
  a_duty_gap_g :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (idle_exit && duty_q && !chk_q_seen_q) |-> (k_q == g_eff))
  else $error("acg_pwr_core: duty-cycle idle without a quiesce ended at k != G");

  // G is held from the last cycle of the run phase to the next run phase.
  a_g_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase_q != PH_RUN) |=> ((phase_q == PH_RUN) || $stable(
      g_per_q
  )))
  else $error("acg_pwr_core: the period's G changed outside the run phase");

  a_done_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_done_o |-> park_o)
  else $error("acg_pwr_core: quiesce done without the park");
`endif

endmodule
