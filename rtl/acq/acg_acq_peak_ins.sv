// acg_acq_peak_ins: inserter of the distinct peak list L (formats chapter, Acquisition engine:
//   cell key, exclusion zone, distinct peak list L).
// Function: holds one section entry of the candidate queue. Each cycle every remaining
//   candidate b is decided against L as it stands (zone: same group, |ph_c - ph_e| <= ZC,
//   |x_c - x_e| <= ZB; key order K(c) > K(e)); the candidates up to the first one L takes are
//   consumed, and that one is inserted (the entries of its zone, or L[7] when L is full and no
//   entry shares its zone, are removed). After a step's last entry it gives the step end's
//   threshold max(FLOOR, MAG of L[7]) (0 for L[7] while L has fewer than eight entries).
// Latency: an entry takes one cycle per insertion, at least one (a marker one); the entry is
//   released in the cycle no candidate remains and the next one is taken in the same cycle.
//   thr_push_o the cycle after a step's last entry is released.
// Handshakes: q_valid_i / q_pop_o (first-word fall-through queue); thr_push_o one cycle;
//   clr_i (first search of a job) empties L; flush_i drops the held entry.
module acg_acq_peak_ins #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       B    = CFG.acq_bins,
    localparam int unsigned       NC_W = acg_acq_pkg::NC_W,
    localparam int unsigned       PH_W = acg_pkg::ACQ_PH_W,
    localparam int unsigned       G_W  = acg_acq_pkg::ENT_G_W,
    localparam int unsigned       TOP  = acg_pkg::ACQ_TOP
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Job and pass (acg_acq_peak's command register)
    input  logic                                        clr_i,
    input  logic                                        flush_i,
    input  logic                   [     7:0]           pass_i,
    input  logic                   [     7:0]           dpass_i,
    input  logic                   [     2:0]           zc_i,
    input  logic                   [     1:0]           zb_i,
    input  logic                   [NC_W-1:0]           floor_i,
    // Candidate queue
    input  logic                                        q_valid_i,
    output logic                                        q_pop_o,
    input  logic                   [   B-1:0][NC_W-1:0] q_mag_i,
    input  logic                   [   B-1:0]           q_mask_i,
    input  logic                   [PH_W-1:0]           q_ph_i,
    input  logic                   [ G_W-1:0]           q_grp_i,
    input  logic                                        q_last_i,
    // Threshold of a step end
    output logic                                        thr_push_o,
    output logic                   [NC_W-1:0]           thr_push_val_o,
    // List and state
    output acg_pkg::acg_acq_peak_t [ TOP-1:0]           list_o,
    output logic                   [     3:0]           peaks_o,
    output logic                                        busy_o
);

  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned X_W = 8 + LOG2B;  // absolute bin x = {d, b}
  localparam int unsigned DX_W = X_W + 3;  // signed bin differences with a margin of ZB
  localparam int unsigned PD_W = PH_W + 1;  // signed phase differences
  localparam int unsigned TOP_W = $clog2(TOP + 1);

  if (!acg_pkg::cfg_ok(CFG) || !acg_pkg::is_pow2(B) || (B < 4)) begin : g_cfg_check
    $error("acg_acq_peak_ins: acq_bins must be a power of two, at least 4");
  end

  // An entry of L: acg_acq_ent_t, key order and result form in acg_acq_pkg (shared with the
  // section and group bests); within one pass d is fixed, so x orders as b.
  typedef acg_acq_pkg::acg_acq_ent_t ent_t;

  // ------------------------------------------------------------------------------------------
  // Decisions. Per entry i of L: the zone's group and phase part (zg), the order of the
  // candidate's (pass, group, phase) against the entry's (tlt, teq), and the entry's bin
  // range in the zone relative to the pass's first bin d B: lanes dx - ZB .. dx + ZB. The range
  // ends are classified once per entry (below lane 0, above lane B - 1, or a lane number), so
  // that each lane needs a compare of LOG2B bits only.
  // ------------------------------------------------------------------------------------------
  logic [   B-1:0][ NC_W-1:0] cur_mag_q;
  logic [   B-1:0]            cur_mask_q;
  logic [PH_W-1:0]            cur_ph_q;
  logic [ G_W-1:0]            cur_grp_q;
  logic                       cur_last_q;
  logic                       cur_v_q;
  logic [ TOP-1:0]            ev_q;  // valid entries of L (a prefix)
  ent_t [ TOP-1:0]            e_q;
  logic [ X_W-1:0]            dpx;  // d B of the pass
  logic [ TOP-1:0]            zg;  // entry i shares the cell's group and is within ZC in phase
  logic [ TOP-1:0]            tlt;  // the cell's (pass, group, phase) is lower than entry i's
  logic [ TOP-1:0]            teq;
  logic [ TOP-1:0]            lo_neg;  // dx - ZB below lane 0
  logic [ TOP-1:0]            lo_big;  // dx - ZB above lane B - 1
  logic [ TOP-1:0]            hi_neg;  // dx + ZB below lane 0
  logic [ TOP-1:0]            hi_big;  // dx + ZB above lane B - 1
  logic [ TOP-1:0][LOG2B-1:0] lo_b;
  logic [ TOP-1:0][LOG2B-1:0] hi_b;

  assign dpx = {dpass_i, LOG2B'(0)};

  for (genvar i = 0; i < TOP; i++) begin : g_ent
    logic signed [PD_W-1:0] pd;
    logic signed [DX_W-1:0] dx;
    logic signed [DX_W-1:0] lo;
    logic signed [DX_W-1:0] hi;
    assign pd = $signed({1'b0, cur_ph_q}) - $signed({1'b0, e_q[i].ph});
    assign zg[i] = ev_q[i] && (e_q[i].grp == cur_grp_q) && (pd <= $signed(
        PD_W'(zc_i)
    )) && (pd >= -$signed(
        PD_W'(zc_i)
    ));
    assign tlt[i] = {pass_i, cur_grp_q, cur_ph_q} < {e_q[i].pass, e_q[i].grp, e_q[i].ph};
    assign teq[i] = {pass_i, cur_grp_q, cur_ph_q} == {e_q[i].pass, e_q[i].grp, e_q[i].ph};
    assign dx = $signed(DX_W'(e_q[i].x)) - $signed(DX_W'(dpx));
    assign lo = dx - $signed(DX_W'(zb_i));
    assign hi = dx + $signed(DX_W'(zb_i));
    assign lo_neg[i] = lo[DX_W-1];
    assign hi_neg[i] = hi[DX_W-1];
    assign lo_big[i] = !lo[DX_W-1] && (lo[DX_W-2:LOG2B] != '0);
    assign hi_big[i] = !hi[DX_W-1] && (hi[DX_W-2:LOG2B] != '0);
    assign lo_b[i] = lo[LOG2B-1:0];
    assign hi_b[i] = hi[LOG2B-1:0];
  end

  // Candidate lanes. K(c) > K(e) as one compare: the MAG with a tie bit appended (1 when the
  // candidate wins on equal MAG: lower (pass, group, phase), or equal and a lower bin).
  logic [B-1:0]          take;  // candidate b would be inserted
  logic [B-1:0]          take_first;
  logic                  ins;  // a candidate is inserted in this cycle
  logic [B-1:0]          consumed;
  logic [B-1:0]          cur_rem;
  logic                  cur_done;
  logic [B-1:0][TOP-1:0] zone;  // candidate b, entry i in one zone
  logic [B-1:0][TOP-1:0] gt;  // K(candidate b) > K(entry i)

  for (genvar b = 0; b < B; b++) begin : g_lane
    logic zany;
    logic beat;
    for (genvar i = 0; i < TOP; i++) begin : g_ent
      logic blt;
      logic tie;
      logic lo_le;
      logic hi_ge;
      if (b == B - 1) begin : g_blt_last
        assign blt = 1'b0;
      end else begin : g_blt
        assign blt = e_q[i].x[LOG2B-1:0] > LOG2B'(b);
      end
      assign tie      = tlt[i] || (teq[i] && blt);
      assign gt[b][i] = {cur_mag_q[b], tie} > {e_q[i].mag, 1'b0};
      // lo <= b and hi >= b, with the compare left out where the lane makes it constant.
      if (b == 0) begin : g_zone_first
        assign lo_le = lo_neg[i] || (!lo_big[i] && (lo_b[i] == '0));
        assign hi_ge = hi_big[i] || !hi_neg[i];
      end else if (b == B - 1) begin : g_zone_last
        assign lo_le = lo_neg[i] || !lo_big[i];
        assign hi_ge = hi_big[i] || (!hi_neg[i] && (hi_b[i] == '1));
      end else begin : g_zone_mid
        assign lo_le = lo_neg[i] || (!lo_big[i] && (lo_b[i] <= LOG2B'(b)));
        assign hi_ge = hi_big[i] || (!hi_neg[i] && (hi_b[i] >= LOG2B'(b)));
      end
      assign zone[b][i] = zg[i] && lo_le && hi_ge;
    end
    assign zany    = |zone[b];
    assign beat    = &(~zone[b] | gt[b]);
    assign take[b] = cur_v_q && cur_mask_q[b] && (zany ? beat : (!ev_q[TOP-1] || gt[b][TOP-1]));
  end

  assign take_first = take & ~(take - B'(1));
  assign ins        = |take;
  // Consumed: every remaining candidate up to and including the first one taken.
  assign consumed   = ins ? (cur_mask_q & ((take_first - B'(1)) | take_first)) : cur_mask_q;
  assign cur_rem    = cur_mask_q & ~consumed;
  assign cur_done   = cur_v_q && (cur_rem == '0);
  assign q_pop_o    = q_valid_i && (!cur_v_q || cur_done) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_v_q <= 1'b0;
    end else if (flush_i) begin
      cur_v_q <= 1'b0;
    end else if (q_pop_o) begin
      cur_v_q <= 1'b1;
    end else if (cur_done) begin
      cur_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (q_pop_o) begin
      cur_mag_q  <= q_mag_i;
      cur_mask_q <= q_mask_i;
      cur_ph_q   <= q_ph_i;
      cur_grp_q  <= q_grp_i;
      cur_last_q <= q_last_i;
    end else if (cur_v_q) begin
      cur_mask_q <= cur_rem;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Insertion of the taken candidate c: the entries of its zone (or L[7] when L is full and
  // no entry shares its zone) are removed; the kept entries keep their order and c goes
  // after the kept entries that beat it.
  // ------------------------------------------------------------------------------------------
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
    c_ent.pass = pass_i;
    c_ent.grp  = cur_grp_q;
    c_ent.ph   = cur_ph_q;
    c_zone     = '0;
    c_gt       = '0;
    for (int b = 0; b < B; b++) begin
      if (take_first[b]) begin
        c_ent.mag = cur_mag_q[b];
        c_ent.x   = acg_acq_pkg::ENT_X_W'(dpx | X_W'(b));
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
    end else if (clr_i) begin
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
  logic thr_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_push_q <= 1'b0;
    end else if (flush_i) begin
      thr_push_q <= 1'b0;
    end else begin
      thr_push_q <= cur_done && cur_last_q;
    end
  end

  always_comb begin
    logic [NC_W-1:0] m7;
    m7             = ev_q[TOP-1] ? e_q[TOP-1].mag : '0;
    thr_push_val_o = (m7 > floor_i) ? m7 : floor_i;
  end

  assign thr_push_o = thr_push_q;
  assign busy_o     = cur_v_q || thr_push_q;

  always_comb begin
    logic [TOP_W-1:0] n;
    n = '0;
    for (int i = 0; i < TOP; i++) begin
      list_o[i] = acg_acq_pkg::ent_to_peak(e_q[i], ev_q[i], B);
      n += TOP_W'(ev_q[i]);
    end
    peaks_o = 4'(n);
  end

  // Assertions
`ifndef SYNTHESIS
  a_list_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((ev_q & (ev_q + TOP'(1))) == '0))
  else $error("acg_acq_peak_ins: list entries not a prefix");

  for (genvar i = 1; i < TOP; i++) begin : g_sorted_chk
    a_list_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ev_q[i] |-> acg_acq_pkg::ent_key_gt(
        e_q[i-1], e_q[i]
    ))
    else $error("acg_acq_peak_ins: list out of key order");
  end

  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take_first))
  else $error("acg_acq_peak_ins: two candidates inserted at once");

  a_pop_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) q_pop_o |-> (!cur_v_q || cur_done))
  else $error("acg_acq_peak_ins: entry taken while one is held");
`endif

endmodule
