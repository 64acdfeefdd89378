// acg_acq_ho: three handover trackers of the acquisition engine (formats chapter, section
//   Acquisition engine, handover start values).
// Function: start_i loads, for band sample sv_i, three candidate code phases: chip index
//   ci_i[t] (at most CODE_LEN; CODE_LEN is reduced to 0 at once, which is not a period start)
//   and fraction cf_i[t]. The trackers then advance over samples sv_i + 1, sv_i + 2, ... of
//   band band_i, never past the writer's wr_sidx, per sample:
//     A = CF + CODE_STEP;  CF = A mod 2^32;  CI += A >> 32
//     CI >= CODE_LEN: CI -= CODE_LEN, EPOCH_SIDX = the sample, EPOCH_CF = CF, seen
//   Up to 8 samples a cycle (the rest of one buffer word) with prefix sums k * CODE_STEP,
//   k = 1 .. 8; a word holds at most one period start per tracker (CODE_LEN >= 32 and
//   CODE_STEP < 2^32). The three trackers step together; pos_o is the first sample that
//   none of them has processed yet. stop_i (job end or abort) freezes them.
// Latency: a position stage picks the samples of a cycle, the tracker stage adds them in the
//   next cycle; pos_o, seen_o, ep_sidx_o and ep_cf_o are registers and agree with one another
//   (pos_o moves in the cycle in which the tracker results of those samples are registered).
// Handshakes: none; start_i and stop_i are one-cycle commands, start_i wins.
module acg_acq_ho #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NP  = CFG.num_ports,
    localparam int unsigned       SW  = acg_pkg::SIDX_W
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Start: candidate phases valid at sample sv_i
    input  logic                                      start_i,
    input  logic                     [SW-1:0]         sv_i,
    input  logic                     [   2:0][  13:0] ci_i,
    input  logic                     [   2:0][  31:0] cf_i,
    input  logic                     [  31:0]         code_step_i,
    input  logic                     [  13:0]         code_len_i,
    input  logic                     [   1:0]         band_i,
    // Writer status of every band
    input  acg_pkg::acg_sbuf_wstat_t [NP-1:0]         wstat_i,
    // Stop (job end or abort)
    input  logic                                      stop_i,
    // Most recent period start of each tracker
    output logic                     [   2:0]         seen_o,
    output logic                     [   2:0][SW-1:0] ep_sidx_o,
    output logic                     [   2:0][  31:0] ep_cf_o,
    // First sample not yet processed
    output logic                     [SW-1:0]         pos_o
);

  import acg_pkg::*;

  localparam int unsigned NT = 3;  // trackers
  localparam int unsigned WS = 8;  // samples in a buffer word
  localparam int unsigned WS_W = 3;  // log2(WS)
  localparam int unsigned CNT_W = 4;  // 0 .. WS samples in a cycle
  localparam int unsigned KS_W = 35;  // k * CODE_STEP, k <= 8
  localparam int unsigned A_W = 36;  // CF + k * CODE_STEP
  localparam int unsigned REM_W = 15;  // CODE_LEN - CI, 1 .. CODE_LEN

  typedef logic [KS_W-1:0] kstep_t;
  typedef logic [A_W-1:0] acc_t;
  typedef logic [REM_W-1:0] rem_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_ho: invalid configuration");
  end

  logic                           run_q;
  logic   [PORT_ID_W-1:0]         band_q;
  logic   [       SW-1:0]         wr_q;
  logic   [       SW-1:0]         pos_q;
  logic   [       SW-1:0]         pos_done_q;
  kstep_t [         WS:1]         kstep_q;
  rem_t                           len_q;
  // Position stage
  logic                           word_behind;
  logic                           word_same;
  logic   [    CNT_W-1:0]         take_cnt;
  logic   [       SW-1:0]         pos_next;
  logic                           take;
  // Tracker stage input
  logic                           s2_valid_q;
  logic   [       SW-1:0]         s2_base_q;
  logic   [    CNT_W-1:0]         s2_cnt_q;
  // Tracker state
  logic   [       NT-1:0][  31:0] cf_q;
  rem_t   [       NT-1:0]         rem_q;
  logic   [       NT-1:0]         seen_q;
  logic   [       NT-1:0][SW-1:0] ep_sidx_q;
  logic   [       NT-1:0][  31:0] ep_cf_q;

  // ------------------------------------------------------------------------------------------
  // Start: step multiples and the job's code length
  // ------------------------------------------------------------------------------------------
  kstep_t                         step_x;
  assign step_x = KS_W'(code_step_i);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      kstep_q[1] <= step_x;
      kstep_q[2] <= step_x << 1;
      kstep_q[3] <= step_x + (step_x << 1);
      kstep_q[4] <= step_x << 2;
      kstep_q[5] <= (step_x << 2) + step_x;
      kstep_q[6] <= (step_x << 2) + (step_x << 1);
      kstep_q[7] <= (step_x << 3) - step_x;
      kstep_q[8] <= step_x << 3;
      len_q      <= REM_W'(code_len_i);
      band_q     <= band_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (start_i) begin
      run_q <= 1'b1;
    end else if (stop_i) begin
      run_q <= 1'b0;
    end
  end

  // Writer index of the job's band, registered (the position stage compares against it).
  logic [SW-1:0] wr_sel;
  logic [NP-1:0] unused_active;

  // The band of a new job is used from its start cycle on.
  always_comb begin
    wr_sel = '0;
    for (int unsigned b = 0; b < NP; b++) begin
      if (32'(start_i ? band_i : band_q) == b) begin
        wr_sel = wstat_i[b].wr_sidx;
      end
    end
  end

  for (genvar b = 0; b < NP; b++) begin : g_unused
    assign unused_active[b] = wstat_i[b].active;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else begin
      wr_q <= wr_sel;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Position stage: the rest of the word at pos_q, or the written part of it. A whole-word
  // compare keeps the samples of one cycle inside one word, so the tracker stage forms the
  // sample index of a period start without a carry.
  // ------------------------------------------------------------------------------------------
  assign word_behind = (pos_q[SW-1:WS_W] < wr_q[SW-1:WS_W]);
  assign word_same   = (pos_q[SW-1:WS_W] == wr_q[SW-1:WS_W]) && (pos_q[WS_W-1:0] < wr_q[WS_W-1:0]);
  assign take        = run_q && !start_i && !stop_i && (word_behind || word_same);

  always_comb begin
    if (word_behind) begin
      take_cnt = CNT_W'(WS) - CNT_W'(pos_q[WS_W-1:0]);
      pos_next = {pos_q[SW-1:WS_W] + 1'b1, {WS_W{1'b0}}};
    end else begin
      take_cnt = CNT_W'(wr_q[WS_W-1:0]) - CNT_W'(pos_q[WS_W-1:0]);
      pos_next = wr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q      <= '0;
      pos_done_q <= '0;
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= take;
      if (start_i) begin
        pos_q      <= sv_i + 1'b1;
        pos_done_q <= sv_i + 1'b1;
      end else begin
        if (take) begin
          pos_q <= pos_next;
        end
        // The tracker stage registers the samples taken in the previous cycle in this cycle.
        pos_done_q <= pos_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      s2_base_q <= pos_q;
      s2_cnt_q  <= take_cnt;
    end
  end

  assign pos_o = pos_done_q;

  // ------------------------------------------------------------------------------------------
  // Tracker stage. REM = CODE_LEN - CI; sample k of the cycle starts a period when the chips
  // carried up to it reach REM. The carries grow with k, so the first such k is the start.
  // ------------------------------------------------------------------------------------------
  for (genvar t = 0; t < NT; t++) begin : g_trk
    acc_t [     WS:1]            acc;
    logic [     WS:1][CNT_W-1:0] carry;
    logic [     WS:1]            wrap;
    logic [CNT_W-1:0]            carry_last;
    logic [     31:0]            cf_last;
    logic                        any_wrap;
    logic [ WS_W-1:0]            wrap_ofs;
    logic [     31:0]            wrap_cf;
    rem_t                        rem_next;
    rem_t                        rem_start;

    for (genvar k = 1; k <= WS; k++) begin : g_k
      assign acc[k] = A_W'(cf_q[t]) + A_W'(kstep_q[k]);
      assign carry[k] = acc[k][A_W-1:32];
      assign wrap[k]  = (CNT_W'(k) <= s2_cnt_q) && (rem_q[t] <= rem_t'(WS)) &&
          (carry[k] >= CNT_W'(rem_q[t]));
    end

    // Carry and fraction after the cycle's last sample.
    always_comb begin
      carry_last = '0;
      cf_last    = cf_q[t];
      for (int k = 1; k <= WS; k++) begin
        if (CNT_W'(k) == s2_cnt_q) begin
          carry_last = carry[k];
          cf_last    = acc[k][31:0];
        end
      end
    end

    // First period start of the cycle (at most one).
    always_comb begin
      any_wrap = 1'b0;
      wrap_ofs = '0;
      wrap_cf  = '0;
      for (int k = WS; k >= 1; k--) begin
        if (wrap[k]) begin
          any_wrap = 1'b1;
          wrap_ofs = WS_W'(k - 1);
          wrap_cf  = acc[k][31:0];
        end
      end
    end

    assign rem_next  = rem_q[t] - rem_t'(carry_last) + (any_wrap ? len_q : '0);
    assign rem_start = REM_W'(code_len_i) - REM_W'(ci_i[t]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q[t] <= 1'b0;
      end else if (start_i) begin
        seen_q[t] <= 1'b0;
      end else if (s2_valid_q && any_wrap) begin
        seen_q[t] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        cf_q[t]  <= cf_i[t];
        rem_q[t] <= (rem_start == '0) ? REM_W'(code_len_i) : rem_start;
      end else if (s2_valid_q) begin
        cf_q[t]  <= cf_last;
        rem_q[t] <= rem_next;
        if (any_wrap) begin
          ep_sidx_q[t] <= {s2_base_q[SW-1:WS_W], s2_base_q[WS_W-1:0] + wrap_ofs};
          ep_cf_q[t]   <= wrap_cf;
        end
      end
    end
  end

  assign seen_o    = seen_q;
  assign ep_sidx_o = ep_sidx_q;
  assign ep_cf_o   = ep_cf_q;

  // Assertions
`ifndef SYNTHESIS
  // In a job that runs in real time the start position sv_i + 1 can be ahead of the writer;
  // the trackers then wait, and every advance stops at the writer.
  a_not_past_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (run_q && !start_i && take) |-> (pos_next <= wr_q))
  else $error("acg_acq_ho: tracker advanced past the writer");

  a_take_in_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> ((take_cnt >= CNT_W'(1)) && (32'(take_cnt) + 32'(pos_q[WS_W-1:0]) <= WS)))
  else $error("acg_acq_ho: samples of one cycle outside one word");

  a_start_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> ((code_len_i >= 14'd32) && (ci_i[0] <= code_len_i) && (ci_i[1] <= code_len_i) &&
                   (ci_i[2] <= code_len_i)))
  else $error("acg_acq_ho: start chip index above CODE_LEN or CODE_LEN below 32");

  for (genvar t = 0; t < NT; t++) begin : g_chk
    a_rem_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s2_valid_q |-> ((rem_q[t] >= rem_t'(1)) && (rem_q[t] <= len_q)))
    else $error("acg_acq_ho: tracker chip index out of range");

  end
`endif

endmodule
