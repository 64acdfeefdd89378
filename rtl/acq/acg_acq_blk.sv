// acg_acq_blk: data block of the group correlator, double-buffered.
// Function: a staging buffer of 16 decimated samples takes the reader's compacted samples of
//   one word (up to 8) and writes up to 8 a cycle, in order, into the fill buffer of N
//   samples, so a word whose samples straddle two blocks waits there for the next block. A
//   full fill buffer is copied into the block register, which all sections read for N
//   consecutive computing cycles (j = 0 .. N - 1), when the previous block is done, go_i is
//   high (code registers loaded) and the next cycle has parity 0 (par_i is the datapath's
//   toggle). Each block carries theta1: 0 for block 0, and for a later block the value the
//   reader gave with the word in which the block before it ended.
// Latency: a word accepted in cycle T is in the fill buffer from T + 1 (T + 2 when the
//   staging held more than 8 samples). start_o in cycle X copies the block; the computing
//   cycles are X + 1 .. X + N with comp_valid_o, X + 1 has parity 0.
// Handshakes: in_valid_i/in_ready_o (in_ready_o from registers: at most 8 staged samples).
//   clear_i (pass start, abort) empties the staging, the fill buffer and the block.
module acg_acq_blk #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N     = CFG.acq_taps,
    localparam int unsigned       ZW    = acg_acq_pkg::ZQ_W,
    localparam int unsigned       W     = acg_pkg::SMP_PER_WORD,
    localparam int unsigned       CNT_W = $clog2(W + 1),
    localparam int unsigned       J_W   = $clog2(N)
) (
    // Clock and reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Pass start or abort
    input  logic                                          clear_i,
    // Reader output: compacted samples of one word
    input  logic                                          in_valid_i,
    output logic                                          in_ready_o,
    input  logic        [         CNT_W-1:0]              in_cnt_i,
    input  logic signed [             W-1:0][1:0][ZW-1:0] in_smp_i,
    input  logic                                          in_bnd_i,
    input  logic        [acg_pkg::NCO_W-1:0]              in_theta_i,
    // Block start conditions
    input  logic                                          go_i,
    input  logic                                          par_i,
    // Computing block
    output logic                                          start_o,
    output logic                                          comp_valid_o,
    output logic        [           J_W-1:0]              comp_j_o,
    output logic        [             N-1:0][1:0][ZW-1:0] blk_o,
    output logic        [acg_pkg::NCO_W-1:0]              theta_o
);

  import acg_pkg::NCO_W;

  if (!acg_pkg::cfg_ok(CFG) || (N < 32) || ((N % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_blk: invalid configuration (taps even, at least 32)");
  end

  localparam int unsigned STG = 2 * W;  // staging entries
  localparam int unsigned STG_W = $clog2(STG + 1);
  localparam int unsigned FILL_W = $clog2(N + 1);
  localparam int unsigned SMP_W = 2 * ZW;  // one complex sample

  typedef logic [SMP_W-1:0] smp_t;

  smp_t [   STG-1:0] stg_q;
  logic [ STG_W-1:0] stg_n_q;
  smp_t [     N-1:0] fill_q;
  logic [FILL_W-1:0] fill_n_q;
  smp_t [     N-1:0] blk_q;
  logic [ NCO_W-1:0] th_pend_q;  // theta1 of the block after the one filling
  logic [ NCO_W-1:0] th_fill_q;  // theta1 of the block filling
  logic [ NCO_W-1:0] th_comp_q;  // theta1 of the computing block
  logic              busy_q;
  logic [   J_W-1:0] j_q;

  logic              accept;
  logic              fill_full;
  logic [ CNT_W-1:0] wr_n;  // samples moved from the staging into the fill buffer
  logic [ STG_W-1:0] kept_n;  // staged samples left after the move
  smp_t [   STG-1:0] stg_d;
  logic [ STG_W-1:0] stg_n_d;
  logic              start;

  assign accept     = in_valid_i && in_ready_o;
  assign in_ready_o = (stg_n_q <= STG_W'(W));
  assign fill_full  = (fill_n_q == FILL_W'(N));

  // ------------------------------------------------------------------------------------------
  // Staging: move min(staged, 8, room) samples to the fill buffer, then append the new word
  // ------------------------------------------------------------------------------------------
  always_comb begin
    logic [FILL_W-1:0] room;
    room = FILL_W'(N) - fill_n_q;
    wr_n = CNT_W'(W);
    if (FILL_W'(stg_n_q) < FILL_W'(wr_n)) begin
      wr_n = CNT_W'(stg_n_q);
    end
    if (room < FILL_W'(wr_n)) begin
      wr_n = CNT_W'(room);
    end
  end

  assign kept_n = stg_n_q - STG_W'(wr_n);

  always_comb begin
    for (int e = 0; e < STG; e++) begin
      stg_d[e] = '0;
      for (int m = 0; m <= W; m++) begin
        if ((wr_n == CNT_W'(m)) && (e + m < STG)) begin
          stg_d[e] = stg_q[(e+m<STG)?e+m : 0];
        end
      end
    end
    stg_n_d = kept_n;
    if (accept) begin
      // kept_n <= 8 here: the staging held at most 8 samples.
      for (int e = 0; e < STG; e++) begin
        for (int r = 0; r < W; r++) begin
          if ((STG_W'(r) < STG_W'(in_cnt_i)) && (kept_n + STG_W'(r) == STG_W'(e))) begin
            stg_d[e] = in_smp_i[r];
          end
        end
      end
      stg_n_d = kept_n + STG_W'(in_cnt_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_n_q <= '0;
    end else if (clear_i) begin
      stg_n_q <= '0;
    end else begin
      stg_n_q <= stg_n_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept || (wr_n != '0)) begin
      stg_q <= stg_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fill buffer: the moved samples land at fill_n_q .. fill_n_q + wr_n - 1
  // ------------------------------------------------------------------------------------------
  smp_t [W-1:0] rot;  // rot[(fill_n_q + e) mod 8] = staged sample e
  logic [N-1:0] wr_mask;

  always_comb begin
    for (int p = 0; p < W; p++) begin
      rot[p] = stg_q[3'(p-int'(fill_n_q[2:0]))];
    end
    wr_mask = N'((((N + W)'(1) << wr_n) - (N + W)'(1)) << fill_n_q);
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < N; p++) begin
      if (wr_mask[p]) begin
        fill_q[p] <= rot[p%W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_n_q <= '0;
    end else if (clear_i || start) begin
      fill_n_q <= '0;
    end else begin
      fill_n_q <= fill_n_q + FILL_W'(wr_n);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Block start and computing cycles
  // ------------------------------------------------------------------------------------------
  // The previous block's last computing cycle may be this one (blocks back to back); par_i
  // high now means parity 0 in the block's first cycle.
  assign start = fill_full && go_i && par_i && (!busy_q || (j_q == J_W'(N - 1))) && !clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      j_q    <= '0;
    end else if (clear_i) begin
      busy_q <= 1'b0;
      j_q    <= '0;
    end else if (start) begin
      busy_q <= 1'b1;
      j_q    <= '0;
    end else if (busy_q) begin
      busy_q <= (j_q != J_W'(N - 1));
      j_q    <= j_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      blk_q <= fill_q;
    end
  end

  // theta1: the fill buffer's value moves to the block, the pending one to the fill buffer.
  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      th_fill_q <= '0;
    end else if (start) begin
      th_fill_q <= th_pend_q;
    end
    if (start) begin
      th_comp_q <= th_fill_q;
    end
    if (accept && in_bnd_i) begin
      th_pend_q <= in_theta_i;
    end
  end

  assign start_o      = start;
  assign comp_valid_o = busy_q;
  assign comp_j_o     = j_q;
  assign blk_o        = blk_q;
  assign theta_o      = th_comp_q;

  // Assertions
`ifndef SYNTHESIS
  logic in_hold;  // the word waits and is not dropped by a clear
  assign in_hold = in_valid_i && !in_ready_o && !clear_i;

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_hold |=> (in_valid_i && $stable(
      {in_cnt_i, in_smp_i}
  )))
  else $error("acg_acq_blk: staged input changed before it was taken");

  a_in_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> (in_cnt_i <= CNT_W'(W)))
  else $error("acg_acq_blk: more than 8 samples in one word");

  a_stg_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stg_n_q <= STG_W'(STG))
  else $error("acg_acq_blk: staging overflow");

  a_start_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !par_i)
  else $error("acg_acq_blk: block started on parity 1");

  // One block phase pending at most: the block after the filling one (N > staging size).
  logic pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else if (clear_i) begin
      pend_q <= 1'b0;
    end else if (accept && in_bnd_i) begin
      pend_q <= 1'b1;
    end else if (start) begin
      pend_q <= 1'b0;
    end
  end

  a_bnd_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (accept && in_bnd_i) |-> (!pend_q || start))
  else $error("acg_acq_blk: block end while the next block's phase is pending");

  for (genvar t = 0; t < N; t++) begin : g_chk
    a_sample_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q |-> (blk_q[t][ZW-1:0] != {1'b1, {(ZW - 1) {1'b0}}}) &&
                   (blk_q[t][SMP_W-1:ZW] != {1'b1, {(ZW - 1) {1'b0}}}))
    else $error("acg_acq_blk: sample component outside -7 .. +7");
  end
`endif

endmodule
