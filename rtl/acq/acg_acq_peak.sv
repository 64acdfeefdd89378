// acg_acq_peak: pass search of the acquisition engine.
// Function: on a search command reads the pass buffer, one memory word (the B cells of one
//   phase j) a cycle per section, all sections in parallel, alternating the parity banks.
//   Search passes: a cell of section s is valid when ph = win + r N + j (r = s mod 2^group) is
//   below phase_count. A top-eight list per section and bin takes that bin's valid cells (one
//   a cycle); then each section merges its B bin lists into its section list, and the section
//   lists go into the job's list through GL group lists (two levels, one entry a cycle per
//   list), with the full key (MAG, then lower pass, g = s >> group, ph, b). SUM and CNT add
//   the MAG values and the number of the valid cells. Verification (verify = 1): section 0,
//   j 0 .. 2, beta = b - B/2 in -1 .. 1; the largest MAG (ties: lower j, then lower beta) is
//   vbest_o; list and sums stay. first = 1 clears the list, sums and SAT flags (per search).
//   The map dump is acg_acq_dump's (acg_acq_post); this search ignores MAP_DUMP.
// Latency: srch_done_o N + 8 B + 8 S / GL + 8 GL + 9 cycles after the accepting cycle (GL = 4
//   above four sections, main 265; else N + 8 B + 8 S + 7); verification 8.
// Handshakes: srch_valid_i / srch_ready_o, ready only while idle; srch_done_o one cycle, with
//   the results final. abort_i returns to idle at once. rd_* to acg_acq_pi: read data one cycle
//   after rd_o, held until the bank's next read (two cycles at the least).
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
    output logic                       [                63:0]                    sum_o,
    output logic                       [                31:0]                    cnt_o,
    output acg_pkg::acg_acq_peak_t                                               vbest_o,
    output logic                                                                 sat_o,
    output logic                                                                 nc_sat_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned TOP = ACQ_TOP;
  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned SEC_W = $clog2(S);
  localparam int unsigned PH_W = ACQ_PH_W;
  localparam int unsigned PHX_W = ACQ_PH_W + 2;  // win + r N + j without wrap
  localparam int unsigned G_W = 4;  // code group (SECTION field)
  localparam int unsigned BK_W = NC_W + PH_W;  // bin key {MAG, ~ph}
  localparam int unsigned SK_W = NC_W + PH_W + LOG2B;  // section key {MAG, ~ph, ~b}
  localparam int unsigned JK_W = NC_W + 8 + G_W + PH_W + LOG2B;  // {MAG, ~p, ~g, ~ph, ~b}
  localparam int unsigned BSUM_W = NC_W + J_W;  // sum of a bin over N phases
  localparam int unsigned SSUM_W = NC_W + J_W + LOG2B;  // sum of a section
  localparam int unsigned SCNT_W = J_W + LOG2B + 1;  // valid cells of a section
  localparam int unsigned E_W = $clog2(TOP * B);  // bin merge index {b, entry}
  localparam int unsigned GL = (S > 4) ? 4 : S;  // group lists of the job merge
  localparam int unsigned SPG = S / GL;  // sections per group list
  localparam int unsigned GL_W = $clog2(GL);
  localparam int unsigned GSUM_W = SSUM_W + $clog2(SPG);  // sum of a group (SPG = 1: SSUM_W)
  localparam int unsigned GCNT_W = SCNT_W + $clog2(SPG);
  localparam int unsigned M_W = $clog2(TOP * GL);  // job merge index {group, entry}
  localparam int unsigned VJ_MAX = 2;  // verification: j 0 .. 2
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

  typedef enum logic [3:0] {
    ST_IDLE,    // ready for a command
    ST_PREP,    // section phase offsets
    ST_SCAN,    // one word a cycle per section
    ST_DRAIN,   // last cells through the list stage
    ST_BMERGE,  // bin lists into the section lists, one entry a cycle per section
    ST_BTAIL,   // last bin merge entry
    ST_GMERGE,  // section lists into the group lists, one entry a cycle per group list
    ST_GTAIL,   // last group merge entry
    ST_MERGE,   // group lists into the job list, one entry a cycle
    ST_MTAIL,   // last job merge entry
    ST_DONE     // results final
  } state_e;

  state_e        st_q;
  state_e        st_d;
  acg_acq_srch_t cmd_q;  // command, kept for the whole search
  logic          accept;
  logic          scan_last;  // last word or cell of the scan issued
  logic          bmerge_last;  // last bin merge entry issued
  logic          gmerge_last;  // last group merge entry issued
  logic          merge_last;  // last job merge entry issued
  logic          pipe_empty;

  assign accept = srch_valid_i && srch_ready_o && !abort_i;

  // ------------------------------------------------------------------------------------------
  // Sequencing
  // ------------------------------------------------------------------------------------------
  always_comb begin
    st_d = st_q;
    unique case (st_q)
      ST_IDLE:   if (accept) st_d = ST_PREP;
      ST_PREP:   st_d = ST_SCAN;
      ST_SCAN:   if (scan_last) st_d = ST_DRAIN;
      ST_DRAIN:  if (pipe_empty) st_d = cmd_q.verify ? ST_DONE : ST_BMERGE;
      ST_BMERGE: if (bmerge_last) st_d = ST_BTAIL;
      ST_BTAIL:  st_d = (SPG == 1) ? ST_MERGE : ST_GMERGE;
      ST_GMERGE: if (gmerge_last) st_d = ST_GTAIL;
      ST_GTAIL:  st_d = ST_MERGE;
      ST_MERGE:  if (merge_last) st_d = ST_MTAIL;
      ST_MTAIL:  st_d = ST_DONE;
      ST_DONE:   st_d = ST_IDLE;
      default:   st_d = ST_IDLE;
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

  // The first flag acts when the command is accepted; the kept copy is not used.
  logic unused_first;
  assign unused_first = cmd_q.first;

  assign srch_ready_o = (st_q == ST_IDLE);
  assign srch_done_o  = (st_q == ST_DONE);

  // ------------------------------------------------------------------------------------------
  // Per-section phase offsets of the search: base = win + r N, r = s mod 2^group; code group
  // g = s >> group.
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
  // Scan. Search passes and the verification: word j (all bins) of every section a cycle,
  // j = 0 .. N - 1 (0 .. 2 to verify); consecutive words sit in the two parity banks, so a
  // bank is read every other cycle.
  // ------------------------------------------------------------------------------------------
  logic [J_W-1:0] sc_j_q;
  logic [J_W-1:0] j_max;
  logic           scan_iss;
  logic           j_end;

  assign j_max     = cmd_q.verify ? J_W'(VJ_MAX) : J_W'(N - 1);
  assign scan_iss  = (st_q == ST_SCAN);
  assign j_end     = (sc_j_q == j_max);
  assign scan_last = scan_iss && j_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_j_q <= '0;
    end else if (st_q == ST_PREP) begin
      sc_j_q <= '0;
    end else if (scan_iss) begin
      sc_j_q <= j_end ? '0 : (sc_j_q + 1'b1);
    end
  end

  assign rd_o      = scan_iss;
  assign rd_j_o    = sc_j_q;
  assign rd_pbuf_o = cmd_q.pbuf;
  assign rd_act_o  = (st_q == ST_PREP) || (st_q == ST_SCAN) || (st_q == ST_DRAIN);

  // ------------------------------------------------------------------------------------------
  // Cell stage p1 (read data on rd_word_i): MAG values, phase and validity; list stage p2:
  // bin lists and sums, verification candidates.
  // ------------------------------------------------------------------------------------------
  logic           p1_v_q;
  logic [J_W-1:0] p1_j_q;
  logic           p2_v_q;
  logic [J_W-1:0] p2_j_q;
  logic           p2_vv_q;  // verification candidates in this word (section 0)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_v_q <= 1'b0;
      p2_v_q <= 1'b0;
    end else begin
      p1_v_q <= scan_iss && !abort_i;
      p2_v_q <= p1_v_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_iss) begin
      p1_j_q <= sc_j_q;
    end
    if (p1_v_q) begin
      p2_j_q  <= p1_j_q;
      p2_vv_q <= cmd_q.verify && (32'(p1_j_q) <= VJ_MAX);
    end
  end

  assign pipe_empty = !p1_v_q && !p2_v_q;

  // Bin merge: entry e = {b, i} of every section's bin lists into its section list.
  logic             bm_iss;
  logic [  E_W-1:0] e_q;
  logic [LOG2B-1:0] e_bin;
  logic [      2:0] e_ent;
  logic             bk_v_q;  // bin merge stage: an entry and a sum to add

  assign bm_iss      = (st_q == ST_BMERGE);
  assign e_bin       = LOG2B'(e_q >> 3);
  assign e_ent       = e_q[2:0];
  assign bmerge_last = bm_iss && (32'(e_q) == (TOP * B - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_q    <= '0;
      bk_v_q <= 1'b0;
    end else begin
      e_q    <= (bm_iss && !bmerge_last) ? (e_q + 1'b1) : '0;
      bk_v_q <= bm_iss && !abort_i;
    end
  end

  logic [S-1:0][     B-1:0][NC_W-1:0] c_mag_q;  // MAG values of the word at p2
  logic [S-1:0][  PH_W-1:0]           c_ph_q;  // its phase mod 2^16
  logic [S-1:0][     B-1:0]           c_lv_q;  // valid cells of a search pass
  logic [S-1:0][   TOP-1:0]           sl_valid;  // section lists
  logic [S-1:0][   TOP-1:0][SK_W-1:0] sl_key;
  logic [S-1:0][SSUM_W-1:0]           ssum_q;
  logic [S-1:0][SCNT_W-1:0]           scnt_q;

  for (genvar s = 0; s < S; s++) begin : g_sec
    logic [ PHX_W-1:0]                       ph;
    logic [     B-1:0][   TOP-1:0]           bl_valid;  // bin lists
    logic [     B-1:0][   TOP-1:0][BK_W-1:0] bl_key;
    logic [     B-1:0][BSUM_W-1:0]           bsum_q;
    logic                                    bk_kv_q;  // the bin merge entry is valid
    logic [  SK_W-1:0]                       bk_key_q;
    logic [BSUM_W-1:0]                       bk_sum_q;
    logic [   LOG2B:0]                       nv;  // valid cells of the word

    assign ph = base_q[s] + PHX_W'(p1_j_q);

    always_ff @(posedge clk_i) begin
      if (p1_v_q) begin
        for (int b = 0; b < B; b++) begin
          c_mag_q[s][b] <= rd_word_i[s][b][CELL_W-1-:NC_W];
        end
        c_ph_q[s] <= ph[PH_W-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c_lv_q[s] <= '0;
      end else begin
        for (int b = 0; b < B; b++) begin
          c_lv_q[s][b] <= p1_v_q && !abort_i && !cmd_q.verify && (ph < PHX_W'(cmd_q.phase_count));
        end
      end
    end

    for (genvar b = 0; b < B; b++) begin : g_bin
      acg_acq_top8 #(
          .KEY_W(BK_W)
      ) u_bin_list (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clr_i  (accept),
          .ins_i  (c_lv_q[s][b]),
          .key_i  ({c_mag_q[s][b], ~c_ph_q[s]}),
          .valid_o(bl_valid[b]),
          .key_o  (bl_key[b])
      );

      // Bin sum of the search (datapath: cleared by the command).
      always_ff @(posedge clk_i) begin
        if (accept) begin
          bsum_q[b] <= '0;
        end else if (c_lv_q[s][b]) begin
          bsum_q[b] <= bsum_q[b] + BSUM_W'(c_mag_q[s][b]);
        end
      end
    end

    always_comb begin
      nv = '0;
      for (int b = 0; b < B; b++) begin
        nv += (LOG2B + 1)'(c_lv_q[s][b]);
      end
    end

    // Bin merge stage: the entry with its bin in the key, the bin's sum with entry 0.
    always_ff @(posedge clk_i) begin
      if (bm_iss) begin
        logic [BK_W-1:0] bk;
        bk = bl_key[e_bin][e_ent];
        bk_kv_q  <= bl_valid[e_bin][e_ent];
        bk_key_q <= {bk, ~e_bin};
        bk_sum_q <= (e_ent == '0) ? bsum_q[e_bin] : '0;
      end
    end

    acg_acq_top8 #(
        .KEY_W(SK_W)
    ) u_sec_list (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clr_i  (accept),
        .ins_i  (bk_v_q && bk_kv_q),
        .key_i  (bk_key_q),
        .valid_o(sl_valid[s]),
        .key_o  (sl_key[s])
    );

    // Section sum and count of the search (datapath: cleared by the command).
    always_ff @(posedge clk_i) begin
      if (accept) begin
        ssum_q[s] <= '0;
        scnt_q[s] <= '0;
      end else begin
        if (bk_v_q) begin
          ssum_q[s] <= ssum_q[s] + SSUM_W'(bk_sum_q);
        end
        if (p2_v_q) begin
          scnt_q[s] <= scnt_q[s] + SCNT_W'(nv);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Verification winner: in scan order (j, then b ascending) a strictly larger MAG replaces,
  // so equal MAG keeps the lower j, then the lower beta. The three candidates of a word are
  // compared with each other and with the kept best all at once (one compare level instead
  // of a chain of three): of m0, m1, m2 (beta -1, 0, 1) m2 wins when larger than the winner
  // of m0 and m1, m1 when larger than m0 and not beaten by m2, m0 otherwise.
  // ------------------------------------------------------------------------------------------
  logic             vb_v_q;
  logic [ NC_W-1:0] vb_mag_q;
  logic [ PH_W-1:0] vb_ph_q;
  logic [      7:0] vb_bin_q;
  logic [      7:0] vb_pass_q;
  logic [ NC_W-1:0] vw_mag;  // best candidate of the word at p2
  logic [LOG2B-1:0] vw_b;
  logic             vw_up;  // it is larger than the kept best
  logic             vb_upd;

  always_comb begin
    logic [NC_W-1:0] m0;
    logic [NC_W-1:0] m1;
    logic [NC_W-1:0] m2;
    logic            g10;  // m1 > m0
    logic            g20;  // m2 > m0
    logic            g21;  // m2 > m1
    logic            w0;  // one-hot winner
    logic            w1;
    logic            w2;
    m0     = c_mag_q[0][VB_LO];
    m1     = c_mag_q[0][VB_LO+1];
    m2     = c_mag_q[0][VB_LO+2];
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

  assign vb_upd = p2_v_q && p2_vv_q && (!vb_v_q || vw_up);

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
      vb_ph_q   <= cmd_q.win + PH_W'(p2_j_q);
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
  // Job merge in two levels (main): GL group lists of SPG sections each take their sections'
  // entries (s, i), one a cycle per group list, all group lists at once (8 SPG cycles) and
  // form the group sums; then the job list takes the group lists' entries (g, i), one a cycle
  // (8 GL cycles), and the group sums and counts join SUM and CNT with entry 0 of each group.
  // The keys carry the whole tie order, so the lists do not depend on the order of insertion.
  // With SPG = 1 (four sections or fewer) the section lists are the group lists.
  // ------------------------------------------------------------------------------------------
  logic [GL-1:0][   TOP-1:0]           gl_valid;
  logic [GL-1:0][   TOP-1:0][JK_W-1:0] gl_key;
  logic [GL-1:0][GSUM_W-1:0]           gsum;
  logic [GL-1:0][GCNT_W-1:0]           gcnt;

  // Job key of entry i of section s's list: the pass and the code group join the key.
  function automatic logic [JK_W-1:0] job_key(logic [SK_W-1:0] sk, logic [7:0] pass,
                                              logic [G_W-1:0] g);
    return {sk[SK_W-1-:NC_W], ~pass, ~g, sk[PH_W+LOG2B-1:0]};
  endfunction

  if (SPG == 1) begin : g_gl_direct
    for (genvar l = 0; l < GL; l++) begin : g_gl
      assign gl_valid[l] = sl_valid[l];
      assign gsum[l]     = GSUM_W'(ssum_q[l]);
      assign gcnt[l]     = GCNT_W'(scnt_q[l]);
      for (genvar i = 0; i < TOP; i++) begin : g_ent
        assign gl_key[l][i] = job_key(sl_key[l][i], cmd_q.pass, grp_q[l]);
      end
    end
    assign gmerge_last = 1'b1;
  end else begin : g_gl_tree
    localparam int unsigned G1_W = $clog2(TOP * SPG);  // level-1 index {section in group, i}
    localparam int unsigned SPG_W = $clog2(SPG);

    logic            g1_iss;
    logic [G1_W-1:0] g1_q;
    logic            g1_v_q;  // level-1 stage: an entry and sums to add

    assign g1_iss      = (st_q == ST_GMERGE);
    assign gmerge_last = g1_iss && (32'(g1_q) == (TOP * SPG - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        g1_q   <= '0;
        g1_v_q <= 1'b0;
      end else begin
        g1_q   <= (g1_iss && !gmerge_last) ? (g1_q + 1'b1) : '0;
        g1_v_q <= g1_iss && !abort_i;
      end
    end

    for (genvar l = 0; l < GL; l++) begin : g_gl
      logic [ SEC_W-1:0] sec;
      logic [       2:0] ent;
      logic              g1_kv_q;
      logic [  JK_W-1:0] g1_key_q;
      logic [SSUM_W-1:0] g1_sum_q;
      logic [SCNT_W-1:0] g1_cnt_q;
      logic [GSUM_W-1:0] gsum_q;
      logic [GCNT_W-1:0] gcnt_q;

      assign sec = SEC_W'(l * SPG) + SEC_W'(SPG_W'(g1_q >> 3));
      assign ent = g1_q[2:0];

      always_ff @(posedge clk_i) begin
        if (g1_iss) begin
          g1_kv_q  <= sl_valid[sec][ent];
          g1_key_q <= job_key(sl_key[sec][ent], cmd_q.pass, grp_q[sec]);
          g1_sum_q <= (ent == '0) ? ssum_q[sec] : '0;
          g1_cnt_q <= (ent == '0) ? scnt_q[sec] : '0;
        end
      end

      acg_acq_top8 #(
          .KEY_W(JK_W)
      ) u_grp_list (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .clr_i  (accept),
          .ins_i  (g1_v_q && g1_kv_q),
          .key_i  (g1_key_q),
          .valid_o(gl_valid[l]),
          .key_o  (gl_key[l])
      );

      // Group sum and count of the search (datapath: cleared by the command).
      always_ff @(posedge clk_i) begin
        if (accept) begin
          gsum_q <= '0;
          gcnt_q <= '0;
        end else if (g1_v_q) begin
          gsum_q <= gsum_q + GSUM_W'(g1_sum_q);
          gcnt_q <= gcnt_q + GCNT_W'(g1_cnt_q);
        end
      end

      assign gsum[l] = gsum_q;
      assign gcnt[l] = gcnt_q;
    end
  end

  logic              m_iss;
  logic [   M_W-1:0] m_q;
  logic [  GL_W-1:0] m_grp;
  logic [       2:0] m_ent;
  logic              mk_v_q;  // job merge stage: an entry and sums to add
  logic              mk_kv_q;  // the entry is valid
  logic [  JK_W-1:0] mk_key_q;
  logic [GSUM_W-1:0] mk_sum_q;
  logic [GCNT_W-1:0] mk_cnt_q;

  assign m_iss      = (st_q == ST_MERGE);
  assign m_grp      = GL_W'(m_q >> 3);
  assign m_ent      = m_q[2:0];
  assign merge_last = m_iss && (32'(m_q) == (TOP * GL - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_q    <= '0;
      mk_v_q <= 1'b0;
    end else begin
      m_q    <= (m_iss && !merge_last) ? (m_q + 1'b1) : '0;
      mk_v_q <= m_iss && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_iss) begin
      mk_kv_q  <= gl_valid[m_grp][m_ent];
      mk_key_q <= gl_key[m_grp][m_ent];
      mk_sum_q <= (m_ent == '0) ? gsum[m_grp] : '0;
      mk_cnt_q <= (m_ent == '0) ? gcnt[m_grp] : '0;
    end
  end

  logic                     job_clr;
  logic [TOP-1:0]           jl_valid;
  logic [TOP-1:0][JK_W-1:0] jl_key;

  assign job_clr = accept && srch_i.first;

  acg_acq_top8 #(
      .KEY_W(JK_W)
  ) u_job_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clr_i  (job_clr),
      .ins_i  (mk_v_q && mk_kv_q),
      .key_i  (mk_key_q),
      .valid_o(jl_valid),
      .key_o  (jl_key)
  );

  always_comb begin
    for (int i = 0; i < TOP; i++) begin
      logic [ JK_W-1:0] k;
      logic [LOG2B-1:0] bk;
      k         = jl_key[i];
      bk        = ~k[LOG2B-1:0];
      list_o[i] = '0;
      if (jl_valid[i]) begin
        list_o[i].mag     = k[JK_W-1-:NC_W];
        list_o[i].pass    = ~k[G_W+PH_W+LOG2B+:8];
        list_o[i].section = ~k[PH_W+LOG2B+:G_W];
        list_o[i].phase   = ~k[LOG2B+:PH_W];
        list_o[i].bin     = 8'(bk) - 8'(B / 2);
      end
    end
  end

  // Job SUM (64 bits) as two 32-bit halves: the low half's carry joins the high half one
  // cycle later. The merge's last entries add nothing, so the final carry is in by the end.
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
    end else if (mk_v_q) begin
      logic [32:0] lo;
      lo = {1'b0, sum_lo_q} + 33'(mk_sum_q[31:0]);
      sum_lo_q <= lo[31:0];
      sum_cy_q <= lo[32];
      sum_hi_q <= sum_hi_q + 32'(mk_sum_q[GSUM_W-1:32]) + 32'(sum_cy_q);
      cnt_q    <= cnt_q + 32'(mk_cnt_q);
    end
  end

  assign sum_o = {sum_hi_q, sum_lo_q};
  assign cnt_o = cnt_q;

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

  // MAP_DUMP selects acg_acq_dump's reading of the pass buffer, not a mode of this search;
  // the job identifier labels the dump's records only.
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.map_dump, cmd_q.job_id};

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

  a_sum_carry_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srch_done_o |-> !sum_cy_q)
  else $error("acg_acq_peak: noise sum carry pending at the end of the search");
`endif

endmodule
