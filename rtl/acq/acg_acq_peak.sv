// acg_acq_peak: peak search of the acquisition engine (formats chapter, Acquisition engine:
//   peak list, cell key, group bests, exclusion zone, steps, distinct peak list L, DL = 3).
// Function: a search pass reads the word of phase j (B cells of every section) per step,
//   j = 0 .. N - 1, and scans it half a word a cycle (acg_acq_peak_scan): valid cells at or
//   above the step threshold T_t go, one section entry a cycle, into a candidate queue; the
//   inserter (acg_acq_peak_ins) takes one entry at a time into the distinct list L and gives
//   each step end's threshold, which the scan uses DL + 1 steps later. SUM and CNT
//   (acg_acq_peak_sum) and the section bests (acg_acq_peak_best) run beside it; after the pass
//   the section bests are folded into the group bests (S cycles) and the job's best entry.
//   Verification (verify = 1): section 0, j 0 .. 2, beta -1 .. 1, the largest MAG (ties:
//   lower j, lower beta) is vbest_o (acg_acq_peak_vfy). first = 1 clears L, the group bests,
//   the sums, the SAT flags and the threshold FIFO.
// Latency: srch_done_o at least 2 N + S + 7 cycles after the accepting cycle (two cycles a
//   step while each half of a step has at most one section with candidates; each further
//   section entry and each further insertion of an entry one cycle); verification 8.
// Handshakes: srch_valid_i / srch_ready_o, ready only while idle; srch_done_o one cycle, with
//   the results final. abort_i returns to idle at once. rd_* to acg_acq_pi: rd_o, rd_j_o are
//   registers, the next word read while one is scanned (other bank); read data in its bank
//   one cycle after rd_o until the bank's next read; rd_sel_o the parity of the word shown.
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
    output logic                                                                 rd_sel_o,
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

  localparam int unsigned HS = S / 2;  // sections scanned in a cycle
  localparam int unsigned SEC_W = $clog2(S);
  localparam int unsigned PH_W = ACQ_PH_W;
  localparam int unsigned PHX_W = ACQ_PH_W + 2;  // win + r N + j without wrap
  localparam int unsigned G_W = 4;  // code group (SECTION field)
  localparam int unsigned VB_LO = B / 2 - 1;  // verification: bins of beta -1 .. 1 from here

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
  // Scan, candidate queue and threshold FIFO
  // ------------------------------------------------------------------------------------------
  logic                                q_flush;
  logic                                scan_busy;
  logic                                q_valid;
  logic                                q_pop;
  logic [   B-1:0][NC_W-1:0]           q_mag;
  logic [   B-1:0]                     q_mask;
  logic [PH_W-1:0]                     q_ph;
  logic [ G_W-1:0]                     q_grp;
  logic                                q_last;
  logic                                thr_push;
  logic [NC_W-1:0]                     thr_push_val;
  logic                                hw_load;
  logic                                hw_used;
  logic                                vw_used;
  logic                                hw_half;
  logic [ J_W-1:0]                     hw_j;
  logic [  HS-1:0][   B-1:0][NC_W-1:0] hw_mag;
  logic [  HS-1:0][PH_W-1:0]           hw_ph;
  logic [  HS-1:0]                     hw_lv;

  assign q_flush = abort_i || job_clr;

  acg_acq_peak_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .prep_i        (st_q == ST_PREP),
      .scanning_i    (st_q == ST_SCAN),
      .abort_i       (abort_i),
      .job_clr_i     (job_clr),
      .verify_i      (cmd_q.verify),
      .floor_i       (cmd_q.floor),
      .phase_count_i (cmd_q.phase_count),
      .base_i        (base_q),
      .grp_i         (grp_q),
      .scan_end_o    (scan_end),
      .busy_o        (scan_busy),
      .stall_o       (stall_o),
      .rd_o          (rd_o),
      .rd_j_o        (rd_j_o),
      .rd_sel_o      (rd_sel_o),
      .rd_word_i     (rd_word_i),
      .q_valid_o     (q_valid),
      .q_pop_i       (q_pop),
      .q_mag_o       (q_mag),
      .q_mask_o      (q_mask),
      .q_ph_o        (q_ph),
      .q_grp_o       (q_grp),
      .q_last_o      (q_last),
      .thr_push_i    (thr_push),
      .thr_push_val_i(thr_push_val),
      .hw_load_o     (hw_load),
      .hw_used_o     (hw_used),
      .vw_used_o     (vw_used),
      .hw_half_o     (hw_half),
      .hw_j_o        (hw_j),
      .hw_mag_o      (hw_mag),
      .hw_ph_o       (hw_ph),
      .hw_lv_o       (hw_lv)
  );

  assign rd_pbuf_o = cmd_q.pbuf;
  assign rd_act_o  = (st_q == ST_PREP) || (st_q == ST_SCAN) || (st_q == ST_DRAIN);

  // ------------------------------------------------------------------------------------------
  // Inserter of the distinct peak list
  // ------------------------------------------------------------------------------------------
  logic ins_busy;

  acg_acq_peak_ins #(
      .CFG(CFG)
  ) u_ins (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clr_i         (job_clr),
      .flush_i       (q_flush),
      .pass_i        (cmd_q.pass),
      .dpass_i       (cmd_q.dpass),
      .zc_i          (cmd_q.zc),
      .zb_i          (cmd_q.zb),
      .floor_i       (cmd_q.floor),
      .q_valid_i     (q_valid),
      .q_pop_o       (q_pop),
      .q_mag_i       (q_mag),
      .q_mask_i      (q_mask),
      .q_ph_i        (q_ph),
      .q_grp_i       (q_grp),
      .q_last_i      (q_last),
      .thr_push_o    (thr_push),
      .thr_push_val_o(thr_push_val),
      .list_o        (list_o),
      .peaks_o       (peaks_o),
      .busy_o        (ins_busy)
  );

  // ------------------------------------------------------------------------------------------
  // Noise sums, section and group bests, verification winner
  // ------------------------------------------------------------------------------------------
  logic             sum_busy;
  logic             best_busy;
  logic             vfy_busy;
  logic [SEC_W-1:0] fd_q;  // section folded in this cycle

  acg_acq_peak_sum #(
      .CFG(CFG)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clr_i  (job_clr),
      .abort_i(abort_i),
      .load_i (hw_load),
      .used_i (hw_used),
      .mag_i  (hw_mag),
      .lv_i   (hw_lv),
      .sum_o  (sum_o),
      .cnt_o  (cnt_o),
      .busy_o (sum_busy)
  );

  acg_acq_peak_best #(
      .CFG(CFG)
  ) u_best (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .pass_clr_i(accept),
      .job_clr_i (job_clr),
      .abort_i   (abort_i),
      .pass_i    (cmd_q.pass),
      .dpass_i   (cmd_q.dpass),
      .grp_i     (grp_q),
      .load_i    (hw_load),
      .used_i    (hw_used),
      .half_i    (hw_half),
      .mag_i     (hw_mag),
      .ph_i      (hw_ph),
      .lv_i      (hw_lv),
      .fold_i    (st_q == ST_FOLD),
      .fold_sec_i(fd_q),
      .gbest_o   (gbest_o),
      .best_o    (best_o),
      .busy_o    (best_busy)
  );

  acg_acq_peak_vfy #(
      .CFG(CFG)
  ) u_vfy (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .clr_i   (accept && srch_i.verify),
      .abort_i (abort_i),
      .verify_i(cmd_q.verify),
      .pass_i  (cmd_q.pass),
      .win_i   (cmd_q.win),
      .load_i  (hw_load),
      .used_i  (vw_used),
      .j_i     (hw_j),
      .mag_i   (hw_mag[0][VB_LO+2:VB_LO]),
      .vbest_o (vbest_o),
      .busy_o  (vfy_busy)
  );

  // Drain: scan done, queue, inserter, threshold push, the sum and best pipelines empty.
  assign drained   = !scan_busy && !ins_busy && !sum_busy && !best_busy && !vfy_busy;

  // Fold: one section a cycle.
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
  assign unused_cmd = ^{cmd_q.map_dump, cmd_q.job_id, cmd_q.first};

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

  a_queue_empty_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (accept && !srch_i.first) |-> (!q_valid && !ins_busy))
  else $error("acg_acq_peak: search accepted with candidates pending");
`endif

endmodule
