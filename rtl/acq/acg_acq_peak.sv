// acg_acq_peak: peak search of the acquisition engine (formats chapter, Acquisition engine:
//   peak list, cell key, group bests, exclusion zone, steps, distinct peak list L, DL = 3).
// Function: a search pass reads the word of phase j (B cells of every section) per step,
//   j = 0 .. N - 1. The scan compares the valid cells with the step threshold T_t and pushes,
//   in section order, one entry per section with candidates (a marker for a step without any)
//   into a candidate queue. The inserter holds one section entry: each cycle its remaining
//   candidates are checked against L at once; the leading ones L drops are consumed with the
//   first one L takes, which is inserted (its zone or the eighth entry removed). After a step's
//   last entry T = max(FLOOR, MAG of L[7]) enters the threshold FIFO, which gives step t the T
//   of step t - 1 - DL (FLOOR for the job's first DL + 1 steps). SUM, CNT and a best cell per
//   section (strictly larger MAG replaces) run beside it; after the pass the section bests are
//   folded into the group bests (S cycles) and the job's best entry. Verification (verify = 1):
//   section 0, j 0 .. 2, beta -1 .. 1, the largest MAG (ties: lower j, lower beta) is vbest_o.
//   first = 1 clears L, the group bests, the sums, the SAT flags and the threshold FIFO.
// Latency: srch_done_o at least N + S + 9 cycles after the accepting cycle (one step a cycle
//   while every step has at most one section with candidates; each further section entry and
//   each further insertion of an entry one cycle); verification 9.
// Handshakes: srch_valid_i / srch_ready_o, ready only while idle; srch_done_o one cycle, with
//   the results final. abort_i returns to idle at once. rd_* to acg_acq_pi: read data one cycle
//   after rd_o, held until the next read (a word is read only once the previous one is used).
module acg_acq_peak #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam int unsigned       J_W    = $clog2(N),
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W
) (
    // Clock and reset
    input  logic                                                                 clk_i,
    input  logic                                                                 rst_ni,
    // Search command
    input  logic                                                                 srch_valid_i,
    output logic                                                                 srch_ready_o,
    input  acg_acq_pkg::acg_acq_srch_t                                           srch_i,
    output logic                                                                 srch_done_o,
    input  logic                                                                 abort_i,
    // Pass-buffer read port (acg_acq_pi)
    output logic                                                                 rd_act_o,
    output logic                                                                 rd_o,
    output logic                                                                 rd_pbuf_o,
    output logic                       [             J_W-1:0]                    rd_j_o,
    input  logic                       [               S-1:0][B-1:0][CELL_W-1:0] rd_word_i,
    // Clamp flags of the pass in each pass buffer
    input  logic                       [                 1:0]                    pb_sat_i,
    input  logic                       [                 1:0]                    pb_nc_sat_i,
    // Results
    output acg_pkg::acg_acq_peak_t     [acg_pkg::ACQ_TOP-1:0]                    list_o,
    output logic                       [                 3:0]                    peaks_o,
    output acg_pkg::acg_acq_peak_t     [               S-1:0]                    gbest_o,
    output acg_pkg::acg_acq_peak_t                                               best_o,
    output logic                       [                31:0]                    stall_o,
    output logic                       [                63:0]                    sum_o,
    output logic                       [                31:0]                    cnt_o,
    output acg_pkg::acg_acq_peak_t                                               vbest_o,
    output logic                                                                 sat_o,
    output logic                                                                 nc_sat_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned TOP = ACQ_TOP;
  localparam int unsigned DL = 3;  // threshold lag in steps (formats chapter)
  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned SEC_W = $clog2(S);
  localparam int unsigned PH_W = ACQ_PH_W;
  localparam int unsigned PHX_W = ACQ_PH_W + 2;  // win + r N + j without wrap
  localparam int unsigned G_W = 4;  // code group (SECTION field)
  localparam int unsigned X_W = 8 + LOG2B;  // absolute bin x = {d, b}
  localparam int unsigned DX_W = X_W + 3;  // signed bin differences with a margin of ZB
  localparam int unsigned PD_W = PH_W + 1;  // signed phase differences
  localparam int unsigned TOP_W = $clog2(TOP + 1);
  localparam int unsigned SSUM_W = NC_W + LOG2B;  // sum of a section's word
  localparam int unsigned WSUM_W = SSUM_W + SEC_W;  // sum of a word of all sections
  localparam int unsigned WCNT_W = LOG2B + SEC_W + 1;  // valid cells of a word
  localparam int unsigned VJ_MAX = 2;  // verification: j 0 .. 2
  localparam int unsigned VB_LO = B / 2 - 1;  // verification: bins of beta -1 .. 1 from here
  localparam int unsigned QDEPTH = 2;  // candidate queue (section entries)

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_peak: invalid configuration");
  end
  if ((S < 2) || (S > MAX_SEC) || !is_pow2(
          S
      ) || !is_pow2(
          N
      ) || (N < 8) || (N > MAX_TAPS)) begin : g_sec_check
    $error("acg_acq_peak: needs 2 .. 16 sections and 8 .. 128 taps, powers of two");
  end
  if (!is_pow2(B) || (B < 4) || (B > MAX_BINS)) begin : g_bins_check
    $error("acg_acq_peak: acq_bins must be a power of two of 4 .. 8");
  end

  // An entry of L (and a group best): the cell and its key fields. Key order: larger MAG,
  // then lower pass, group, phase and bin; within one pass d is fixed, so x orders as b.
  typedef struct packed {
    logic [NC_W-1:0] mag;
    logic [7:0]      pass;
    logic [G_W-1:0]  grp;
    logic [PH_W-1:0] ph;
    logic [X_W-1:0]  x;
  } ent_t;

  // Candidate queue entry: the candidates of one section in one step (mask 0: marker of a
  // step without candidates); last marks the step's last entry.
  typedef struct packed {
    logic [B-1:0][NC_W-1:0] mag;
    logic [B-1:0]           mask;
    logic [PH_W-1:0]        ph;
    logic [G_W-1:0]         grp;
    logic                   last;
  } qent_t;

  function automatic logic key_gt(ent_t c, ent_t e);
    return {c.mag, ~c.pass, ~c.grp, ~c.ph, ~c.x} > {e.mag, ~e.pass, ~e.grp, ~e.ph, ~e.x};
  endfunction

  function automatic acg_acq_peak_t to_peak(ent_t e, logic v);
    acg_acq_peak_t p;
    p = '0;
    if (v) begin
      p.mag     = e.mag;
      p.pass    = e.pass;
      p.section = e.grp;
      p.phase   = e.ph;
      p.bin     = 8'(e.x[LOG2B-1:0]) - 8'(B / 2);
    end
    return p;
  endfunction

  typedef enum logic [2:0] {
    ST_IDLE,   // ready for a command
    ST_PREP,   // section phase offsets
    ST_SCAN,   // words read, filtered and queued
    ST_DRAIN,  // queue, inserter and sums empty
    ST_FOLD,   // section bests into the group bests, one section a cycle
    ST_DONE    // results final
  } state_e;

  state_e        st_q;
  state_e        st_d;
  acg_acq_srch_t cmd_q;  // command, kept for the whole search
  logic          accept;
  logic          job_clr;
  logic          scan_end;  // every word read and used
  logic          drained;
  logic          fold_last;

  assign accept  = srch_valid_i && srch_ready_o && !abort_i;
  assign job_clr = accept && srch_i.first;

  // ------------------------------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      ST_IDLE:  if (accept) st_d = ST_PREP;
      ST_PREP:  st_d = ST_SCAN;
      ST_SCAN:  if (scan_end) st_d = ST_DRAIN;
      ST_DRAIN: if (drained) st_d = cmd_q.verify ? ST_DONE : ST_FOLD;
      ST_FOLD:  if (fold_last) st_d = ST_DONE;
      ST_DONE:  st_d = ST_IDLE;
      default:  st_d = ST_IDLE;
    endcase
    if (abort_i) begin
      st_d = ST_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q <= ST_IDLE;
    end else begin
      st_q <= st_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (accept) begin
      cmd_q <= srch_i;
    end
  end

  assign srch_ready_o = (st_q == ST_IDLE);
  assign srch_done_o  = (st_q == ST_DONE);

  // ------------------------------------------------------------------------------------------
  // Per-section phase offsets: base = win + r N, r = s mod 2^group; code group g = s >> group.
  // ------------------------------------------------------------------------------------------
  logic [S-1:0][PHX_W-1:0] base_q;
  logic [S-1:0][  G_W-1:0] grp_q;

  always_ff @(posedge clk_i) begin
    if (st_q == ST_PREP) begin
      for (int s = 0; s < S; s++) begin
        logic [31:0] rank;
        rank = 32'(s) & ((32'd1 << cmd_q.group) - 32'd1);
        base_q[s] <= PHX_W'(cmd_q.win) + PHX_W'(rank << J_W);
        grp_q[s]  <= G_W'(32'(s) >> cmd_q.group);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Scan. A word is read (rd_o) when no word is presented or the presented one is used in
  // this cycle; it is presented on rd_word_i from the next cycle until the next read. A search
  // word is used when its section entries are all queued and its step threshold was there.
  // ------------------------------------------------------------------------------------------
  logic [J_W-1:0] sc_j_q;  // next word to read
  logic [  J_W:0] sc_left_q;  // words still to read
  logic           pres_q;  // a word is presented
  logic [J_W-1:0] pres_j_q;
  logic [  S-1:0] emitted_q;  // its sections already queued
  logic           use_word;  // the presented word is used in this cycle
  logic           rd_iss;
  logic           scanning;

  assign scanning = (st_q == ST_SCAN);
  assign rd_iss   = scanning && (sc_left_q != '0) && (!pres_q || use_word) && !abort_i;
  assign scan_end = scanning && (sc_left_q == '0) && (!pres_q || use_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_j_q    <= '0;
      sc_left_q <= '0;
      pres_q    <= 1'b0;
    end else if (abort_i) begin
      sc_left_q <= '0;
      pres_q    <= 1'b0;
    end else if (st_q == ST_PREP) begin
      sc_j_q    <= '0;
      sc_left_q <= cmd_q.verify ? (J_W + 1)'(VJ_MAX + 1) : (J_W + 1)'(N);
      pres_q    <= 1'b0;
    end else begin
      if (rd_iss) begin
        sc_j_q    <= sc_j_q + 1'b1;
        sc_left_q <= sc_left_q - 1'b1;
      end
      if (rd_iss) begin
        pres_q <= 1'b1;
      end else if (use_word) begin
        pres_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_iss) begin
      pres_j_q <= sc_j_q;
    end
  end

  assign rd_o      = rd_iss;
  assign rd_j_o    = sc_j_q;
  assign rd_pbuf_o = cmd_q.pbuf;
  assign rd_act_o  = (st_q == ST_PREP) || scanning || (st_q == ST_DRAIN);

  // Cells of the presented word: MAG, phase and validity (every bin of a section shares ph).
  logic [S-1:0][   B-1:0][NC_W-1:0] w_mag;
  logic [S-1:0][PH_W-1:0]           w_ph;
  logic [S-1:0]                     w_lv;

  for (genvar s = 0; s < S; s++) begin : g_cell
    logic [PHX_W-1:0] ph;
    assign ph      = base_q[s] + PHX_W'(pres_j_q);
    assign w_ph[s] = ph[PH_W-1:0];
    assign w_lv[s] = !cmd_q.verify && (ph < PHX_W'(cmd_q.phase_count));
    for (genvar b = 0; b < B; b++) begin : g_bin
      assign w_mag[s][b] = rd_word_i[s][b][CELL_W-1-:NC_W];
    end
  end

  // Step threshold: FLOOR for the job's first DL + 1 steps, then the threshold FIFO's head.
  logic [        NC_W-1:0] thr_head;
  logic                    thr_head_v;
  logic                    thr_pop;
  logic                    thr_push_q;
  logic [        NC_W-1:0] thr_push_val;
  logic                    thr_in_ready;
  logic [$clog2(DL+2)-1:0] pre_q;  // job steps filtered with FLOOR, up to DL + 1
  logic                    pre;
  logic [        NC_W-1:0] thr;
  logic                    thr_ok;

  assign pre    = (32'(pre_q) <= DL);
  assign thr    = pre ? cmd_q.floor : thr_head;
  assign thr_ok = pre || thr_head_v;

  // Candidates and the section entry to queue (the first section not yet queued).
  logic  [S-1:0][B-1:0] cand;
  logic  [S-1:0]        sec_has;
  logic  [S-1:0]        sec_rem;
  logic  [S-1:0]        sec_first;  // one-hot of the section queued in this cycle
  logic                 last_ent;  // this entry is the word's last
  qent_t                q_in;
  logic                 q_in_valid;
  logic                 q_in_ready;

  for (genvar s = 0; s < S; s++) begin : g_cand
    for (genvar b = 0; b < B; b++) begin : g_bin
      assign cand[s][b] = w_lv[s] && (w_mag[s][b] >= thr);
    end
    assign sec_has[s] = |cand[s];
  end

  assign sec_rem   = sec_has & ~emitted_q;
  assign sec_first = sec_rem & ~(sec_rem - S'(1));
  assign last_ent  = ((sec_rem & ~sec_first) == '0);

  always_comb begin
    q_in      = '0;
    q_in.last = last_ent;
    for (int s = 0; s < S; s++) begin
      if (sec_first[s]) begin
        q_in.mag  = w_mag[s];
        q_in.mask = cand[s];
        q_in.ph   = w_ph[s];
        q_in.grp  = grp_q[s];
      end
    end
  end

  assign q_in_valid = scanning && pres_q && !cmd_q.verify && thr_ok && !abort_i;
  assign use_word   = pres_q && (cmd_q.verify || (q_in_valid && q_in_ready && last_ent));
  assign thr_pop    = use_word && !cmd_q.verify && !pre;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emitted_q <= '0;
    end else if (use_word || (st_q == ST_PREP)) begin
      emitted_q <= '0;
    end else if (q_in_valid && q_in_ready) begin
      emitted_q <= emitted_q | sec_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= '0;
    end else if (job_clr) begin
      pre_q <= '0;
    end else if (use_word && !cmd_q.verify && pre) begin
      pre_q <= pre_q + 1'b1;
    end
  end

  // Stall: the presented search word waits for its threshold or for room in the queue.
  logic [31:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (job_clr) begin
      stall_q <= '0;
    end else if (scanning && pres_q && !cmd_q.verify && !(thr_ok && q_in_ready) &&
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
  qent_t q_out;
  logic  q_out_valid;
  logic  q_pop;
  logic  q_flush;

  assign q_flush = abort_i || job_clr;

  // Occupancies, for the assertions only.
  logic [$clog2(QDEPTH+1)-1:0] q_count;
  logic [    $clog2(DL+2)-1:0] thr_count;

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
      .out_valid_o(q_out_valid),
      .out_ready_i(q_pop),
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
      .in_valid_i (thr_push_q),
      .in_ready_o (thr_in_ready),
      .in_data_i  (thr_push_val),
      .out_valid_o(thr_head_v),
      .out_ready_i(thr_pop),
      .out_data_o (thr_head),
      .count_o    (thr_count)
  );

  // ------------------------------------------------------------------------------------------
  // Inserter. cur_q holds one section entry; in each cycle every remaining candidate b is
  // decided against L as it stands (zone Z, K(c) > K(e)); the candidates up to the first
  // one L takes are consumed, and that one is inserted. The entry is released when no
  // candidate remains (a marker at once), and the next one is taken from the queue.
  // ------------------------------------------------------------------------------------------
  qent_t                     cur_q;
  logic                      cur_v_q;
  logic  [TOP-1:0]           ev_q;  // valid entries of L (a prefix)
  ent_t  [TOP-1:0]           e_q;
  logic  [  B-1:0]           take;  // candidate b would be inserted
  logic  [  B-1:0]           take_first;
  logic                      ins;  // a candidate is inserted in this cycle
  logic  [  B-1:0]           consumed;
  logic  [  B-1:0]           cur_rem;
  logic                      cur_done;
  logic  [TOP-1:0]           zg;  // entry i shares the cell's group and is within ZC in phase
  logic  [TOP-1:0]           tlt;  // the cell's (pass, group, phase) is lower than entry i's
  logic  [TOP-1:0]           teq;
  logic  [TOP-1:0][DX_W-1:0] dx_lo;  // x of entry i less d B less ZB (signed)
  logic  [TOP-1:0][DX_W-1:0] dx_hi;
  logic  [  B-1:0][ TOP-1:0] zone;  // candidate b, entry i in one zone
  logic  [  B-1:0][ TOP-1:0] gt;  // K(candidate b) > K(entry i)
  logic  [X_W-1:0]           dpx;  // d B of the pass

  assign dpx = {cmd_q.dpass, LOG2B'(0)};

  for (genvar i = 0; i < TOP; i++) begin : g_ent
    logic signed [PD_W-1:0] pd;
    logic signed [DX_W-1:0] dx;
    assign pd = $signed({1'b0, cur_q.ph}) - $signed({1'b0, e_q[i].ph});
    assign zg[i] = ev_q[i] && (e_q[i].grp == cur_q.grp) && (pd <= $signed(
        PD_W'(cmd_q.zc)
    )) && (pd >= -$signed(
        PD_W'(cmd_q.zc)
    ));
    assign tlt[i] = {cmd_q.pass, cur_q.grp, cur_q.ph} < {e_q[i].pass, e_q[i].grp, e_q[i].ph};
    assign teq[i] = {cmd_q.pass, cur_q.grp, cur_q.ph} == {e_q[i].pass, e_q[i].grp, e_q[i].ph};
    assign dx = $signed(DX_W'(e_q[i].x)) - $signed(DX_W'(dpx));
    assign dx_lo[i] = DX_W'(dx - $signed(DX_W'(cmd_q.zb)));
    assign dx_hi[i] = DX_W'(dx + $signed(DX_W'(cmd_q.zb)));
  end

  for (genvar b = 0; b < B; b++) begin : g_lane
    logic zany;
    logic beat;
    for (genvar i = 0; i < TOP; i++) begin : g_ent
      logic mgt;
      logic meq;
      logic blt;
      assign mgt = cur_q.mag[b] > e_q[i].mag;
      assign meq = cur_q.mag[b] == e_q[i].mag;
      if (b == B - 1) begin : g_blt_last
        assign blt = 1'b0;
      end else begin : g_blt
        assign blt = e_q[i].x[LOG2B-1:0] > LOG2B'(b);
      end
      assign gt[b][i] = mgt || (meq && (tlt[i] || (teq[i] && blt)));
      assign zone[b][i] = zg[i] && ($signed(
          dx_lo[i]
      ) <= $signed(
          DX_W'(b)
      )) && ($signed(
          dx_hi[i]
      ) >= $signed(
          DX_W'(b)
      ));
    end
    assign zany    = |zone[b];
    assign beat    = &(~zone[b] | gt[b]);
    assign take[b] = cur_v_q && cur_q.mask[b] && (zany ? beat : (!ev_q[TOP-1] || gt[b][TOP-1]));
  end

  assign take_first = take & ~(take - B'(1));
  assign ins        = |take;
  // Consumed: every remaining candidate up to and including the first one taken.
  assign consumed   = ins ? (cur_q.mask & ((take_first - B'(1)) | take_first)) : cur_q.mask;
  assign cur_rem    = cur_q.mask & ~consumed;
  assign cur_done   = cur_v_q && (cur_rem == '0);
  assign q_pop      = q_out_valid && (!cur_v_q || cur_done) && !q_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_v_q <= 1'b0;
    end else if (q_flush) begin
      cur_v_q <= 1'b0;
    end else if (q_pop) begin
      cur_v_q <= 1'b1;
    end else if (cur_done) begin
      cur_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_pop) begin
      cur_q <= q_out;
    end else if (cur_v_q) begin
      cur_q.mask <= cur_rem;
    end
  end

  // Insertion of the taken candidate c: the entries of its zone (or L[7] when L is full and
  // no entry shares its zone) are removed; the kept entries keep their order and c goes
  // after the kept entries that beat it.
  ent_t                        c_ent;
  logic [  TOP-1:0]            c_zone;
  logic [  TOP-1:0]            c_gt;
  logic [  TOP-1:0]            rem;
  logic [  TOP-1:0]            kept;
  logic [  TOP-1:0][TOP_W-1:0] pos;  // new position of kept entry i
  logic [TOP_W-1:0]            c_pos;
  logic [TOP_W-1:0]            n_new;
  ent_t [  TOP-1:0]            e_new;
  logic [  TOP-1:0]            ev_new;

  always_comb begin
    c_ent      = '0;
    c_ent.pass = cmd_q.pass;
    c_ent.grp  = cur_q.grp;
    c_ent.ph   = cur_q.ph;
    c_zone     = '0;
    c_gt       = '0;
    for (int b = 0; b < B; b++) begin
      if (take_first[b]) begin
        c_ent.mag = cur_q.mag[b];
        c_ent.x   = dpx | X_W'(b);
        c_zone    = zone[b];
        c_gt      = gt[b];
      end
    end
  end

  always_comb begin
    logic [TOP_W-1:0] k;
    rem   = (c_zone != '0) ? c_zone : {ev_q[TOP-1], {(TOP - 1) {1'b0}}};
    kept  = ev_q & ~rem;
    k     = '0;
    c_pos = '0;
    for (int i = 0; i < TOP; i++) begin
      pos[i] = k + TOP_W'(c_gt[i]);
      k += TOP_W'(kept[i]);
      c_pos += TOP_W'(kept[i] && !c_gt[i]);
    end
    n_new = k + TOP_W'(1);
  end

  always_comb begin
    for (int q = 0; q < TOP; q++) begin
      e_new[q]  = '0;
      ev_new[q] = (TOP_W'(q) < n_new);
      if (c_pos == TOP_W'(q)) begin
        e_new[q] = c_ent;
      end
      for (int i = 0; i < TOP; i++) begin
        if (kept[i] && (pos[i] == TOP_W'(q))) begin
          e_new[q] = e_new[q] | e_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else if (job_clr) begin
      ev_q <= '0;
    end else if (ins) begin
      ev_q <= ev_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins) begin
      e_q <= e_new;
    end
  end

  // Threshold after a step's last entry, from L as that entry left it (next cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_push_q <= 1'b0;
    end else if (q_flush) begin
      thr_push_q <= 1'b0;
    end else begin
      thr_push_q <= cur_done && cur_q.last;
    end
  end

  always_comb begin
    logic [NC_W-1:0] m7;
    m7           = ev_q[TOP-1] ? e_q[TOP-1].mag : '0;
    thr_push_val = (m7 > cmd_q.floor) ? m7 : cmd_q.floor;
  end

  always_comb begin
    logic [TOP_W-1:0] n;
    n = '0;
    for (int i = 0; i < TOP; i++) begin
      list_o[i] = to_peak(e_q[i], ev_q[i]);
      n += TOP_W'(ev_q[i]);
    end
    peaks_o = 4'(n);
  end

  // ------------------------------------------------------------------------------------------
  // Used words: their cells in a register, then the sums and the section bests. The register
  // takes the presented word in every cycle it is presented (the word does not change until
  // the next read), so its enable is a flop and not the end of the word's last entry.
  // ------------------------------------------------------------------------------------------
  logic                               uw_v_q;  // search word
  logic                               uv_v_q;  // verification word
  logic [J_W-1:0]                     uw_j_q;
  logic [  S-1:0][   B-1:0][NC_W-1:0] uw_mag_q;
  logic [  S-1:0][PH_W-1:0]           uw_ph_q;
  logic [  S-1:0]                     uw_lv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uw_v_q <= 1'b0;
      uv_v_q <= 1'b0;
    end else begin
      uw_v_q <= use_word && !cmd_q.verify && !abort_i;
      uv_v_q <= use_word && cmd_q.verify && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pres_q) begin
      uw_mag_q <= w_mag;
      uw_ph_q  <= w_ph;
      uw_lv_q  <= w_lv;
      uw_j_q   <= pres_j_q;
    end
  end

  // Sums: half a section's bins (stage 0), the section (stage 1), over the sections (stage
  // 2), then SUM and CNT (stage 3).
  localparam int unsigned HB = B / 2;  // bins of a half
  localparam int unsigned HSUM_W = NC_W + LOG2B - 1;

  logic [     S-1:0][       1:0][HSUM_W-1:0] hsum_q;
  logic [     S-1:0]                         h_lv_q;
  logic                                      s0_v_q;
  logic [     S-1:0][SSUM_W-1:0]             ssum_q;
  logic [     S-1:0]                         s_lv_q;
  logic                                      s1_v_q;
  logic [WSUM_W-1:0]                         wsum_q;
  logic [WCNT_W-1:0]                         wcnt_q;
  logic                                      s2_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_v_q <= 1'b0;
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
    end else begin
      s0_v_q <= uw_v_q && !abort_i;
      s1_v_q <= s0_v_q && !abort_i;
      s2_v_q <= s1_v_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (uw_v_q) begin
      for (int s = 0; s < S; s++) begin
        for (int h = 0; h < 2; h++) begin
          logic [HSUM_W-1:0] a;
          a = '0;
          for (int b = 0; b < HB; b++) begin
            a += HSUM_W'(uw_mag_q[s][h*HB+b]);
          end
          hsum_q[s][h] <= uw_lv_q[s] ? a : '0;
        end
      end
      h_lv_q <= uw_lv_q;
    end
    if (s0_v_q) begin
      for (int s = 0; s < S; s++) begin
        ssum_q[s] <= SSUM_W'(hsum_q[s][0]) + SSUM_W'(hsum_q[s][1]);
      end
      s_lv_q <= h_lv_q;
    end
    if (s1_v_q) begin
      logic [WSUM_W-1:0] a;
      logic [WCNT_W-1:0] c;
      a = '0;
      c = '0;
      for (int s = 0; s < S; s++) begin
        a += WSUM_W'(ssum_q[s]);
        c += WCNT_W'(s_lv_q[s]);
      end
      wsum_q <= a;
      wcnt_q <= c << LOG2B;
    end
  end

  // Job SUM (64 bits) as two 32-bit halves: the low half's carry joins the high half one
  // cycle later; the drain waits for it.
  logic [31:0] sum_lo_q;
  logic [31:0] sum_hi_q;
  logic        sum_cy_q;
  logic [31:0] cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      sum_cy_q <= 1'b0;
      cnt_q    <= '0;
    end else if (job_clr) begin
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      sum_cy_q <= 1'b0;
      cnt_q    <= '0;
    end else begin
      logic [32:0] lo;
      lo = {1'b0, sum_lo_q} + (s2_v_q ? 33'(wsum_q[31:0]) : 33'd0);
      sum_lo_q <= lo[31:0];
      sum_cy_q <= lo[32];
      sum_hi_q <= sum_hi_q + (s2_v_q ? 32'(wsum_q[WSUM_W-1:32]) : 32'd0) + 32'(sum_cy_q);
      if (s2_v_q) begin
        cnt_q <= cnt_q + 32'(wcnt_q);
      end
    end
  end

  assign sum_o = {sum_hi_q, sum_lo_q};
  assign cnt_o = cnt_q;

  // Section bests of the pass: the best cell of each half of the word's bins (stage 0), the
  // word's best cell (stage 1; lower b on equal MAG), then a strictly larger MAG replaces the
  // kept one (stage 2; earlier steps have the lower phase).
  logic [S-1:0][      1:0][ NC_W-1:0] hb_mag_q;
  logic [S-1:0][      1:0][LOG2B-1:0] hb_b_q;
  logic [S-1:0][ PH_W-1:0]            hb_ph_q;
  logic [S-1:0][ NC_W-1:0]            wb_mag_q;
  logic [S-1:0][LOG2B-1:0]            wb_b_q;
  logic [S-1:0][ PH_W-1:0]            wb_ph_q;
  logic [S-1:0]                       sb_v_q;
  logic [S-1:0][ NC_W-1:0]            sb_mag_q;
  logic [S-1:0][LOG2B-1:0]            sb_b_q;
  logic [S-1:0][ PH_W-1:0]            sb_ph_q;

  always_ff @(posedge clk_i) begin
    if (uw_v_q) begin
      for (int s = 0; s < S; s++) begin
        for (int h = 0; h < 2; h++) begin
          logic [ NC_W-1:0] m;
          logic [LOG2B-1:0] bb;
          m  = uw_mag_q[s][h*HB];
          bb = LOG2B'(h * HB);
          for (int b = 1; b < HB; b++) begin
            if (uw_mag_q[s][h*HB+b] > m) begin
              m  = uw_mag_q[s][h*HB+b];
              bb = LOG2B'(h * HB + b);
            end
          end
          hb_mag_q[s][h] <= m;
          hb_b_q[s][h]   <= bb;
        end
        hb_ph_q[s] <= uw_ph_q[s];
      end
    end
    if (s0_v_q) begin
      for (int s = 0; s < S; s++) begin
        if (hb_mag_q[s][1] > hb_mag_q[s][0]) begin
          wb_mag_q[s] <= hb_mag_q[s][1];
          wb_b_q[s]   <= hb_b_q[s][1];
        end else begin
          wb_mag_q[s] <= hb_mag_q[s][0];
          wb_b_q[s]   <= hb_b_q[s][0];
        end
        wb_ph_q[s] <= hb_ph_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_v_q <= '0;
    end else if (accept) begin
      sb_v_q <= '0;
    end else if (s1_v_q) begin
      for (int s = 0; s < S; s++) begin
        if (s_lv_q[s]) begin
          sb_v_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_v_q) begin
      for (int s = 0; s < S; s++) begin
        if (s_lv_q[s] && (!sb_v_q[s] || (wb_mag_q[s] > sb_mag_q[s]))) begin
          sb_mag_q[s] <= wb_mag_q[s];
          sb_b_q[s]   <= wb_b_q[s];
          sb_ph_q[s]  <= wb_ph_q[s];
        end
      end
    end
  end

  // Drain: scan done, queue, inserter, threshold push and the sum pipeline empty.
  assign drained = !q_out_valid && !cur_v_q && !thr_push_q && !uw_v_q && !uv_v_q && !s0_v_q &&
      !s1_v_q && !s2_v_q && !sum_cy_q && !pres_q;

  // ------------------------------------------------------------------------------------------
  // Fold: section i's best of the pass against BEST[i >> group] and the job's best entry.
  // ------------------------------------------------------------------------------------------
  logic [SEC_W-1:0] fd_q;
  logic [    S-1:0] gb_v_q;
  ent_t [    S-1:0] gb_q;
  logic             jb_v_q;
  ent_t             jb_q;
  ent_t             fd_ent;
  logic [  G_W-1:0] fd_g;
  logic             fd_v;

  assign fold_last = (st_q == ST_FOLD) && (32'(fd_q) == (S - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fd_q <= '0;
    end else if (st_q == ST_FOLD) begin
      fd_q <= fd_q + 1'b1;
    end else begin
      fd_q <= '0;
    end
  end

  always_comb begin
    fd_g        = grp_q[fd_q];
    fd_v        = (st_q == ST_FOLD) && sb_v_q[fd_q];
    fd_ent.mag  = sb_mag_q[fd_q];
    fd_ent.pass = cmd_q.pass;
    fd_ent.grp  = fd_g;
    fd_ent.ph   = sb_ph_q[fd_q];
    fd_ent.x    = dpx | X_W'(sb_b_q[fd_q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gb_v_q <= '0;
      jb_v_q <= 1'b0;
    end else if (job_clr) begin
      gb_v_q <= '0;
      jb_v_q <= 1'b0;
    end else if (fd_v) begin
      gb_v_q[SEC_W'(fd_g)] <= 1'b1;
      jb_v_q               <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fd_v) begin
      if (!gb_v_q[SEC_W'(fd_g)] || key_gt(fd_ent, gb_q[SEC_W'(fd_g)])) begin
        gb_q[SEC_W'(fd_g)] <= fd_ent;
      end
      if (!jb_v_q || key_gt(fd_ent, jb_q)) begin
        jb_q <= fd_ent;
      end
    end
  end

  for (genvar g = 0; g < S; g++) begin : g_gbest
    assign gbest_o[g] = to_peak(gb_q[g], gb_v_q[g]);
  end
  assign best_o = to_peak(jb_q, jb_v_q);

  // ------------------------------------------------------------------------------------------
  // Verification winner: in scan order (j, then b ascending) a strictly larger MAG replaces,
  // so equal MAG keeps the lower j, then the lower beta. The three candidates of a word are
  // compared with each other and with the kept best all at once: of m0, m1, m2 (beta -1, 0,
  // 1) m2 wins when larger than the winner of m0 and m1, m1 when larger than m0 and not
  // beaten by m2, m0 otherwise.
  // ------------------------------------------------------------------------------------------
  logic             vb_v_q;
  logic [ NC_W-1:0] vb_mag_q;
  logic [ PH_W-1:0] vb_ph_q;
  logic [      7:0] vb_bin_q;
  logic [      7:0] vb_pass_q;
  logic [ NC_W-1:0] vw_mag;
  logic [LOG2B-1:0] vw_b;
  logic             vw_up;
  logic             vb_upd;

  always_comb begin
    logic [NC_W-1:0] m0;
    logic [NC_W-1:0] m1;
    logic [NC_W-1:0] m2;
    logic            g10;
    logic            g20;
    logic            g21;
    logic            w0;
    logic            w1;
    logic            w2;
    m0     = uw_mag_q[0][VB_LO];
    m1     = uw_mag_q[0][VB_LO+1];
    m2     = uw_mag_q[0][VB_LO+2];
    g10    = (m1 > m0);
    g20    = (m2 > m0);
    g21    = (m2 > m1);
    w2     = g10 ? g21 : g20;
    w1     = g10 && !g21;
    w0     = !g10 && !g20;
    vw_mag = ({NC_W{w0}} & m0) | ({NC_W{w1}} & m1) | ({NC_W{w2}} & m2);
    vw_b   = LOG2B'(VB_LO) + LOG2B'({w2, w1});
    vw_up  = (w0 && (m0 > vb_mag_q)) || (w1 && (m1 > vb_mag_q)) || (w2 && (m2 > vb_mag_q));
  end

  assign vb_upd = uv_v_q && (!vb_v_q || vw_up);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_v_q <= 1'b0;
    end else if (accept && srch_i.verify) begin
      vb_v_q <= 1'b0;
    end else if (vb_upd) begin
      vb_v_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vb_upd) begin
      vb_mag_q  <= vw_mag;
      vb_ph_q   <= cmd_q.win + PH_W'(uw_j_q);
      vb_bin_q  <= 8'(vw_b) - 8'(B / 2);
      vb_pass_q <= cmd_q.pass;
    end
  end

  always_comb begin
    vbest_o         = '0;
    vbest_o.phase   = vb_ph_q;
    vbest_o.bin     = vb_bin_q;
    vbest_o.section = '0;
    vbest_o.pass    = vb_pass_q;
    vbest_o.mag     = vb_mag_q;
  end

  // ------------------------------------------------------------------------------------------
  // SAT flags of the job: the flags of each searched pass buffer, cleared by first.
  // ------------------------------------------------------------------------------------------
  logic sat_q;
  logic nc_sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q    <= 1'b0;
      nc_sat_q <= 1'b0;
    end else if (accept) begin
      sat_q    <= (srch_i.first ? 1'b0 : sat_q) | pb_sat_i[srch_i.pbuf];
      nc_sat_q <= (srch_i.first ? 1'b0 : nc_sat_q) | pb_nc_sat_i[srch_i.pbuf];
    end
  end

  assign sat_o    = sat_q;
  assign nc_sat_o = nc_sat_q;

  // MAP_DUMP selects acg_acq_dump's reading of the pass buffer; the job identifier labels
  // the dump's records only; the first flag acts when the command is accepted.
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.map_dump, cmd_q.job_id, cmd_q.first, uw_ph_q[S-1:1]};

  // Assertions
`ifndef SYNTHESIS
  a_cmd_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srch_valid_i |-> srch_ready_o)
  else $error("acg_acq_peak: search command while a search runs");

  a_cmd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {srch_valid_i, abort_i}
  ) && (!srch_valid_i || !$isunknown(
      srch_i
  )))
  else $error("acg_acq_peak: unknown search command");

  a_verify_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (accept && srch_i.verify) |-> (32'(srch_i.group) == SEC_W))
  else $error("acg_acq_peak: verification search not over one group of all sections");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srch_done_o |=> !srch_done_o)
  else $error("acg_acq_peak: search done longer than one cycle");

  a_thr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) thr_push_q |-> thr_in_ready)
  else $error("acg_acq_peak: threshold FIFO full at a step end");

  a_list_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((ev_q & (ev_q + TOP'(1))) == '0))
  else $error("acg_acq_peak: list entries not a prefix");

  for (genvar i = 1; i < TOP; i++) begin : g_sorted_chk
    a_list_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ev_q[i] |-> key_gt(e_q[i-1], e_q[i]))
    else $error("acg_acq_peak: list out of key order");
  end

  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_first))
  else $error("acg_acq_peak: two candidates inserted at once");

  a_sec_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sec_first))
  else $error("acg_acq_peak: two section entries queued at once");

  a_queue_empty_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (accept && !srch_i.first) |-> (!q_out_valid && !cur_v_q))
  else $error("acg_acq_peak: search accepted with candidates pending");
  a_q_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(q_count) <= QDEPTH)
  else $error("acg_acq_peak: candidate queue above its depth");

  a_thr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(thr_count) <= DL + 1)
  else $error("acg_acq_peak: threshold FIFO above DL + 1 entries");
`else
  logic unused_thr_ready;
  assign unused_thr_ready = ^{thr_in_ready, q_count, thr_count};
`endif

endmodule
