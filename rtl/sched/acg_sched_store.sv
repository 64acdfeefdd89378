// acg_sched_store: per-channel storage of the channel scheduler (START, epoch start, EPS, and
//   the grant store of START, BEST and the slot limit).
// Function: E = min(8, NCH) banks (acg_sched_bank); channel c = E g + e sits in bank e at word
//   g, so the refresh sweep reads its E channels of group g in one cycle. START and the epoch
//   start ESTART (BEST = ESTART + EPS) have two copies: one written by slot ends (SD, ED) and
//   one by channel events (SE; EPS only by events), with a per-channel flag telling which is
//   current, so that every bank has one writer per copy. A slot end of lane 1 that hits the
//   bank of lane 0's slot end in the same cycle is written one cycle later (wr_late_o; a
//   lane's slot ends are at least two cycles apart, so the deferred write never meets
//   another). The grant store (GS) holds START, BEST and the slot limit of the last clean
//   refresh of each channel, written by the sweep and read by the issue stage (priority; a
//   sweep write to the entry being read is dropped, the entry keeps the previous clean
//   refresh) and by the register block: a register read waits at most one cycle for an
//   issue read, then the issue stage is blocked for one cycle (iss_block_o); a sweep write
//   to the entry in the read cycle is forwarded. A channel never started reads 0.
// Latency: updates are written in the cycle they are applied (deferred: one cycle later);
//   sweep read: group in cycle L, data in L + 1; GS read: data one cycle after the read.
// Handshakes: regs_rd_i / regs_ack_o (held until acknowledged, at most one cycle after the
//   first request cycle; the data follows a cycle later).
module acg_sched_store #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    parameter  int unsigned       E    = 8,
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
    // Channel whose deferred slot-end write lands in this cycle
    output logic [ NCH-1:0]           wr_late_o,
    // Channel started since reset
    output logic [ NCH-1:0]           init_o,
    // Sweep read: group in cycle L, the E channels' values in L + 1
    input  logic [GRPW-1:0]           sw_grp_i,
    output logic [   E-1:0][  SW-1:0] sw_start_o,
    output logic [   E-1:0][  SW-1:0] sw_estart_o,
    output logic [   E-1:0][  EW-1:0] sw_eps_o,
    // Grant store writes (sweep, clean refreshes only)
    input  logic [   E-1:0]           gs_wr_i,
    input  logic [GRPW-1:0]           gs_wr_grp_i,
    input  logic [   E-1:0][  SW-1:0] gs_wr_start_i,
    input  logic [   E-1:0][  SW-1:0] gs_wr_best_i,
    input  logic [   E-1:0][LIMW-1:0] gs_wr_lim_i,
    // Grant store reads: issue stage (priority) and register block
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

  localparam int unsigned EBW = (E > 1) ? $clog2(E) : 1;  // bank index width
  localparam int unsigned GSW = 2 * SW + LIMW;  // grant store word: START, BEST, limit

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched_store: invalid configuration");
  end
  if ((NCH & (NCH - 1)) != 0) begin : g_pow2_check
    $error("acg_sched_store: num_chan must be a power of two");
  end
  if ((E < 1) || ((NCH % E) != 0) || ((E & (E - 1)) != 0)) begin : g_e_check
    $error("acg_sched_store: refresh width a power of two dividing num_chan");
  end
  if ((NL < 1) || (NL > 2)) begin : g_lane_check
    $error("acg_sched_store: one or two lanes (one deferred slot-end write)");
  end

  // Bank and word of a channel.
  function automatic logic [EBW-1:0] bank_of(logic [IDXW-1:0] c);
    return (E > 1) ? EBW'(c % E) : '0;
  endfunction
  function automatic logic [GRPW-1:0] word_of(logic [IDXW-1:0] c);
    return (NG > 1) ? GRPW'(c / E) : '0;
  endfunction

  // Per-channel flags: current copy of START and ESTART (1: event copy), started.
  logic [ NCH-1:0]           start_ev_q;
  logic [ NCH-1:0]           estart_ev_q;
  logic [ NCH-1:0]           init_q;
  // Deferred slot-end write (lane 1)
  logic                      late_q;
  logic [IDXW-1:0]           late_chan_q;
  logic                      late_close_q;
  logic [  SW-1:0]           late_sidx_q;
  logic                      late_d;
  // Slot-end copy writes per bank
  logic [   E-1:0]           d_wr;
  logic [   E-1:0]           d_close;
  logic [   E-1:0][GRPW-1:0] d_addr;
  logic [   E-1:0][  SW-1:0] d_data;
  // Sweep read data
  logic [   E-1:0][  SW-1:0] sd_rd;
  logic [   E-1:0][  SW-1:0] ed_rd;
  logic [   E-1:0][  SW-1:0] se_rd;
  logic [   E-1:0][  EW-1:0] eps_rd;
  logic [   E-1:0]           s1_start_ev_q;
  logic [   E-1:0]           s1_estart_ev_q;
  logic [   E-1:0]           s1_init_q;
  // Grant store
  logic [   E-1:0][ GSW-1:0] gs_bank_rd;
  logic                      gs_rd;
  logic [IDXW-1:0]           gs_chan;
  logic [ EBW-1:0]           gs_bank_q;
  logic                      regs_wait_q;
  logic                      fwd_hit;
  logic                      fwd_sel_q;
  logic [  SW-1:0]           fwd_start_q;
  logic [  SW-1:0]           fwd_best_q;

  // ------------------------------------------------------------------------------------------
  // Slot-end writes: lane 0 first; lane 1 in the same bank is deferred by one cycle.
  // ------------------------------------------------------------------------------------------
  if (NL > 1) begin : g_late
    assign late_d = done_wr_i[0] && done_wr_i[NL-1] && (bank_of(
        done_chan_i[0]
    ) == bank_of(
        done_chan_i[NL-1]
    ));
  end else begin : g_no_late
    assign late_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (late_d) begin
      late_chan_q  <= done_chan_i[NL-1];
      late_close_q <= done_close_i[NL-1];
      late_sidx_q  <= done_sidx_i[NL-1];
    end
  end

  always_comb begin
    d_wr    = '0;
    d_close = '0;
    d_addr  = '0;
    d_data  = '0;
    for (int unsigned e = 0; e < E; e++) begin
      if (late_q && (bank_of(late_chan_q) == EBW'(e))) begin
        d_wr[e]    = 1'b1;
        d_close[e] = late_close_q;
        d_addr[e]  = word_of(late_chan_q);
        d_data[e]  = late_sidx_q;
      end
      for (int l = int'(NL) - 1; l >= 0; l--) begin
        if (done_wr_i[l] && (bank_of(done_chan_i[l]) == EBW'(e)) && !(l > 0 && late_d)) begin
          d_wr[e]    = 1'b1;
          d_close[e] = done_close_i[l];
          d_addr[e]  = word_of(done_chan_i[l]);
          d_data[e]  = done_sidx_i[l];
        end
      end
    end
  end

  always_comb begin
    wr_late_o = '0;
    if (late_q) begin
      wr_late_o[late_chan_q] = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per-channel flags. Order inside a cycle as in the scheduler: slot end, then event.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ev_q  <= '0;
      estart_ev_q <= '0;
      init_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        for (int unsigned l = 0; l < NL; l++) begin
          if (done_wr_i[l] && (32'(done_chan_i[l]) == c)) begin
            start_ev_q[c] <= 1'b0;
            if (done_close_i[l]) begin
              estart_ev_q[c] <= 1'b0;
            end
          end
        end
        if (ev_wr_start_i && (32'(ev_chan_i) == c)) begin
          start_ev_q[c]  <= 1'b1;
          estart_ev_q[c] <= 1'b1;
          init_q[c]      <= 1'b1;
        end
      end
    end
  end

  assign init_o = init_q;

  // ------------------------------------------------------------------------------------------
  // Banks. A sweep read of the word written in the same cycle is not made: that channel was
  // changed in this cycle and the sweep discards its refresh.
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < E; e++) begin : g_bank
    logic ev_hit;
    logic ev_rd_ok;
    assign ev_hit = bank_of(ev_chan_i) == EBW'(e);
    assign ev_rd_ok = !(ev_hit && (ev_wr_start_i || ev_wr_eps_i) && (word_of(
        ev_chan_i
    ) == sw_grp_i));

    acg_sched_bank #(
        .WORDS(NG),
        .WIDTH(SW)
    ) u_sd (
        .clk_i    (clk_i),
        .wr_en_i  (d_wr[e]),
        .wr_addr_i(d_addr[e]),
        .wr_data_i(d_data[e]),
        .rd_en_i  (!(d_wr[e] && (d_addr[e] == sw_grp_i))),
        .rd_addr_i(sw_grp_i),
        .rd_data_o(sd_rd[e])
    );

    acg_sched_bank #(
        .WORDS(NG),
        .WIDTH(SW)
    ) u_ed (
        .clk_i    (clk_i),
        .wr_en_i  (d_wr[e] && d_close[e]),
        .wr_addr_i(d_addr[e]),
        .wr_data_i(d_data[e]),
        .rd_en_i  (!(d_wr[e] && d_close[e] && (d_addr[e] == sw_grp_i))),
        .rd_addr_i(sw_grp_i),
        .rd_data_o(ed_rd[e])
    );

    acg_sched_bank #(
        .WORDS(NG),
        .WIDTH(SW)
    ) u_se (
        .clk_i    (clk_i),
        .wr_en_i  (ev_hit && ev_wr_start_i),
        .wr_addr_i(word_of(ev_chan_i)),
        .wr_data_i(ev_start_i),
        .rd_en_i  (ev_rd_ok),
        .rd_addr_i(sw_grp_i),
        .rd_data_o(se_rd[e])
    );

    acg_sched_bank #(
        .WORDS(NG),
        .WIDTH(EW)
    ) u_eps (
        .clk_i    (clk_i),
        .wr_en_i  (ev_hit && ev_wr_eps_i),
        .wr_addr_i(word_of(ev_chan_i)),
        .wr_data_i(ev_eps_i),
        .rd_en_i  (ev_rd_ok),
        .rd_addr_i(sw_grp_i),
        .rd_data_o(eps_rd[e])
    );

    // Grant store bank: a sweep write to the entry the issue stage reads is dropped.
    logic gs_rd_here;
    logic gs_wr_ok;
    assign gs_rd_here = gs_rd && (bank_of(gs_chan) == EBW'(e));
    assign gs_wr_ok   = gs_wr_i[e] && !(gs_rd_here && (word_of(gs_chan) == gs_wr_grp_i));

    acg_sched_bank #(
        .WORDS(NG),
        .WIDTH(GSW)
    ) u_gs (
        .clk_i    (clk_i),
        .wr_en_i  (gs_wr_ok),
        .wr_addr_i(gs_wr_grp_i),
        .wr_data_i({gs_wr_lim_i[e], gs_wr_best_i[e], gs_wr_start_i[e]}),
        .rd_en_i  (gs_rd_here),
        .rd_addr_i(word_of(gs_chan)),
        .rd_data_o(gs_bank_rd[e])
    );

    // Sweep output: the current copy, 0 for a channel never started.
    always_ff @(posedge clk_i) begin
      s1_start_ev_q[e]  <= start_ev_q[32'(sw_grp_i)*E+e];
      s1_estart_ev_q[e] <= estart_ev_q[32'(sw_grp_i)*E+e];
      s1_init_q[e]      <= init_q[32'(sw_grp_i)*E+e];
    end

    assign sw_start_o[e]  = !s1_init_q[e] ? '0 : s1_start_ev_q[e] ? se_rd[e] : sd_rd[e];
    assign sw_estart_o[e] = !s1_init_q[e] ? '0 : s1_estart_ev_q[e] ? se_rd[e] : ed_rd[e];
    assign sw_eps_o[e]    = !s1_init_q[e] ? '0 : eps_rd[e];
  end

  // ------------------------------------------------------------------------------------------
  // Grant store read: the issue stage first; a register read that found the issue stage
  // reading is acknowledged in the next cycle, in which the issue stage is blocked
  // (iss_block_o), so it never waits more than one cycle. A sweep write to the entry read for
  // the register block in the same cycle is taken from the write data (forwarded), so the
  // read never waits for the sweep either (in the smallest configuration the sweep writes
  // every entry in every cycle).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_wait_q <= 1'b0;
    end else begin
      regs_wait_q <= regs_rd_i && !regs_ack_o;
    end
  end

  assign iss_block_o = regs_wait_q;
  assign regs_ack_o = regs_rd_i && !iss_rd_i;
  assign gs_rd = iss_rd_i || regs_ack_o;
  assign gs_chan = iss_rd_i ? iss_chan_i : regs_chan_i;
  assign fwd_hit = regs_ack_o && gs_wr_i[bank_of(
      regs_chan_i
  )] && (word_of(
      regs_chan_i
  ) == gs_wr_grp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_sel_q <= 1'b0;
    end else if (gs_rd) begin
      fwd_sel_q <= fwd_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gs_rd) begin
      gs_bank_q <= bank_of(gs_chan);
    end
    if (fwd_hit) begin
      fwd_start_q <= gs_wr_start_i[bank_of(regs_chan_i)];
      fwd_best_q  <= gs_wr_best_i[bank_of(regs_chan_i)];
    end
  end

  // The issue stage never reads a forwarded entry (its read drops the sweep write), so the
  // limit always comes from the bank.
  assign gs_start_o = fwd_sel_q ? fwd_start_q : gs_bank_rd[gs_bank_q][SW-1:0];
  assign gs_best_o  = fwd_sel_q ? fwd_best_q : gs_bank_rd[gs_bank_q][2*SW-1:SW];
  assign gs_lim_o   = gs_bank_rd[gs_bank_q][GSW-1:2*SW];

  // Assertions
`ifndef SYNTHESIS
  // A register read is acknowledged at most one cycle after its first request cycle.
  a_regs_rd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (regs_wait_q && regs_rd_i) |-> regs_ack_o)
  else $error("acg_sched_store: register read not acknowledged after one cycle");

  a_regs_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_wait_q |-> regs_rd_i)
  else $error("acg_sched_store: register read withdrawn before its acknowledge");

  a_iss_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_block_o |-> !iss_rd_i)
  else $error("acg_sched_store: issue read in a cycle reserved for the register read");

  // The deferred write relies on a lane's slot ends being at least two cycles apart.
  for (genvar l = 0; l < NL; l++) begin : g_done_chk
    a_done_spacing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_wr_i[l] |=> !done_wr_i[l])
    else $error("acg_sched_store: slot ends of one lane in consecutive cycles");
  end

  a_late_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_q |-> (done_wr_i == '0))
  else $error("acg_sched_store: deferred slot-end write meets a new slot end");

  if (NL > 1) begin : g_two_lane_chk
    a_done_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (done_wr_i[0] && done_wr_i[NL-1]) |-> (done_chan_i[0] != done_chan_i[NL-1]))
    else $error("acg_sched_store: two slot ends of one channel in one cycle");
  end
`endif

endmodule
