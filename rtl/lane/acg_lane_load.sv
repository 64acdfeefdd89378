// acg_lane_load: next-slot register and context load of one correlator lane.
// Function: takes a slot grant into the next-slot register, requests the channel's context
//   from the channel unit and assembles the 7 state and 5 configuration beats into the
//   next-context registers; offers the next context to the code generator (with the beat of
//   the cycle merged in, so that the generator takes it in the cycle of the last beat) and
//   checks the loaded finger weights (CFG_ERR). take_i (the swap) empties the register.
// Latency: context request in the cycle after the grant; cg_valid_o in the cycle of the last
//   beat; nxt_loaded_o from the second cycle after it.
// Handshakes: valid/ready on grant and ctx_req (payload held until accepted); ctx_beat_i
//   valid only, in index order, each index once.
module acg_lane_load #(
    parameter acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter type               grant_t    = acg_pkg::acg_slot_grant_t,
    parameter type               ctx_req_t  = acg_pkg::acg_ctx_req_t,
    parameter type               ctx_beat_t = acg_pkg::acg_ctx_beat_t
) (
    // Clock and reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Slot grant (scheduler)
    input  logic                                               grant_valid_i,
    output logic                                               grant_ready_o,
    input  grant_t                                             grant_i,
    // Context load (channel unit)
    output logic                                               ctx_req_valid_o,
    input  logic                                               ctx_req_ready_i,
    output ctx_req_t                                           ctx_req_o,
    input  ctx_beat_t                                          ctx_beat_i,
    // Next slot: grant, assembled context, weight check, swap
    output logic                                               nxt_full_o,
    output logic                                               nxt_loaded_o,
    output logic                                               nxt_ovr_o,
    output logic                     [ acg_pkg::CHAN_ID_W-1:0] nxt_chan_o,
    output logic                     [     acg_pkg::GEN_W-1:0] nxt_gen_o,
    output logic                     [ acg_pkg::PORT_ID_W-1:0] nxt_band_o,
    output logic                     [    acg_pkg::SIDX_W-1:0] nxt_start_o,
    output logic                                               nxt_cont_o,
    output logic                     [acg_pkg::SBUF_LEN_W-1:0] nxt_words_o,
    output acg_pkg::acg_lane_state_t                           nxt_state_o,
    output acg_pkg::acg_lane_cfg_t                             nxt_cfg_o,
    output logic                                               nxt_weight_err_o,
    input  logic                                               take_i,
    // Next context for the code generator, complete from the cycle of its last beat
    output logic                                               cg_valid_o,
    output acg_pkg::acg_lane_state_t                           cg_state_o,
    output acg_pkg::acg_lane_cfg_t                             cg_cfg_o
);

  import acg_pkg::*;
  import acg_lane_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_lane_load: invalid configuration");
  end

  localparam int unsigned F = CFG.num_fingers;
  localparam logic [CTX_IDX_W-1:0] LAST_STATE_IDX = CTX_IDX_W'(STATE_BEATS - 1);
  localparam logic [CTX_IDX_W-1:0] CFG_IDX0 = CTX_IDX_W'(CTX_CFG_IDX0);

  // ------------------------------------------------------------------------------------------
  // Next-slot register and context load
  // ------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LD_IDLE  = 2'd0,  // no next slot, or its context is complete
    LD_REQ   = 2'd1,  // request offered to the channel unit
    LD_BEATS = 2'd2   // request accepted, beats arriving
  } ld_state_e;

  ld_state_e                  ld_state_q;
  ld_state_e                  ld_state_d;
  logic                       nxt_full_q;
  logic                       nxt_loaded_q;
  logic                       nxt_settled_q;
  grant_t                     nxt_grant_q;
  logic      [   STATE_W-1:0] nxt_state_q;
  logic      [LANE_CFG_W-1:0] nxt_cfg_q;
  logic                       grant_take;
  logic                       beat_state;
  logic                       beat_cfg;
  logic      [ CTX_IDX_W-1:0] beat_cfg_idx;

  assign grant_ready_o = !nxt_full_q;
  assign grant_take    = grant_valid_i && !nxt_full_q;

  always_comb begin
    ld_state_d = ld_state_q;
    unique case (ld_state_q)
      LD_IDLE: begin
        if (grant_take) begin
          ld_state_d = LD_REQ;
        end
      end
      LD_REQ: begin
        if (ctx_req_ready_i) begin
          ld_state_d = LD_BEATS;
        end
      end
      LD_BEATS: begin
        if (ctx_beat_i.valid && ctx_beat_i.last) begin
          ld_state_d = LD_IDLE;
        end
      end
      default: ld_state_d = LD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_state_q    <= LD_IDLE;
      nxt_full_q    <= 1'b0;
      nxt_loaded_q  <= 1'b0;
      nxt_settled_q <= 1'b0;
    end else begin
      ld_state_q <= ld_state_d;
      if (grant_take) begin
        nxt_full_q <= 1'b1;
      end else if (take_i) begin
        nxt_full_q <= 1'b0;
      end
      if (take_i || grant_take) begin
        nxt_loaded_q <= 1'b0;
      end else if (ld_state_q == LD_BEATS && ctx_beat_i.valid && ctx_beat_i.last) begin
        nxt_loaded_q <= 1'b1;
      end
      // One cycle after the last beat the registers derived from the next context (step
      // and carrier multiples, remaining chips) are settled.
      nxt_settled_q <= nxt_loaded_q && !take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_take) begin
      nxt_grant_q <= grant_i;
    end
  end

  assign ctx_req_valid_o = (ld_state_q == LD_REQ);
  assign ctx_req_o.chan  = nxt_grant_q.chan;
  assign ctx_req_o.gen   = nxt_grant_q.gen;

  // Beat b of a struct is its bits [128 b + 127 : 128 b].
  assign beat_state      = ctx_beat_i.valid && (ctx_beat_i.idx <= LAST_STATE_IDX);
  assign beat_cfg        = ctx_beat_i.valid && (ctx_beat_i.idx >= CFG_IDX0);
  assign beat_cfg_idx    = ctx_beat_i.idx - CFG_IDX0;

  logic [   STATE_BEATS-1:0] beat_state_sel;
  logic [LANE_CFG_BEATS-1:0] beat_cfg_sel;

  always_comb begin
    for (int b = 0; b < STATE_BEATS; b++) begin
      beat_state_sel[b] = beat_state && (ctx_beat_i.idx == CTX_IDX_W'(b));
    end
    for (int b = 0; b < LANE_CFG_BEATS; b++) begin
      beat_cfg_sel[b] = beat_cfg && (beat_cfg_idx == CTX_IDX_W'(b));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < STATE_BEATS; b++) begin
      if (beat_state_sel[b]) begin
        nxt_state_q[CTX_BEAT_W*b+:CTX_BEAT_W] <= ctx_beat_i.data;
      end
    end
    for (int b = 0; b < LANE_CFG_BEATS; b++) begin
      if (beat_cfg_sel[b]) begin
        nxt_cfg_q[CTX_BEAT_W*b+:CTX_BEAT_W] <= ctx_beat_i.data;
      end
    end
  end

  // Context offered to the code generator: the next-context registers with the beat of this
  // cycle merged in, so that the generator takes the context in the cycle of its last beat
  // (its preparation then ends in time for a swap after a 16-word slot). The beat comes from
  // a register of the channel unit; the merge is one 2:1 select in front of the generator's
  // load registers. From the next cycle the registers hold the same value.
  logic                  cg_last_beat;
  logic [   STATE_W-1:0] cg_state;
  logic [LANE_CFG_W-1:0] cg_cfg;

  assign cg_last_beat = (ld_state_q == LD_BEATS) && ctx_beat_i.valid && ctx_beat_i.last;

  always_comb begin
    cg_state = nxt_state_q;
    cg_cfg   = nxt_cfg_q;
    for (int b = 0; b < STATE_BEATS; b++) begin
      if (beat_state_sel[b]) begin
        cg_state[CTX_BEAT_W*b+:CTX_BEAT_W] = ctx_beat_i.data;
      end
    end
    for (int b = 0; b < LANE_CFG_BEATS; b++) begin
      if (beat_cfg_sel[b]) begin
        cg_cfg[CTX_BEAT_W*b+:CTX_BEAT_W] = ctx_beat_i.data;
      end
    end
  end

  assign cg_valid_o = nxt_full_q && (nxt_grant_q.kind != SLOT_OVERRUN)
      && (nxt_loaded_q || cg_last_beat);
  assign cg_state_o = acg_lane_state_t'(cg_state);
  assign cg_cfg_o = acg_lane_cfg_t'(cg_cfg);

  assign nxt_full_o = nxt_full_q;
  assign nxt_loaded_o = nxt_settled_q;
  assign nxt_ovr_o = (nxt_grant_q.kind == SLOT_OVERRUN);
  assign nxt_chan_o = nxt_grant_q.chan;
  assign nxt_gen_o = nxt_grant_q.gen;
  assign nxt_band_o = nxt_grant_q.band;
  assign nxt_start_o = nxt_grant_q.start;
  assign nxt_cont_o = nxt_grant_q.cont;
  assign nxt_words_o = nxt_grant_q.words;
  assign nxt_state_o = acg_lane_state_t'(nxt_state_q);
  assign nxt_cfg_o = acg_lane_cfg_t'(nxt_cfg_q);

  // A reserved finger weight of a used finger sets CFG_ERR (numeric formats chapter).
  logic nxt_weight_err;
  assign nxt_weight_err_o = nxt_weight_err;
  always_comb begin
    nxt_weight_err = 1'b0;
    for (int f = 0; f < F; f++) begin
      for (int t = 0; t < 4; t++) begin
        unique case (nxt_cfg_o.finger[f][t].weight)
          FW_ZERO, FW_PLUS1, FW_PLUS2, FW_MIN1, FW_MIN2: ;
          default:                                       nxt_weight_err = 1'b1;
        endcase
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic        [STATE_BEATS+LANE_CFG_BEATS-1:0] chk_beats_q;
  logic        [                 CTX_IDX_W-1:0] chk_prev_idx_q;
  logic        [STATE_BEATS+LANE_CFG_BEATS-1:0] chk_beats_next;
  int unsigned                                  chk_bit;

  assign chk_bit = beat_state ? 32'(ctx_beat_i.idx) : 32'(beat_cfg_idx) + STATE_BEATS;
  always_comb begin
    chk_beats_next = chk_beats_q;
    if (chk_bit < STATE_BEATS + LANE_CFG_BEATS) begin
      chk_beats_next[chk_bit] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_beats_q    <= '0;
      chk_prev_idx_q <= '0;
    end else begin
      if (ctx_req_valid_o && ctx_req_ready_i) begin
        chk_beats_q <= '0;
      end else if (ctx_beat_i.valid) begin
        chk_beats_q    <= chk_beats_next;
        chk_prev_idx_q <= ctx_beat_i.idx;
      end
    end
  end

  a_grant_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_valid_i && !grant_ready_o) |=> (grant_valid_i && $stable(
      grant_i
  )))
  else $error("acg_lane_load: grant changed or withdrawn before it was accepted");

  a_grant_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_take && grant_i.kind == SLOT_NORMAL) |-> (grant_i.words != '0))
  else $error("acg_lane_load: NORMAL grant with words = 0");

  a_beat_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_beat_i.valid |-> (ld_state_q == LD_BEATS))
  else $error("acg_lane_load: context beat while no load is pending");

  a_beat_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_beat_i.valid |-> ((beat_state || (beat_cfg && 32'(beat_cfg_idx) < LANE_CFG_BEATS))
      && (chk_bit < STATE_BEATS + LANE_CFG_BEATS) && !chk_beats_q[chk_bit]))
  else $error("acg_lane_load: context beat index invalid or repeated");

  a_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctx_beat_i.valid && chk_beats_q != '0) |-> (ctx_beat_i.idx > chk_prev_idx_q))
  else $error("acg_lane_load: context beats out of index order");

  a_beat_last_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctx_beat_i.valid && ctx_beat_i.last) |-> (chk_beats_next == '1))
  else $error("acg_lane_load: last context beat before all 12 beats");

  a_cg_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cg_valid_o && !nxt_loaded_q) |-> (chk_beats_next == '1))
  else $error("acg_lane_load: context offered to the code generator before all 12 beats");

  a_cg_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cg_valid_o && !take_i) |=> (cg_valid_o && $stable(
      cg_state
  ) && $stable(
      cg_cfg
  )))
  else $error("acg_lane_load: context offered to the code generator changed before the swap");

  a_take_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> (nxt_full_q && nxt_loaded_o))
  else $error("acg_lane_load: swap without a loaded next context");
`endif

endmodule
