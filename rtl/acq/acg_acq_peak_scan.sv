// acg_acq_peak_scan: step filter of the acquisition search (formats chapter, Acquisition
//   engine: visiting order and steps, threshold of step t, DL = 3).
// Function: reads the word of phase j (B cells of every section) per step and scans it half a
//   word a cycle: sections 0 .. S/2 - 1, then S/2 .. S - 1, so the visiting order (section,
//   then bin) is kept. Each valid cell of the half is compared with the step threshold T_t;
//   the half's sections with candidates go, in section order, one a cycle, into the candidate
//   queue (B MAG values, candidate mask, phase, group). The second half of a step always ends
//   with an entry flagged last (a marker, mask 0, when it has no candidate left). T_t is FLOOR
//   for the job's first DL + 1 steps, then the head of the threshold FIFO (DL + 1 entries),
//   which the inserter fills at each step end. The half presented in a cycle goes out to the
//   sums, the bests and the verification with a flag when it is used.
// Latency: rd_o is a register, one word ahead: word k + 1 is read while word k is scanned,
//   word 0 in the cycle after the preparation; a half takes one cycle plus one per further
//   section with candidates, plus the cycles it waits (stall_o).
// Handshakes: rd_o / rd_j_o (data in the bank of the word's parity from the cycle after rd_o
//   until that bank's next read), rd_sel_o the parity of the presented word; queue
//   q_valid_o / q_pop_i; thr_push_i one cycle, room guaranteed (asserted); hw_load_o marks a
//   presented half, hw_used_o / vw_used_o the cycle in which it is used.
module acg_acq_peak_scan #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam int unsigned       HS     = S / 2,
    localparam int unsigned       J_W    = $clog2(N),
    localparam int unsigned       NC_W   = acg_acq_pkg::NC_W,
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W,
    localparam int unsigned       PH_W   = acg_pkg::ACQ_PH_W,
    localparam int unsigned       PHX_W  = acg_pkg::ACQ_PH_W + 2,
    localparam int unsigned       G_W    = 4
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // Search control (acg_acq_peak)
    input  logic                                   prep_i,
    input  logic                                   scanning_i,
    input  logic                                   abort_i,
    input  logic                                   job_clr_i,
    input  logic                                   verify_i,
    input  logic [NC_W-1:0]                        floor_i,
    input  logic [  PH_W:0]                        phase_count_i,
    input  logic [   S-1:0][PHX_W-1:0]             base_i,
    input  logic [   S-1:0][  G_W-1:0]             grp_i,
    output logic                                   scan_end_o,
    output logic                                   busy_o,
    output logic [    31:0]                        stall_o,
    // Pass-buffer read port
    output logic                                   rd_o,
    output logic [ J_W-1:0]                        rd_j_o,
    output logic                                   rd_sel_o,
    input  logic [   S-1:0][    B-1:0][CELL_W-1:0] rd_word_i,
    // Candidate queue to the inserter
    output logic                                   q_valid_o,
    input  logic                                   q_pop_i,
    output logic [   B-1:0][ NC_W-1:0]             q_mag_o,
    output logic [   B-1:0]                        q_mask_o,
    output logic [PH_W-1:0]                        q_ph_o,
    output logic [ G_W-1:0]                        q_grp_o,
    output logic                                   q_last_o,
    // Threshold of a step end from the inserter
    input  logic                                   thr_push_i,
    input  logic [NC_W-1:0]                        thr_push_val_i,
    // Presented half to the sums, the bests and the verification
    output logic                                   hw_load_o,
    output logic                                   hw_used_o,
    output logic                                   vw_used_o,
    output logic                                   hw_half_o,
    output logic [ J_W-1:0]                        hw_j_o,
    output logic [  HS-1:0][    B-1:0][  NC_W-1:0] hw_mag_o,
    output logic [  HS-1:0][ PH_W-1:0]             hw_ph_o,
    output logic [  HS-1:0]                        hw_lv_o
);

  localparam int unsigned DL = 3;  // threshold lag in steps (formats chapter)
  localparam int unsigned VJ_MAX = 2;  // verification: j 0 .. 2
  localparam int unsigned QDEPTH = 2;  // candidate queue (section entries)
  localparam int unsigned PRE_W = $clog2(DL + 2);

  if (!acg_pkg::cfg_ok(CFG) || (S < 2) || ((S % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_peak_scan: needs an even number of sections, at least 2");
  end

  // Candidate queue entry: the candidates of one section in one step (mask 0: marker of a
  // step end without candidates); last marks the step's last entry.
  typedef struct packed {
    logic [B-1:0][NC_W-1:0] mag;
    logic [B-1:0]           mask;
    logic [PH_W-1:0]        ph;
    logic [G_W-1:0]         grp;
    logic                   last;
  } qent_t;

  // ------------------------------------------------------------------------------------------
  // Read sequencing. The read request rd_o is a register: a read decided in cycle c is
  // issued in c + 1 and its data is in its bank from c + 2. Words of even and odd j are in
  // different banks and a bank holds its read data until its next read, so the next word is
  // read while the presented one is scanned: a read is decided once at most one word stays
  // read and unused at the end of the cycle (the presented word and the next, one a bank),
  // so the read of word k + 2 into word k's bank is decided no earlier than the cycle in
  // which word k is used, and its data arrives after that cycle. The first read is decided
  // in the preparation cycle, so word 0 is presented in the same cycle as with a request in
  // the first scan cycle; word k + 1 is read by the cycle in which word k is used, so the
  // scan presents a word every cycle it can use one (no cycle is lost to the register).
  // rd_sel_o is the parity of the presented word: the banks show that word's data.
  // ------------------------------------------------------------------------------------------
  logic [J_W-1:0] sc_j_q;  // next word to read
  logic [  J_W:0] sc_left_q;  // words still to read
  logic [    1:0] nout_q;  // words read (decided) and not yet used, 0 .. 2
  logic [    1:0] nout_d;
  logic           rd_q;  // read request of this cycle (decided in the previous one)
  logic [J_W-1:0] rd_j_q;
  logic           rd_d;
  logic           pres_q;  // the oldest word read and not used has its data in its bank
  logic           pres_d;
  logic           half_q;  // its half being scanned (1: sections HS .. S - 1)
  logic [J_W-1:0] pres_j_q;
  logic [ HS-1:0] emitted_q;  // sections of the half already queued
  logic           half_done;  // the presented half is used in this cycle
  logic           use_word;  // the presented word is used in this cycle

  // At most one word stays unused after this cycle (use_word only while pres_q, so nout_q
  // is not 0 when it is high).
  assign rd_d = !abort_i && (prep_i || (scanning_i && (sc_left_q != '0) &&
      ((nout_q != 2'd2) || use_word)));
  assign nout_d = nout_q + {1'b0, rd_d} - {1'b0, use_word};
  // The oldest unused word has its data next cycle unless it is the one read next cycle.
  assign pres_d = (nout_d == 2'd2) || ((nout_d == 2'd1) && !rd_d);
  assign scan_end_o = scanning_i && (sc_left_q == '0) && (nout_d == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_j_q    <= '0;
      sc_left_q <= '0;
      nout_q    <= '0;
      rd_q      <= 1'b0;
      rd_j_q    <= '0;
      pres_q    <= 1'b0;
      half_q    <= 1'b0;
      pres_j_q  <= '0;
    end else if (abort_i) begin
      sc_left_q <= '0;
      nout_q    <= '0;
      rd_q      <= 1'b0;
      pres_q    <= 1'b0;
      half_q    <= 1'b0;
    end else if (prep_i) begin
      // Word 0 is read next cycle.
      sc_j_q    <= J_W'(1);
      sc_left_q <= verify_i ? (J_W + 1)'(VJ_MAX) : (J_W + 1)'(N - 1);
      nout_q    <= 2'd1;
      rd_q      <= 1'b1;
      rd_j_q    <= '0;
      pres_q    <= 1'b0;
      half_q    <= 1'b0;
      pres_j_q  <= '0;
    end else begin
      nout_q <= nout_d;
      rd_q   <= rd_d;
      pres_q <= pres_d;
      if (rd_d) begin
        sc_j_q    <= sc_j_q + 1'b1;
        sc_left_q <= sc_left_q - 1'b1;
        rd_j_q    <= sc_j_q;
      end
      if (use_word) begin
        half_q   <= 1'b0;
        pres_j_q <= pres_j_q + 1'b1;
      end else if (half_done) begin
        half_q <= 1'b1;
      end
    end
  end

  assign rd_o     = rd_q;
  assign rd_j_o   = rd_j_q;
  assign rd_sel_o = pres_j_q[0];

  // Cells of the presented half: MAG, phase and validity (every bin of a section shares ph).
  logic [HS-1:0][   B-1:0][NC_W-1:0] h_mag;
  logic [HS-1:0][PH_W-1:0]           h_ph;
  logic [HS-1:0]                     h_lv;
  logic [HS-1:0][ G_W-1:0]           h_grp;

  for (genvar s = 0; s < HS; s++) begin : g_cell
    logic [PHX_W-1:0] ph;
    assign ph       = (half_q ? base_i[HS+s] : base_i[s]) + PHX_W'(pres_j_q);
    assign h_ph[s]  = ph[PH_W-1:0];
    assign h_lv[s]  = !verify_i && (ph < PHX_W'(phase_count_i));
    assign h_grp[s] = half_q ? grp_i[HS+s] : grp_i[s];
    for (genvar b = 0; b < B; b++) begin : g_bin
      assign h_mag[s][b] = half_q ? rd_word_i[HS+s][b][CELL_W-1-:NC_W] :
          rd_word_i[s][b][CELL_W-1-:NC_W];
    end
  end

  // Step threshold: FLOOR for the job's first DL + 1 steps, then the threshold FIFO's head.
  // Both change only when a word is used, so the two halves of a step share one threshold.
  logic [ NC_W-1:0] thr_head;
  logic             thr_head_v;
  logic             thr_pop;
  logic             thr_in_ready;
  logic [PRE_W-1:0] pre_q;  // job steps filtered with FLOOR, up to DL + 1
  logic             pre;
  logic [ NC_W-1:0] thr;
  logic             thr_ok;

  assign pre    = (32'(pre_q) <= DL);
  assign thr    = pre ? floor_i : thr_head;
  assign thr_ok = pre || thr_head_v;

  // Candidates and the section entry to queue (the first section of the half not yet queued).
  // last_in_half: at most one section with candidates remains; it is an OR tree of pairs
  // (any, two or more) so that the read decision does not wait on the priority chain.
  logic  [HS-1:0][B-1:0] cand;
  logic  [HS-1:0]        sec_has;
  logic  [HS-1:0]        sec_rem;
  logic  [HS-1:0]        sec_first;  // one-hot of the section queued in this cycle
  logic                  last_in_half;
  logic                  q_want;  // the half pushes an entry in this cycle
  qent_t                 q_in;
  logic                  q_in_valid;
  logic                  q_in_ready;

  for (genvar s = 0; s < HS; s++) begin : g_cand
    for (genvar b = 0; b < B; b++) begin : g_bin
      assign cand[s][b] = h_lv[s] && (h_mag[s][b] >= thr);
    end
    assign sec_has[s] = |cand[s];
  end

  assign sec_rem   = sec_has & ~emitted_q;
  assign sec_first = sec_rem & ~(sec_rem - HS'(1));

  always_comb begin
    logic [HS-1:0] any;
    logic [HS-1:0] multi;
    any   = sec_rem;
    multi = '0;
    for (int d = 1; d < HS; d = 2 * d) begin
      for (int s = 0; s + d < HS; s = s + 2 * d) begin
        multi[s] = multi[s] || multi[s+d] || (any[s] && any[s+d]);
        any[s]   = any[s] || any[s+d];
      end
    end
    last_in_half = !multi[0];
  end

  assign q_want = half_q || (sec_rem != '0);

  always_comb begin
    q_in      = '0;
    q_in.last = half_q && last_in_half;
    for (int s = 0; s < HS; s++) begin
      if (sec_first[s]) begin
        q_in.mag  = h_mag[s];
        q_in.mask = cand[s];
        q_in.ph   = h_ph[s];
        q_in.grp  = h_grp[s];
      end
    end
  end

  assign q_in_valid = scanning_i && pres_q && !verify_i && thr_ok && q_want && !abort_i;
  assign half_done = scanning_i && pres_q && !abort_i &&
      (verify_i || (thr_ok && (!q_want || (q_in_ready && last_in_half))));
  // The verification reads section 0 only (first half): its word is used at once.
  assign use_word = half_done && (half_q || verify_i);
  assign thr_pop = use_word && !verify_i && !pre;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= '0;
    end else if (half_done || prep_i) begin
      emitted_q <= '0;
    end else if (q_in_valid && q_in_ready) begin
      emitted_q <= emitted_q | sec_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= '0;
    end else if (job_clr_i) begin
      pre_q <= '0;
    end else if (use_word && !verify_i && pre) begin
      pre_q <= pre_q + 1'b1;
    end
  end

  // Stall: the presented search half waits for its threshold or for room in the queue.
  logic [31:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (job_clr_i) begin
      stall_q <= '0;
    end else if (scanning_i && pres_q && !verify_i && !(thr_ok && (!q_want || q_in_ready)) &&
                 (stall_q != '1)) begin
      stall_q <= stall_q + 32'd1;
    end
  end

  assign stall_o = stall_q;

  // ------------------------------------------------------------------------------------------
  // Candidate queue and threshold FIFO. The threshold FIFO holds at most DL + 1 values: a
  // value enters when a step ends in the inserter, one leaves when step t >= DL + 1 is used,
  // and the scan uses step t only once step t - 1 - DL has ended.
  // ------------------------------------------------------------------------------------------
  qent_t                        q_out;
  logic                         q_flush;
  logic  [$clog2(QDEPTH+1)-1:0] q_count;  // occupancies, for the assertions only
  logic  [  $clog2(DL + 2)-1:0] thr_count;

  assign q_flush = abort_i || job_clr_i;

  acg_fifo_sync #(
      .data_t(qent_t),
      .DEPTH (QDEPTH)
  ) u_cand_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (q_flush),
      .in_valid_i (q_in_valid),
      .in_ready_o (q_in_ready),
      .in_data_i  (q_in),
      .out_valid_o(q_valid_o),
      .out_ready_i(q_pop_i),
      .out_data_o (q_out),
      .count_o    (q_count)
  );

  acg_fifo_sync #(
      .data_t(logic [NC_W-1:0]),
      .DEPTH (DL + 1)
  ) u_thr_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (q_flush),
      .in_valid_i (thr_push_i),
      .in_ready_o (thr_in_ready),
      .in_data_i  (thr_push_val_i),
      .out_valid_o(thr_head_v),
      .out_ready_i(thr_pop),
      .out_data_o (thr_head),
      .count_o    (thr_count)
  );

  assign q_mag_o   = q_out.mag;
  assign q_mask_o  = q_out.mask;
  assign q_ph_o    = q_out.ph;
  assign q_grp_o   = q_out.grp;
  assign q_last_o  = q_out.last;
  assign busy_o    = (nout_q != 2'd0) || q_valid_o;

  // Presented half: the registers behind it load in every presented cycle (the word does not
  // change until the next read), so their enable is a flop and not the end of the half.
  assign hw_load_o = pres_q;
  assign hw_used_o = half_done && !verify_i;
  assign vw_used_o = use_word && verify_i;
  assign hw_half_o = half_q;
  assign hw_j_o    = pres_j_q;
  assign hw_mag_o  = h_mag;
  assign hw_ph_o   = h_ph;
  assign hw_lv_o   = h_lv;

  // Assertions
`ifndef SYNTHESIS
  a_thr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) thr_push_i |-> thr_in_ready)
  else $error("acg_acq_peak_scan: threshold FIFO full at a step end");

  a_sec_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sec_first))
  else $error("acg_acq_peak_scan: two section entries queued at once");

  a_last_in_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_in_half == ((sec_rem & ~sec_first) == '0))
  else $error("acg_acq_peak_scan: last-section tree differs from the priority choice");

  a_q_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(q_count) <= QDEPTH)
  else $error("acg_acq_peak_scan: candidate queue above its depth");

  a_thr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(thr_count) <= DL + 1)
  else $error("acg_acq_peak_scan: threshold FIFO above DL + 1 entries");

  a_pres_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pres_q, half_q, rd_q, nout_q}
  ))
  else $error("acg_acq_peak_scan: unknown scan control");

  a_nout_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nout_q <= 2'd2)
  else $error("acg_acq_peak_scan: more than two words read and unused");

  a_nout_prep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prep_i |-> (nout_q == 2'd0))
  else $error("acg_acq_peak_scan: a pass prepared with words read and unused");

  a_pres_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pres_q == ((nout_q == 2'd2) || ((nout_q == 2'd1) && !rd_q)))
  else $error("acg_acq_peak_scan: presented flag differs from the words read");

  // A read never goes to the bank of the presented word while that word is unused.
  a_rd_other_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_q && (nout_q == 2'd2)) |-> (rd_j_q[0] != pres_j_q[0]))
  else $error("acg_acq_peak_scan: read into the bank of the presented word");
`else
  logic unused_cnt;
  assign unused_cnt = ^{thr_in_ready, q_count, thr_count};
`endif

endmodule
