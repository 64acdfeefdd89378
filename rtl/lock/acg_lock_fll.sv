// acg_lock_fll: false-frequency-lock detector of one request.
// Function: formats chapter, False-frequency-lock detector: FL_SUM += CODE_CORR (42-bit
//   signed, wrapping); at the N-th epoch of a window (N = 2^FL_LOG2N) f_err =
//   sat_32((FL_SUM >>> FL_LOG2N) * FL_RATIO), FL_SUM = 0, and a false lock is declared when
//   FL_EN, OPT_LOCK after this epoch and |f_err| > FL_THR; FL_CORR = f_err then, else 0.
//   The state keeps the last window's f_err and the count of false locks (saturating). With
//   update_i = 0 (OVERRUN) the state is unchanged and no false lock is reported.
// Pipeline (r = cycles after valid_i): r0 sum and window end; r1 shift; r2 partial products
//   (21 x 11); r3 product; r4 sat_32; r5 threshold; r8 OPT_LOCK (opt_i) and the decision.
// Latency: FL_LAT = 9: valid_o and the results 9 cycles after valid_i, held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; inputs other than opt_i are held
//   r0 .. r6 (taken at r0 where used later); opt_i is sampled at r8.
module acg_lock_fll (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Start and inputs (held r0 .. r6)
    input  logic                                 valid_i,
    input  logic                                 update_i,
    input  logic                                 fl_en_i,
    input  acg_lock_pkg::acg_lock_fl_st_t        st_i,
    input  logic                          [31:0] code_corr_i,
    input  logic                          [ 3:0] log2n_i,
    input  logic                          [10:0] ratio_i,
    input  logic                          [30:0] thr_i,
    // OPT_LOCK after this epoch (phase-lock detector), at r8
    input  logic                                 opt_i,
    // Results (held for 8 cycles from valid_o)
    output logic                                 valid_o,
    output acg_lock_pkg::acg_lock_fl_st_t        st_o,
    output logic                                 false_lock_o,
    output logic                          [31:0] fl_corr_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = FL_LAT;
  // Stages that a start 7 or fewer cycles after the previous one would find busy.
  localparam int unsigned SPACE_CHK = (STAGES < LOCK_II - 1) ? STAGES : LOCK_II - 1;
  localparam int unsigned OPT_STAGE = 8;

  logic            [    STAGES:1] vq;
  logic            [    STAGES:0] v;

  acg_lock_fl_st_t                st_q;
  logic                           update_q;
  logic                           fl_en_q;
  logic signed     [        32:0] thr_pos_q;
  logic signed     [        32:0] thr_neg_q;
  logic signed     [FL_SUM_W-1:0] sum_q;
  logic            [FL_CNT_W-1:0] cnt1_q;
  logic                           wend_q;
  logic signed     [FL_SUM_W-1:0] sh_q;
  logic            [        31:0] pl_q;
  logic signed     [        32:0] ph_q;
  logic signed     [        54:0] prod_q;
  logic signed     [        31:0] ferr_q;
  logic                           big_q;
  logic signed     [        33:0] upper;
  logic            [  FL_CNT_W:0] win_n;
  logic            [  FL_CNT_W:0] cnt1;
  logic                           false_lock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vq <= '0;
    end else begin
      vq <= {vq[STAGES-1:1], valid_i};
    end
  end

  always_comb begin
    v[0] = valid_i;
    for (int i = 1; i <= STAGES; i++) begin
      v[i] = vq[i];
    end
  end

  // r0: window sum and end. The window position is compared with >= so that a smaller
  // FL_LOG2N written during a window ends it at the next epoch.
  assign win_n = (FL_CNT_W + 1)'(1) << log2n_i;
  assign cnt1  = {1'b0, st_i.cnt} + 1'b1;

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      st_q      <= st_i;
      update_q  <= update_i;
      fl_en_q   <= fl_en_i;
      thr_pos_q <= $signed({2'b00, thr_i});
      thr_neg_q <= -$signed({2'b00, thr_i});
      sum_q     <= st_i.acc + FL_SUM_W'($signed(code_corr_i));
      cnt1_q    <= cnt1[FL_CNT_W-1:0];
      wend_q    <= cnt1 >= win_n;
    end
  end

  // r1: FL_SUM >>> FL_LOG2N.
  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      sh_q <= sum_q >>> log2n_i;
    end
  end

  // r2, r3: sh * FL_RATIO = ph * 2^21 + pl with sh = sh[41:21] * 2^21 + sh[20:0].
  always_ff @(posedge clk_i) begin
    if (v[2]) begin
      pl_q <= sh_q[20:0] * ratio_i;
      ph_q <= 33'($signed(sh_q[41:21]) * $signed({1'b0, ratio_i}));
    end
  end

  assign upper = 34'(ph_q) + $signed({23'd0, pl_q[31:21]});

  always_ff @(posedge clk_i) begin
    if (v[3]) begin
      prod_q <= {upper, pl_q[20:0]};
    end
  end

  // r4: sat_32; r5: |f_err| > FL_THR as f_err > FL_THR or f_err < -FL_THR.
  always_ff @(posedge clk_i) begin
    if (v[4]) begin
      if (prod_q > 55'sh7FFF_FFFF) begin
        ferr_q <= 32'h7FFF_FFFF;
      end else if (prod_q < -55'sh8000_0000) begin
        ferr_q <= 32'h8000_0000;
      end else begin
        ferr_q <= prod_q[31:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[5]) begin
      big_q <= (33'(ferr_q) > thr_pos_q) || (33'(ferr_q) < thr_neg_q);
    end
  end

  // r8: decision with OPT_LOCK after this epoch's phase-lock update.
  assign false_lock = update_q && wend_q && fl_en_q && opt_i && big_q;

  always_ff @(posedge clk_i) begin
    if (v[OPT_STAGE]) begin
      st_o         <= st_q;
      false_lock_o <= false_lock;
      fl_corr_o    <= false_lock ? ferr_q : '0;
      if (update_q) begin
        st_o.acc    <= wend_q ? '0 : sum_q;
        st_o.cnt    <= wend_q ? '0 : cnt1_q;
        st_o.f_err  <= wend_q ? ferr_q : st_q.f_err;
        st_o.fl_cnt <= (false_lock && (st_q.fl_cnt != '1)) ? st_q.fl_cnt + 1'b1 : st_q.fl_cnt;
      end
    end
  end

  assign valid_o = v[STAGES];

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[SPACE_CHK:1] == '0))
  else $error("acg_lock_fll: starts closer than 8 cycles");

  a_corr_only_with_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !false_lock_o |-> (fl_corr_o == '0))
  else $error("acg_lock_fll: FL_CORR without a false lock");
`endif

endmodule
