// acg_sched_store_ff: per-channel storage of the channel scheduler in flops, one copy, for
//   configurations whose refresh round is at most 8 groups (the smallest configuration).
// Function: START, the epoch start ESTART and EPS per channel, each one register written by
//   slot ends and channel events in the same cycle (event last: START = ESTART = start), so
//   no deferred write (wr_late_o is 0); the slot limit of the channel's last clean refresh
//   (written by the sweep). The sweep reads the E channels of group g: the group is
//   registered, the values are the registers (a write after the read shows; its channel was
//   changed and the sweep discards that refresh). Issue and register reads (the issue stage
//   first, a waiting register read blocks the issue stage for one cycle, iss_block_o) register
//   the channel's current START, BEST = ESTART + EPS and limit in the read cycle. A channel
//   never started reads 0.
// Latency: updates are written in the cycle they are applied; sweep read: group in cycle L,
//   data in L + 1; issue and register reads: data one cycle after the read.
// Handshakes: regs_rd_i / regs_ack_o (held until acknowledged, at most one cycle after the
//   first request cycle; the data follows a cycle later).
module acg_sched_store_ff #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       E    = 1,
    localparam int unsigned       NCH  = CFG.num_chan,
    localparam int unsigned       NL   = CFG.num_lanes,
    localparam int unsigned       NG   = NCH / E,
    localparam int unsigned       GRPW = (NG > 1) ? $clog2(NG) : 1,
    localparam int unsigned       IDXW = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       SW   = acg_pkg::SIDX_W,
    localparam int unsigned       EW   = acg_pkg::EPSMP_W,
    localparam int unsigned       LIMW = acg_pkg::SBUF_LEN_W
) (
    // Clock and reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Applied slot ends: START = sidx; closed (not overrun) also ESTART = sidx
    input  logic [  NL-1:0]           done_wr_i,
    input  logic [  NL-1:0][IDXW-1:0] done_chan_i,
    input  logic [  NL-1:0]           done_close_i,
    input  logic [  NL-1:0][  SW-1:0] done_sidx_i,
    // Applied channel events: START = ESTART = start (START, PROP); EPS (START, EPS, PROP)
    input  logic                      ev_wr_start_i,
    input  logic                      ev_wr_eps_i,
    input  logic [IDXW-1:0]           ev_chan_i,
    input  logic [  SW-1:0]           ev_start_i,
    input  logic [  EW-1:0]           ev_eps_i,
    // Channel whose deferred slot-end write lands in this cycle (none here)
    output logic [ NCH-1:0]           wr_late_o,
    // Channel started since reset
    output logic [ NCH-1:0]           init_o,
    // Sweep read: group in cycle L, the E channels' values in L + 1
    input  logic [GRPW-1:0]           sw_grp_i,
    output logic [   E-1:0][  SW-1:0] sw_start_o,
    output logic [   E-1:0][  SW-1:0] sw_estart_o,
    output logic [   E-1:0][  EW-1:0] sw_eps_o,
    // Grant store writes (sweep, clean refreshes only): only the limit is kept
    input  logic [   E-1:0]           gs_wr_i,
    input  logic [GRPW-1:0]           gs_wr_grp_i,
    input  logic [   E-1:0][  SW-1:0] gs_wr_start_i,
    input  logic [   E-1:0][  SW-1:0] gs_wr_best_i,
    input  logic [   E-1:0][LIMW-1:0] gs_wr_lim_i,
    // Reads: issue stage (priority) and register block
    input  logic                      iss_rd_i,
    input  logic [IDXW-1:0]           iss_chan_i,
    input  logic                      regs_rd_i,
    input  logic [IDXW-1:0]           regs_chan_i,
    output logic                      regs_ack_o,
    // The register read has waited a cycle: the issue stage reads nothing in this cycle
    output logic                      iss_block_o,
    output logic [  SW-1:0]           gs_start_o,
    output logic [  SW-1:0]           gs_best_o,
    output logic [LIMW-1:0]           gs_lim_o
);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched_store_ff: invalid configuration");
  end
  if ((E < 1) || ((NCH % E) != 0)) begin : g_e_check
    $error("acg_sched_store_ff: refresh width dividing num_chan");
  end

  logic [ NCH-1:0][  SW-1:0] start_q;
  logic [ NCH-1:0][  SW-1:0] estart_q;
  logic [ NCH-1:0][  EW-1:0] eps_q;
  logic [ NCH-1:0][LIMW-1:0] lim_q;
  logic [ NCH-1:0]           init_q;
  logic [GRPW-1:0]           sw_grp_q;
  logic                      regs_wait_q;
  logic                      rd;
  logic [IDXW-1:0]           rd_chan;
  logic [  SW-1:0]           rd_start_q;
  logic [  SW-1:0]           rd_best_q;
  logic [LIMW-1:0]           rd_lim_q;

  // ------------------------------------------------------------------------------------------
  // Updates. Order inside a cycle as in the scheduler: slot end, then event.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        if (ev_wr_start_i && (32'(ev_chan_i) == c)) begin
          init_q[c] <= 1'b1;
        end
      end
    end
  end

  // Datapath registers: written only by slot ends, events and the sweep.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NCH; c++) begin
      for (int unsigned l = 0; l < NL; l++) begin
        if (done_wr_i[l] && (32'(done_chan_i[l]) == c)) begin
          start_q[c] <= done_sidx_i[l];
          if (done_close_i[l]) begin
            estart_q[c] <= done_sidx_i[l];
          end
        end
      end
      if (ev_wr_start_i && (32'(ev_chan_i) == c)) begin
        start_q[c]  <= ev_start_i;
        estart_q[c] <= ev_start_i;
      end
      if (ev_wr_eps_i && (32'(ev_chan_i) == c)) begin
        eps_q[c] <= ev_eps_i;
      end
    end
    for (int unsigned e = 0; e < E; e++) begin
      if (gs_wr_i[e]) begin
        lim_q[32'(gs_wr_grp_i)*E+e] <= gs_wr_lim_i[e];
      end
    end
  end

  assign wr_late_o = '0;
  assign init_o    = init_q;

  // START and BEST of a refresh are the registers themselves: not stored again.
  logic unused_gs_wr;
  assign unused_gs_wr = ^{gs_wr_start_i, gs_wr_best_i};

  // ------------------------------------------------------------------------------------------
  // Sweep read: the group is registered, the data are the registers.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_grp_q <= '0;
    end else begin
      sw_grp_q <= sw_grp_i;
    end
  end

  for (genvar e = 0; e < E; e++) begin : g_sweep
    logic [IDXW-1:0] c;
    assign c              = IDXW'(32'(sw_grp_q) * E + e);
    assign sw_start_o[e]  = init_q[c] ? start_q[c] : '0;
    assign sw_estart_o[e] = init_q[c] ? estart_q[c] : '0;
    assign sw_eps_o[e]    = init_q[c] ? eps_q[c] : '0;
  end

  // ------------------------------------------------------------------------------------------
  // Issue and register reads: the issue stage first; a register read that found the issue
  // stage reading is taken in the next cycle, in which the issue stage is blocked. The read
  // registers the channel's values of the read cycle, so a write in that cycle lands after
  // the read (the issue stage reads only a channel whose last refresh is clean, so its
  // current START and BEST are those of that refresh).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_wait_q <= 1'b0;
    end else begin
      regs_wait_q <= regs_rd_i && !regs_ack_o;
    end
  end

  assign iss_block_o = regs_wait_q;
  assign regs_ack_o  = regs_rd_i && !iss_rd_i;
  assign rd          = iss_rd_i || regs_ack_o;
  assign rd_chan     = iss_rd_i ? iss_chan_i : regs_chan_i;

  always_ff @(posedge clk_i) begin
    if (rd) begin
      rd_start_q <= init_q[rd_chan] ? start_q[rd_chan] : '0;
      rd_best_q  <= init_q[rd_chan] ? (estart_q[rd_chan] + SW'(eps_q[rd_chan])) : '0;
      rd_lim_q   <= lim_q[rd_chan];
    end
  end

  assign gs_start_o = rd_start_q;
  assign gs_best_o  = rd_best_q;
  assign gs_lim_o   = rd_lim_q;

  // Assertions
`ifndef SYNTHESIS
  a_regs_rd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (regs_wait_q && regs_rd_i) |-> regs_ack_o)
  else $error("acg_sched_store_ff: register read not acknowledged after one cycle");

  a_regs_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_wait_q |-> regs_rd_i)
  else $error("acg_sched_store_ff: register read withdrawn before its acknowledge");

  a_iss_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_block_o |-> !iss_rd_i)
  else $error("acg_sched_store_ff: issue read in a cycle reserved for the register read");

  if (NL > 1) begin : g_two_lane_chk
    a_done_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (done_wr_i[0] && done_wr_i[NL-1]) |-> (done_chan_i[0] != done_chan_i[NL-1]))
    else $error("acg_sched_store_ff: two slot ends of one channel in one cycle");
  end
`endif

endmodule
