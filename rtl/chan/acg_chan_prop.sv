// acg_chan_prop: propagate requests of the power controller (channel unit, core clock).
// Function: advances a parked channel's state across an idle gap of G epoch periods (power
//   chapter, duty-cycled tracking idle, step 4): reads state beats 0 and 1 and active
//   configuration beat 0, computes N = G * EPOCH_SAMPLES, CAR_PHASE + N * CAR_FW,
//   CP_FRAC + N * CODE_STEP, the chips off the epoch grid d = c - G * EPOCH_CHIPS and from it
//   CP_IDX, SEC_IDX and EP_CHIP (one conditional add each), NEXT_SIDX + N, INIT_PENDING = 1
//   and RESUME = !FIRST; writes beats 0 and 1 back and sends CHEV_PROP to the scheduler.
//   A request whose |d| >= CODE_LEN writes nothing and pulses err_o.
// Latency: reads as granted (data one cycle after each grant); then 5 register stages
//   (P1 G products, P2 16 x 16 partial products, P3 and P4 sums, P5 results), two write
//   cycles as granted, the event one cycle after the last write. One request reads while
//   the previous one computes and writes: a request every 8 cycles without contention.
// Handshakes: prop_valid_i / prop_ready_o; RAM ports request/grant (read data one cycle
//   after the grant); ev_valid_o / ev_ready_i; err_o valid only. A request for a channel not
//   in RUN is accepted and dropped; the writes are dropped if at the first write the channel
//   is no longer in RUN of the generation it was read with.
module acg_chan_prop #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    parameter  type               chan_ev_t  = acg_pkg::acg_chan_ev_t,
    parameter  type               prop_req_t = acg_pkg::acg_prop_req_t,
    localparam int unsigned       NCH        = CFG.num_chan,
    localparam int unsigned       IDXW       = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       SAW        = IDXW + 3,
    localparam int unsigned       CAW        = IDXW + 4,
    localparam int unsigned       BW         = acg_pkg::CTX_BEAT_W
) (
    // Clock and reset
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Propagate requests (power controller)
    input  logic                                      prop_valid_i,
    output logic                                      prop_ready_o,
    input  prop_req_t                                 prop_i,
    output logic                                      busy_o,
    output logic                                      err_o,
    // Channel ownership state
    input  acg_chan_pkg::acg_chan_st_e [NCH-1:0]      st_i,
    input  logic                       [NCH-1:0][3:0] gen_i,
    // State RAM read
    output logic                                      st_rd_req_o,
    output logic                       [SAW-1:0]      st_rd_addr_o,
    input  logic                                      st_rd_gnt_i,
    input  logic                       [ BW-1:0]      st_rd_data_i,
    // Configuration RAM read (active bank)
    output logic                                      cf_rd_req_o,
    output logic                       [CAW-1:0]      cf_rd_addr_o,
    input  logic                                      cf_rd_gnt_i,
    input  logic                       [ BW-1:0]      cf_rd_data_i,
    // State RAM write
    output logic                                      st_wr_req_o,
    output logic                                      st_wr_pend_o,
    output logic                       [SAW-1:0]      st_wr_addr_o,
    output logic                       [ BW-1:0]      st_wr_data_o,
    input  logic                                      st_wr_gnt_i,
    // CHEV_PROP event to the scheduler
    output logic                                      ev_valid_o,
    output chan_ev_t                                  ev_o,
    input  logic                                      ev_ready_i
);

  import acg_pkg::*;
  import acg_chan_pkg::*;

  localparam int unsigned GW = PROP_G_W;
  localparam int unsigned NW = GW + EPSMP_W;  // N = G * EPOCH_SAMPLES
  localparam int unsigned STATE_W = $bits(acg_lane_state_t);
  localparam int unsigned LCFG_W = $bits(acg_lane_cfg_t);
  localparam int unsigned IW = CODE_IDX_W + 2;  // CP_IDX + d, signed
  localparam int unsigned EW = EPCHIP_W + 2;  // EP_CHIP + d, signed

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_prop: invalid configuration");
  end
  if (GEN_W != 4) begin : g_gen_check
    $error("acg_chan_prop: generation width differs from gen_i");
  end

  typedef enum logic [3:0] {
    C_IDLE = 4'd0,
    C_P1   = 4'd1,
    C_P2   = 4'd2,
    C_P3   = 4'd3,
    C_P4   = 4'd4,
    C_P5   = 4'd5,
    C_W0   = 4'd6,
    C_W1   = 4'd7
  } cstep_e;

  // ------------------------------------------------------------------------------------------
  // Read phase: state words 0 and 1 on the state read port, configuration word 0 on the
  // configuration read port, in parallel.
  // ------------------------------------------------------------------------------------------
  logic               r_busy_q;
  logic   [ IDXW-1:0] r_chan_q;
  logic   [   GW-1:0] r_g_q;
  logic   [GEN_W-1:0] r_gen_q;
  logic   [      1:0] r_st_idx_q;  // next state word to request (2: both granted)
  logic               r_cf_req_done_q;
  logic               r_st_gnt_q;  // a state read was granted last cycle
  logic               r_st_gnt_w_q;  // ... of word 1
  logic               r_cf_gnt_q;
  logic   [      2:0] r_cap_q;  // captured: state 0, state 1, configuration 0
  logic   [   BW-1:0] r_st0_q;
  logic   [   BW-1:0] r_st1_q;
  logic   [   BW-1:0] r_cf0_q;
  logic               accept;
  logic               r_run;
  logic               r_done;
  logic               handoff;
  cstep_e             c_step_q;

  assign prop_ready_o = !r_busy_q;
  assign accept       = prop_valid_i && !r_busy_q;
  assign r_run        = (st_i[IDXW'(prop_i.chan)] == CH_RUN);
  assign r_done       = r_busy_q && (r_cap_q == 3'b111);
  assign handoff      = r_done && (c_step_q == C_IDLE);

  assign st_rd_req_o  = r_busy_q && (r_st_idx_q != 2'd2);
  assign st_rd_addr_o = {r_chan_q, 3'(r_st_idx_q)};
  assign cf_rd_req_o  = r_busy_q && !r_cf_req_done_q;
  assign cf_rd_addr_o = {1'b0, r_chan_q, 3'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_busy_q        <= 1'b0;
      r_st_idx_q      <= '0;
      r_cf_req_done_q <= 1'b0;
      r_st_gnt_q      <= 1'b0;
      r_st_gnt_w_q    <= 1'b0;
      r_cf_gnt_q      <= 1'b0;
      r_cap_q         <= '0;
    end else begin
      r_st_gnt_q   <= st_rd_req_o && st_rd_gnt_i;
      r_st_gnt_w_q <= r_st_idx_q[0];
      r_cf_gnt_q   <= cf_rd_req_o && cf_rd_gnt_i;
      if (accept) begin
        // A channel that is not in RUN is not propagated: the request is taken and dropped.
        r_busy_q        <= r_run;
        r_st_idx_q      <= '0;
        r_cf_req_done_q <= 1'b0;
        r_cap_q         <= '0;
      end else begin
        if (handoff) begin
          r_busy_q <= 1'b0;
        end
        if (st_rd_req_o && st_rd_gnt_i) begin
          r_st_idx_q <= r_st_idx_q + 2'd1;
        end
        if (cf_rd_req_o && cf_rd_gnt_i) begin
          r_cf_req_done_q <= 1'b1;
        end
        if (r_st_gnt_q) begin
          r_cap_q[32'(r_st_gnt_w_q)] <= 1'b1;
        end
        if (r_cf_gnt_q) begin
          r_cap_q[2] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      r_chan_q <= IDXW'(prop_i.chan);
      r_g_q    <= prop_i.epochs;
      r_gen_q  <= gen_i[IDXW'(prop_i.chan)];
    end
    if (r_st_gnt_q && !r_st_gnt_w_q) begin
      r_st0_q <= st_rd_data_i;
    end
    if (r_st_gnt_q && r_st_gnt_w_q) begin
      r_st1_q <= st_rd_data_i;
    end
    if (r_cf_gnt_q) begin
      r_cf0_q <= cf_rd_data_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Compute phase: one request at a time, a register stage per step.
  // ------------------------------------------------------------------------------------------
  acg_lane_state_t                  c_st_q;  // beats 0 and 1 (upper beats zero)
  // Only the fields of configuration beat 0 that the formulas use are taken.
  // verilator lint_off UNUSEDSIGNAL
  acg_lane_cfg_t                    r_cf;  // configuration beat 0 as read
  // verilator lint_on UNUSEDSIGNAL
  logic            [ PORT_ID_W-1:0] c_band_q;
  logic            [   EPSMP_W-1:0] c_eps_q;
  logic            [  EPCHIP_W-1:0] c_ec_q;
  logic            [CODE_IDX_W-1:0] c_len_q;
  logic            [ SEC_IDX_W-1:0] c_sec_len_q;
  logic            [      IDXW-1:0] c_chan_q;
  logic            [     GEN_W-1:0] c_gen_q;
  logic            [        GW-1:0] c_g_q;
  logic                             c_wr_ok_q;
  logic                             ev_valid_q;
  logic                             wr_start;
  logic                             wr_ok_now;

  // The first write waits for the previous request's event to leave.
  assign wr_start = (c_step_q == C_W0) && !ev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_step_q <= C_IDLE;
    end else begin
      unique case (c_step_q)
        C_IDLE: begin
          if (handoff) begin
            c_step_q <= C_P1;
          end
        end
        C_P1:    c_step_q <= C_P2;
        C_P2:    c_step_q <= C_P3;
        C_P3:    c_step_q <= C_P4;
        C_P4:    c_step_q <= C_P5;
        C_P5:    c_step_q <= C_W0;
        C_W0: begin
          if (wr_start && !wr_ok_now) begin
            c_step_q <= C_IDLE;
          end else if (wr_start && st_wr_gnt_i) begin
            c_step_q <= C_W1;
          end
        end
        C_W1: begin
          if (st_wr_gnt_i) begin
            c_step_q <= C_IDLE;
          end
        end
        default: c_step_q <= C_IDLE;
      endcase
    end
  end

  // Only beat 0 of the configuration is read: the fields used sit in it.
  assign r_cf = acg_lane_cfg_t'(LCFG_W'(r_cf0_q));

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      c_st_q      <= acg_lane_state_t'(STATE_W'({r_st1_q, r_st0_q}));
      c_band_q    <= r_cf.band;
      c_eps_q     <= r_cf.epoch_samples;
      c_ec_q      <= r_cf.epoch_chips;
      c_len_q     <= r_cf.code_len;
      c_sec_len_q <= r_cf.sec_len;
      c_chan_q    <= r_chan_q;
      c_gen_q     <= r_gen_q;
      c_g_q       <= r_g_q;
    end
  end

  // P1: N = G * EPOCH_SAMPLES, G * EPOCH_CHIPS; secondary index candidates; code length
  logic [       NW-1:0] p1_n_q;
  logic [         31:0] p1_gc_q;
  logic [SEC_IDX_W-1:0] p1_sec_inc_q;
  logic [SEC_IDX_W-1:0] p1_sec_dec_q;
  logic [  SEC_IDX_W:0] sec_len_eff;

  assign sec_len_eff = (c_sec_len_q == '0) ? (SEC_IDX_W + 1)'(1 << SEC_IDX_W) :
      (SEC_IDX_W + 1)'(c_sec_len_q);

  always_ff @(posedge clk_i) begin
    if (c_step_q == C_P1) begin
      p1_n_q <= NW'(c_g_q) * NW'(c_eps_q);
      p1_gc_q <= 32'(32'(c_g_q) * 32'(c_ec_q));
      p1_sec_inc_q <= ((SEC_IDX_W + 1)'(c_st_q.sec_idx) + 1'b1 >= sec_len_eff) ? '0 :
          c_st_q.sec_idx + 1'b1;
      p1_sec_dec_q <= (c_st_q.sec_idx == '0) ? SEC_IDX_W'(sec_len_eff - 1'b1) :
          c_st_q.sec_idx - 1'b1;
    end
  end

  // P2: 16 x 16 partial products of N with CAR_FW and CODE_STEP; NEXT_SIDX + N
  logic [      15:0] n0;
  logic [      15:0] n1;
  logic [       7:0] n2;
  logic [      15:0] f0;
  logic [      15:0] f1;
  logic [      15:0] s0;
  logic [      15:0] s1;
  logic [      31:0] p2_f00_q;  // n0 f0
  logic [      15:0] p2_f01_q;  // (n0 f1) mod 2^16
  logic [      15:0] p2_f10_q;  // (n1 f0) mod 2^16
  logic [      31:0] p2_s00_q;
  logic [      31:0] p2_s01_q;
  logic [      31:0] p2_s10_q;
  logic [      31:0] p2_s11_q;
  logic [      23:0] p2_s20_q;
  logic [      15:0] p2_s21_q;  // (n2 s1) mod 2^16
  logic [SIDX_W-1:0] p2_sidx_q;

  assign n0 = p1_n_q[15:0];
  assign n1 = p1_n_q[31:16];
  assign n2 = p1_n_q[NW-1:32];
  assign f0 = c_st_q.car_fw[15:0];
  assign f1 = c_st_q.car_fw[31:16];
  assign s0 = c_st_q.code_step[15:0];
  assign s1 = c_st_q.code_step[31:16];

  always_ff @(posedge clk_i) begin
    if (c_step_q == C_P2) begin
      p2_f00_q  <= 32'(n0) * 32'(f0);
      p2_f01_q  <= 16'(n0 * f1);
      p2_f10_q  <= 16'(n1 * f0);
      p2_s00_q  <= 32'(n0) * 32'(s0);
      p2_s01_q  <= 32'(n0) * 32'(s1);
      p2_s10_q  <= 32'(n1) * 32'(s0);
      p2_s11_q  <= 32'(n1) * 32'(s1);
      p2_s20_q  <= 24'(n2) * 24'(s0);
      p2_s21_q  <= 16'(n2 * s1);
      p2_sidx_q <= c_st_q.next_sidx + SIDX_W'(p1_n_q);
    end
  end

  // P3: carrier phase; code phase low word (with its carries) and two partial high sums
  logic [NCO_W-1:0] p3_car_q;
  logic [     33:0] p3_lo_q;
  logic [     31:0] p3_hi_a_q;
  logic [     31:0] p3_hi_b_q;

  always_ff @(posedge clk_i) begin
    if (c_step_q == C_P3) begin
      p3_car_q <= c_st_q.car_phase + p2_f00_q + {p2_f01_q, 16'd0} + {p2_f10_q, 16'd0};
      p3_lo_q   <= 34'(c_st_q.cp_frac) + 34'(p2_s00_q) + 34'({p2_s01_q[15:0], 16'd0}) +
          34'({p2_s10_q[15:0], 16'd0});
      p3_hi_a_q <= 32'(p2_s01_q[31:16]) + 32'(p2_s10_q[31:16]) + p2_s11_q;
      p3_hi_b_q <= 32'(p2_s20_q) + {p2_s21_q, 16'd0};
    end
  end

  // P4: c = A >> 32 (mod 2^32) and d = c - G * EPOCH_CHIPS
  logic [31:0] p4_d_q;
  logic [31:0] p4_frac_q;

  always_ff @(posedge clk_i) begin
    if (c_step_q == C_P4) begin
      p4_d_q    <= p3_hi_a_q + p3_hi_b_q + 32'(p3_lo_q[33:32]) - p1_gc_q;
      p4_frac_q <= p3_lo_q[31:0];
    end
  end

  // P5: range check, CP_IDX, SEC_IDX and EP_CHIP by one conditional add each; new beats
  logic signed     [       32:0] d_s;
  logic signed     [       32:0] len_s;
  logic                          err;
  logic signed     [     IW-1:0] i_s;
  logic signed     [     IW-1:0] i_dn;
  logic signed     [     EW-1:0] e_s;
  logic signed     [     EW-1:0] e_dn;
  acg_lane_state_t               st_new;
  // The carry and sign bits of the up candidates are zero whenever they are selected; the
  // state beats above beat 1 are not written.
  // verilator lint_off UNUSEDSIGNAL
  logic signed     [     IW-1:0] i_up;
  logic signed     [     EW-1:0] e_up;
  logic            [STATE_W-1:0] st_new_flat;
  // verilator lint_on UNUSEDSIGNAL
  logic            [     BW-1:0] p5_beat0_q;
  logic            [     BW-1:0] p5_beat1_q;
  logic            [ SIDX_W-1:0] p5_sidx_q;
  logic                          p5_err_q;

  assign d_s   = 33'(signed'(p4_d_q));
  assign len_s = 33'(c_len_q);
  // |d| >= CODE_LEN: the code Doppler over the gap exceeds a code period
  assign err   = (d_s >= len_s) || (d_s <= -len_s);

  always_comb begin
    // Without the error |d| < CODE_LEN < 2^14, so the low bits of d carry its value.
    i_s  = IW'(c_st_q.cp_idx) + IW'(d_s);
    i_up = i_s + IW'(c_len_q);
    i_dn = i_s - IW'(c_len_q);
    e_s  = EW'(c_st_q.ep_chip) + EW'(d_s);
    e_up = e_s + EW'(c_ec_q);
    e_dn = e_s - EW'(c_ec_q);
  end

  always_comb begin
    st_new              = c_st_q;
    st_new.car_phase    = p3_car_q;
    st_new.cp_frac      = p4_frac_q;
    st_new.next_sidx    = p2_sidx_q;
    st_new.init_pending = 1'b1;
    st_new.resume       = !c_st_q.first;
    if (i_s < 0) begin
      st_new.cp_idx  = CODE_IDX_W'(i_up);
      st_new.sec_idx = p1_sec_dec_q;
    end else if (i_dn >= 0) begin
      st_new.cp_idx  = CODE_IDX_W'(i_dn);
      st_new.sec_idx = p1_sec_inc_q;
    end else begin
      st_new.cp_idx = CODE_IDX_W'(i_s);
    end
    if (e_s < 0) begin
      st_new.ep_chip = EPCHIP_W'(e_up);
    end else if (e_dn >= 0) begin
      st_new.ep_chip = EPCHIP_W'(e_dn);
    end else begin
      st_new.ep_chip = EPCHIP_W'(e_s);
    end
    st_new_flat = STATE_W'(st_new);
  end

  always_ff @(posedge clk_i) begin
    if (c_step_q == C_P5) begin
      p5_beat0_q <= st_new_flat[BW-1:0];
      p5_beat1_q <= st_new_flat[2*BW-1:BW];
      p5_sidx_q  <= p2_sidx_q;
      p5_err_q   <= err;
    end
  end

  // The channel must still be in RUN of the generation that was read; a stop in between
  // leaves RUN at once and the channel becomes IDLE (host-writable) only cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_wr_ok_q <= 1'b0;
    end else if (c_step_q == C_P5) begin
      c_wr_ok_q <= !err;
    end
  end

  assign wr_ok_now    = c_wr_ok_q && (st_i[c_chan_q] == CH_RUN) && (gen_i[c_chan_q] == c_gen_q);
  assign st_wr_req_o  = (wr_start && wr_ok_now) || (c_step_q == C_W1);
  // The same request before the channel's run and generation check, from registers only: the
  // host read's collision check uses it, so the check's channel multiplexers stay off the
  // state RAM's read address (a host read may wait a cycle for a write that is then dropped).
  assign st_wr_pend_o = (wr_start && c_wr_ok_q) || (c_step_q == C_W1);
  assign st_wr_addr_o = {c_chan_q, (c_step_q == C_W1) ? 3'd1 : 3'd0};
  assign st_wr_data_o = (c_step_q == C_W1) ? p5_beat1_q : p5_beat0_q;

  // ------------------------------------------------------------------------------------------
  // Event and status
  // ------------------------------------------------------------------------------------------
  chan_ev_t ev_q;
  logic     err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q <= 1'b0;
      err_q      <= 1'b0;
    end else begin
      err_q <= (c_step_q == C_P5) && err;
      if ((c_step_q == C_W1) && st_wr_gnt_i) begin
        ev_valid_q <= 1'b1;
      end else if (ev_ready_i) begin
        ev_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((c_step_q == C_W1) && st_wr_gnt_i) begin
      ev_q               <= '0;
      ev_q.valid         <= 1'b1;
      ev_q.kind          <= CHEV_PROP;
      ev_q.chan          <= CHAN_ID_W'(c_chan_q);
      ev_q.gen           <= c_gen_q;
      ev_q.band          <= c_band_q;
      ev_q.start         <= p5_sidx_q;
      ev_q.epoch_samples <= c_eps_q;
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o       = ev_q;
  assign err_o      = err_q;
  assign busy_o     = r_busy_q || (c_step_q != C_IDLE) || ev_valid_q;

  // The error flag is also stored with the beats; only the pulse is used.
  logic unused_p5_err;
  assign unused_p5_err = p5_err_q;

  // Assertions
`ifndef SYNTHESIS
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ev_valid_o && !ev_ready_i) |=> (ev_valid_o && $stable(
      ev_o
  )))
  else $error("acg_chan_prop: event dropped or changed before it was taken");

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prop_valid_i && !prop_ready_o) |=> (prop_valid_i && $stable(
      prop_i
  )))
  else $error("acg_chan_prop: request withdrawn or changed before it was accepted");

  a_one_read_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_st_gnt_q && !r_st_gnt_w_q) |-> !r_cap_q[0])
  else $error("acg_chan_prop: state word 0 captured twice");

  a_w1_follows_w0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (st_wr_req_o && (c_step_q == C_W1)) |-> c_wr_ok_q)
  else $error("acg_chan_prop: second write without a granted first write");
`endif

endmodule
