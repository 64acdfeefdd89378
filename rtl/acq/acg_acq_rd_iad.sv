// acg_acq_rd_iad: integrate and dump of the acquisition input reader (acg_acq_rd), stages 3
//   to 7.
// Function: per word of 8 mixed samples with its dumps (formats chapter, section Acquisition
//   engine): prefix sums within the word, the sum of the samples of each decimated sample
//   (the first dump of a word adds the sum carried from the words before), requantization
//   q() with RQ_SHIFT, and compaction of the word's decimated samples, in order, onto the
//   output register, with the block end and the next block's theta1.
// Latency: 5 stages: a word in stage 2 (in_valid_i) is on out_* 5 moves of the pipeline
//   later. adv_o (the pipeline moves) is low only while out_valid_o is high and out_ready_i
//   low. start_i, abort_i and ovr_i empty these stages.
// Handshakes: out_valid_o/out_ready_i: the pipeline holds while out_valid_o is high and
//   out_ready_i is low.
module acg_acq_rd_iad #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       ZW    = acg_acq_pkg::ZQ_W,
    localparam int unsigned       Y_W   = acg_acq_pkg::Y_W,
    localparam int unsigned       W     = acg_pkg::SMP_PER_WORD,
    localparam int unsigned       CNT_W = $clog2(W + 1)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Pass start, requantization shift (stable during the pass) and pass drop
    input logic start_i,
    input logic [3:0] rq_shift_i,
    input logic abort_i,
    input logic ovr_i,  // a word has overrun
    // Word in stage 2 (acg_acq_rd_nco and acg_acq_rd_car)
    input logic in_valid_i,
    input acg_acq_pkg::acg_acq_rd_tag_t tag_i,
    input logic signed [W-1:0][1:0][Y_W-1:0] y_i,
    // Pipeline
    output logic adv_o,
    // Decimated samples of one word, compacted ([r][0] I, [r][1] Q for r < out_cnt_o)
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [CNT_W-1:0] out_cnt_o,
    output logic signed [W-1:0][1:0][ZW-1:0] out_smp_o,
    output logic out_bnd_o,  // a block ends
    output logic [acg_pkg::NCO_W-1:0] out_theta_o  // next theta1
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_rd_iad: invalid configuration");
  end

  localparam int unsigned SEG_W = Y_W + 3;  // sum of up to 8 mixed samples
  localparam int unsigned IAD_W = 32;  // integrate-and-dump sum across words
  localparam int unsigned RK_W = acg_acq_pkg::RD_RK_W;  // rank of a dump within the word

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [SEG_W-1:0] seg_t;
  typedef logic signed [IAD_W-1:0] acc_t;
  typedef logic signed [ZW-1:0] z_t;

  logic adv;
  logic kill;  // pass start or drop: the stages empty

  assign kill = abort_i || ovr_i || start_i;

  // q(a) = ssat_4(s == 0 ? a : rhu(a, s)) with rhu(a, s) = ((a >>> (s - 1)) + 1) >>> 1; the
  // shifted value is clamped to 5 bits first, which keeps the result. A segment sum is
  // requantized sign-extended to the accumulator width (the same value).
  function automatic z_t requant_acc(acc_t a, logic [3:0] s);
    acc_t              b;
    logic signed [5:0] c;
    logic signed [5:0] r;
    b = (s == 4'd0) ? a : (a >>> (s - 4'd1));
    if (b > 15) begin
      c = 6'sd15;
    end else if (b < -16) begin
      c = -6'sd16;
    end else begin
      c = 6'(b);
    end
    r = (s == 4'd0) ? c : ((c + 6'sd1) >>> 1);
    if (r > 7) begin
      r = 6'sd7;
    end else if (r < -7) begin
      r = -6'sd7;
    end
    return z_t'(r);
  endfunction


  // ------------------------------------------------------------------------------------------
  // Stage 3: prefix sums of the mixed samples within the word
  // ------------------------------------------------------------------------------------------
  logic                       v3_q;
  y_t   [    W-1:0][     1:0] y3_q;
  logic [    W-1:0]           dm3_q;
  logic [    W-1:0][RK_W-1:0] rk3_q;
  logic                       bnd3_q;
  logic [NCO_W-1:0]           thn3_q;
  seg_t [    W-1:0][     1:0] pre3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else if (kill) begin
      v3_q <= 1'b0;
    end else if (adv) begin
      v3_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && in_valid_i) begin
      y3_q   <= y_i;
      dm3_q  <= tag_i.dump;
      rk3_q  <= tag_i.rank;
      bnd3_q <= tag_i.bnd;
      thn3_q <= tag_i.theta;
    end
  end

  // Three levels of a parallel prefix (distances 1, 2, 4).
  always_comb begin
    seg_t [W-1:0][1:0] l1;
    seg_t [W-1:0][1:0] l2;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < W; i++) begin
        l1[i][c] = seg_t'(y3_q[i][c]) + ((i >= 1) ? seg_t'(y3_q[(i>=1)?i-1 : 0][c]) : '0);
      end
      for (int i = 0; i < W; i++) begin
        l2[i][c] = l1[i][c] + ((i >= 2) ? l1[(i>=2)?i-2 : 0][c] : '0);
      end
      for (int i = 0; i < W; i++) begin
        pre3[i][c] = l2[i][c] + ((i >= 4) ? l2[(i>=4)?i-4 : 0][c] : '0);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 4: integrate and dump (sums of the samples of each decimated sample)
  // ------------------------------------------------------------------------------------------
  logic                       v4_q;
  seg_t [    W-1:0][     1:0] pre4_q;
  logic [    W-1:0]           dm4_q;
  logic [    W-1:0][RK_W-1:0] rk4_q;
  logic                       bnd4_q;
  logic [NCO_W-1:0]           thn4_q;
  acc_t [      1:0]           acc_q;  // sum since the last dump
  logic [    W-1:0]           first4;  // the word's first dump
  seg_t [    W-1:0][     1:0] seg4;  // sums of the dumps after the first one
  acc_t [      1:0]           afirst4;  // sum of the first dump
  acc_t [      1:0]           acc_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else if (kill) begin
      v4_q <= 1'b0;
    end else if (adv) begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v3_q) begin
      pre4_q <= pre3;
      dm4_q  <= dm3_q;
      rk4_q  <= rk3_q;
      bnd4_q <= bnd3_q;
      thn4_q <= thn3_q;
    end
  end

  always_comb begin
    logic       any;
    seg_t [1:0] prev;
    any    = 1'b0;
    prev   = '0;
    first4 = '0;
    seg4   = '0;
    for (int i = 0; i < W; i++) begin
      first4[i] = dm4_q[i] && !any;
      for (int c = 0; c < 2; c++) begin
        seg4[i][c] = pre4_q[i][c] - prev[c];
      end
      if (dm4_q[i]) begin
        any  = 1'b1;
        prev = pre4_q[i];
      end
    end
    for (int c = 0; c < 2; c++) begin
      seg_t sel_first;
      seg_t tail;  // samples after the word's last dump
      sel_first = '0;
      for (int i = 0; i < W; i++) begin
        if (first4[i]) begin
          sel_first = sel_first | pre4_q[i][c];
        end
      end
      tail       = pre4_q[W-1][c] - prev[c];
      afirst4[c] = acc_q[c] + acc_t'(sel_first);
      acc_d[c]   = any ? acc_t'(tail) : acc_q[c] + acc_t'(pre4_q[W-1][c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (adv && v4_q) begin
      acc_q <= acc_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 5: requantization
  // ------------------------------------------------------------------------------------------
  logic                       v5_q;
  seg_t [    W-1:0][     1:0] seg5_q;
  acc_t [      1:0]           afirst5_q;
  logic [    W-1:0]           first5_q;
  logic [    W-1:0]           dm5_q;
  logic [    W-1:0][RK_W-1:0] rk5_q;
  logic                       bnd5_q;
  logic [NCO_W-1:0]           thn5_q;
  z_t   [    W-1:0][     1:0] z5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v5_q <= 1'b0;
    end else if (kill) begin
      v5_q <= 1'b0;
    end else if (adv) begin
      v5_q <= v4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v4_q) begin
      seg5_q    <= seg4;
      afirst5_q <= afirst4;
      first5_q  <= first4;
      dm5_q     <= dm4_q;
      rk5_q     <= rk4_q;
      bnd5_q    <= bnd4_q;
      thn5_q    <= thn4_q;
    end
  end

  always_comb begin
    z_t [1:0] zf;
    for (int c = 0; c < 2; c++) begin
      zf[c] = requant_acc(afirst5_q[c], rq_shift_i);
    end
    for (int i = 0; i < W; i++) begin
      for (int c = 0; c < 2; c++) begin
        z5[i][c] = first5_q[i] ? zf[c] : requant_acc(acc_t'(seg_t'(seg5_q[i][c])), rq_shift_i);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 6: compaction of the decimated samples in order
  // ------------------------------------------------------------------------------------------
  logic                       v6_q;
  z_t   [    W-1:0][     1:0] z6_q;
  logic [    W-1:0]           dm6_q;
  logic [    W-1:0][RK_W-1:0] rk6_q;
  logic                       bnd6_q;
  logic [NCO_W-1:0]           thn6_q;
  z_t   [    W-1:0][     1:0] cmp6;
  logic [CNT_W-1:0]           cnt6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v6_q <= 1'b0;
    end else if (kill) begin
      v6_q <= 1'b0;
    end else if (adv) begin
      v6_q <= v5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v5_q) begin
      z6_q   <= z5;
      dm6_q  <= dm5_q;
      rk6_q  <= rk5_q;
      bnd6_q <= bnd5_q;
      thn6_q <= thn5_q;
    end
  end

  always_comb begin
    cmp6 = '0;
    cnt6 = '0;
    for (int i = 0; i < W; i++) begin
      cnt6 = cnt6 + CNT_W'(dm6_q[i]);
      for (int r = 0; r < W; r++) begin
        if (dm6_q[i] && (rk6_q[i] == RK_W'(r))) begin
          cmp6[r] = cmp6[r] | z6_q[i];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 7: output register
  // ------------------------------------------------------------------------------------------
  logic                  v7_q;
  z_t   [    W-1:0][1:0] cmp7_q;
  logic [CNT_W-1:0]      cnt7_q;
  logic                  bnd7_q;
  logic [NCO_W-1:0]      thn7_q;

  assign adv   = !v7_q || out_ready_i;
  assign adv_o = adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v7_q <= 1'b0;
    end else if (kill) begin
      v7_q <= 1'b0;
    end else if (adv) begin
      v7_q <= v6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v6_q) begin
      cmp7_q <= cmp6;
      cnt7_q <= cnt6;
      bnd7_q <= bnd6_q;
      thn7_q <= thn6_q;
    end
  end

  assign out_valid_o = v7_q;
  assign out_cnt_o   = cnt7_q;
  assign out_smp_o   = cmp7_q;
  assign out_bnd_o   = bnd7_q;
  assign out_theta_o = thn7_q;

  // Assertions
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && !out_ready_i && !kill) |=> (out_valid_o && $stable(
      {out_cnt_o, out_smp_o, out_bnd_o, out_theta_o}
  )))
  else $error("acg_acq_rd_iad: output word changed before it was taken");
`endif

endmodule
