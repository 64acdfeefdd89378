// acg_sched_issue: per-lane next-grant registers of the channel scheduler.
// Function: each lane has one next-grant register. When a lane's register is empty it takes
//   the tree's result c if, in that cycle, ST[c] == READY and c is still a candidate (the
//   tree output may be up to its latency old), and hold_i[c] is low (park). A lane whose
//   lane_en_i bit is low (its CG_EN bit) takes no decision; a grant already in its register
//   is still offered (the lane's gate stays open while it is). When every register is
//   empty the lanes take turns (round robin); one decision a cycle. The decision reads c's
//   START and slot limit from the grant store; the slot length is
//   min(max(SLOT_MAX, 1), limit) for a NORMAL slot; an overrun candidate gets an OVERRUN
//   slot (no words). cont of a NORMAL grant is the channel's continuation flag (its START is
//   its last slot end's next_sidx); an OVERRUN grant has cont = 0. The decision (dec_*)
//   tells the scheduler to move c to ACTIVE. No decision is taken in a cycle whose
//   grant-store read is reserved for the register block (dec_block_i); the tree result of
//   that cycle is skipped like a stale one.
// Latency: decision in the cycle of the tree result, grant-store read in that cycle; the
//   grant is offered in the next cycle (START and words straight from the grant store in
//   that cycle, registered from then on).
// Handshakes: grant_valid_o / grant_ready_i per lane; the payload is held until taken.
module acg_sched_issue #(
    parameter  acg_pkg::acg_cfg_t CFG     = acg_pkg::ACG_CFG_MAIN,
    parameter  type               grant_t = acg_pkg::acg_slot_grant_t,
    localparam int unsigned       NCH     = CFG.num_chan,
    localparam int unsigned       NL      = CFG.num_lanes,
    localparam int unsigned       IDXW    = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       LW      = (NL > 1) ? $clog2(NL) : 1,
    localparam int unsigned       SW      = acg_pkg::SIDX_W,
    localparam int unsigned       PW      = acg_pkg::PORT_ID_W,
    localparam int unsigned       GW      = acg_pkg::GEN_W,
    localparam int unsigned       LIMW    = acg_pkg::SBUF_LEN_W
) (
    // Clock and reset
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Tree result
    input  logic                      tree_valid_i,
    input  logic                      tree_ovr_i,
    input  logic   [IDXW-1:0]         tree_idx_i,
    // Per-channel registers (live)
    input  logic   [ NCH-1:0]         ready_i,
    input  logic   [ NCH-1:0]         elig_i,
    input  logic   [ NCH-1:0]         ovr_i,
    input  logic   [ NCH-1:0][GW-1:0] gen_i,
    input  logic   [ NCH-1:0][PW-1:0] band_i,
    input  logic   [ NCH-1:0]         cont_i,
    // Grant store read: START and slot limit of the decided channel, a cycle later
    output logic                      gs_rd_o,
    output logic   [IDXW-1:0]         gs_chan_o,
    input  logic   [  SW-1:0]         gs_start_i,
    input  logic   [LIMW-1:0]         gs_lim_i,
    // Settings
    input  logic   [    15:0]         slot_max_i,
    input  logic   [ NCH-1:0]         hold_i,
    input  logic   [  NL-1:0]         lane_en_i,
    // Grant store reserved for a register read: no decision in this cycle
    input  logic                      dec_block_i,
    // Decision: channel dec_chan_o goes to ACTIVE
    output logic                      dec_valid_o,
    output logic   [IDXW-1:0]         dec_chan_o,
    output logic                      dec_ovr_o,
    output logic   [  LW-1:0]         dec_lane_o,
    // Grants to the lanes
    output logic   [  NL-1:0]         grant_valid_o,
    input  logic   [  NL-1:0]         grant_ready_i,
    output grant_t [  NL-1:0]         grant_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched_issue: invalid configuration");
  end

  logic   [  NL-1:0] empty;
  logic   [  NL-1:0] take;
  logic              cand_ok;
  logic   [LIMW-1:0] smax;
  logic   [LIMW-1:0] words;
  grant_t            grant_d;
  logic   [  NL-1:0] fill_q;  // decided, grant-store read in flight
  logic              fill_ovr_q;
  logic   [  NL-1:0] grant_valid_q;
  grant_t [  NL-1:0] grant_q;
  grant_t [  NL-1:0] grant_fill;

  // ------------------------------------------------------------------------------------------
  // Decision
  // ------------------------------------------------------------------------------------------
  // A lane that is switched off (lane_en_i low) never receives a new decision.
  assign empty = ~(grant_valid_q | fill_q) & lane_en_i;
  assign cand_ok = tree_valid_i && !dec_block_i && !hold_i[tree_idx_i] && ready_i[tree_idx_i] &&
      (tree_ovr_i ? ovr_i[tree_idx_i] : elig_i[tree_idx_i]);

  if (NL > 1) begin : g_lane_sel
    logic [NL-1:0] rr_gnt;
    logic [LW-1:0] rr_idx;
    acg_arb_rr #(
        .N(NL)
    ) u_rr (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (empty & {NL{cand_ok}}),
        .ack_i    (cand_ok),
        .gnt_o    (rr_gnt),
        .gnt_idx_o(rr_idx)
    );
    assign take       = rr_gnt;
    assign dec_lane_o = rr_idx;
  end else begin : g_one_lane
    assign take       = empty & {NL{cand_ok}};
    assign dec_lane_o = '0;
  end

  assign dec_valid_o = |take;
  assign dec_chan_o  = tree_idx_i;
  assign dec_ovr_o   = tree_ovr_i;

  // Grant-store read of the decided channel; its START and limit arrive in the next cycle.
  assign gs_rd_o     = dec_valid_o;
  assign gs_chan_o   = tree_idx_i;

  // Slot length: SLOT_MAX (0 acts as 1), no more than the refreshed limit.
  assign smax        = (slot_max_i == '0) ? LIMW'(1) : LIMW'(slot_max_i);
  assign words       = (gs_lim_i < smax) ? gs_lim_i : smax;

  always_comb begin
    grant_d      = '0;
    grant_d.chan = CHAN_ID_W'(tree_idx_i);
    grant_d.gen  = gen_i[tree_idx_i];
    grant_d.band = band_i[tree_idx_i];
    grant_d.cont = cont_i[tree_idx_i] && !tree_ovr_i;
    grant_d.kind = tree_ovr_i ? SLOT_OVERRUN : SLOT_NORMAL;
  end

  // ------------------------------------------------------------------------------------------
  // Grant registers: channel, generation, band, continuation and kind at the decision, START
  // and words from the grant store one cycle later (then the grant is offered).
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (dec_valid_o) begin
      fill_ovr_q <= tree_ovr_i;
    end
  end

  for (genvar l = 0; l < NL; l++) begin : g_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[l]        <= 1'b0;
        grant_valid_q[l] <= 1'b0;
      end else begin
        fill_q[l] <= take[l];
        if (fill_q[l] || grant_valid_q[l]) begin
          grant_valid_q[l] <= !grant_ready_i[l];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[l]) begin
        grant_q[l] <= grant_d;
      end else if (fill_q[l]) begin
        grant_q[l] <= grant_fill[l];
      end
    end

    // In the fill cycle the grant-store fields come straight from the store.
    always_comb begin
      grant_fill[l]       = grant_q[l];
      grant_fill[l].start = gs_start_i;
      grant_fill[l].words = fill_ovr_q ? '0 : words;
    end

    assign grant_o[l] = fill_q[l] ? grant_fill[l] : grant_q[l];
  end

  assign grant_valid_o = grant_valid_q | fill_q;

  // Assertions
`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take))
  else $error("acg_sched_issue: more than one lane takes the decision");

  a_take_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take & ~lane_en_i) == '0)
  else $error("acg_sched_issue: decision for a lane that is switched off");

  a_take_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take & (grant_valid_q | fill_q)) == '0)
  else $error("acg_sched_issue: decision into a full grant register");

  a_dec_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o |-> ready_i[dec_chan_o])
  else $error("acg_sched_issue: grant of a channel not in READY");

  a_normal_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((fill_q != '0) && !fill_ovr_q) |-> ((words != '0) && (words <= smax)))
  else $error("acg_sched_issue: NORMAL grant of no words or above SLOT_MAX");

  a_fill_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fill_q))
  else $error("acg_sched_issue: two grant fills in one cycle");

  a_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o |-> !hold_i[dec_chan_o])
  else $error("acg_sched_issue: decision while parked");

  for (genvar l = 0; l < NL; l++) begin : g_hold_chk
    a_grant_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_valid_o[l] && !grant_ready_i[l]) |=>
        (grant_valid_o[l] && $stable(
        grant_o[l]
    )))
    else $error("acg_sched_issue: grant dropped or changed before it was taken");
  end

  // An OVERRUN slot has no stream, so it continues no read.
  for (genvar l = 0; l < NL; l++) begin : g_cont_chk
    a_cont_normal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_valid_o[l] && grant_o[l].cont) |-> (grant_o[l].kind == SLOT_NORMAL))
    else $error("acg_sched_issue: continuation flag on an OVERRUN grant");
  end

  if (NL > 1) begin : g_two_lane_chk
    a_distinct_chan :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (grant_valid_o[0] && grant_valid_o[1]) |-> (grant_o[0].chan != grant_o[1].chan))
    else $error("acg_sched_issue: one channel granted to two lanes");
  end
`endif

endmodule
