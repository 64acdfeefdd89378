// acg_div_iter: fixed-point divider of iterative units, for starts at least II cycles apart.
// Function: the results of acg_div (radix 2 restoring, quo_o = trunc_toward_zero(num_i *
//   2^FRAC / den_i), signed Q_W saturation, den_i == 0 saturating with div_by_zero_o) from
//   UNITS = ceil((Q_W + 1) / II) iterative units instead of Q_W + 2 pipeline stages. A start
//   loads the next unit in turn (acg_div_prep: |num_i| split into the high part of N and its
//   quotient bits); the unit then produces one quotient bit a cycle for Q_W cycles, and the
//   shared output stage (acg_div_sat) applies sign and saturation. A unit is busy for Q_W + 1
//   cycles, so with starts at least II cycles apart the unit taken is always free again
//   (asserted). II >= Q_W + 1 gives a single unit for callers that start one division at a time.
// Latency: Q_W + 2 cycles from valid_i to valid_o, as acg_div; tag_i travels to tag_o.
// Handshakes: valid only (no back-pressure); at most one start per II cycles.
module acg_div_iter #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned Q_W   = 32,
    parameter int unsigned FRAC  = 16,
    parameter int unsigned II    = 8,
    parameter type         tag_t = logic
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Operands
    input  logic                    valid_i,
    input  logic signed [NUM_W-1:0] num_i,
    input  logic        [DEN_W-1:0] den_i,
    input  tag_t                    tag_i,
    // Result
    output logic                    valid_o,
    output logic signed [  Q_W-1:0] quo_o,
    output logic                    sat_o,
    output logic                    div_by_zero_o,
    output tag_t                    tag_o
);

  // N = |num| * 2^FRAC (acg_div_prep); its high part above the quotient bits must be below den
  // for no overflow.
  localparam int unsigned N_W = NUM_W + FRAC;
  localparam int unsigned HI_W = (N_W > Q_W) ? N_W - Q_W : 1;
  localparam int unsigned UNITS = (Q_W + II) / II;
  localparam int unsigned U_W = (UNITS > 1) ? $clog2(UNITS) : 1;
  // Step count of a unit: 0 idle, 1 .. Q_W quotient bit Q_W - k + 1 next, Q_W + 1 done.
  localparam int unsigned CNT_W = $clog2(Q_W + 2);
  localparam logic [CNT_W-1:0] CNT_DONE = CNT_W'(Q_W + 1);

  if ((NUM_W < 2) || (DEN_W < 1) || (Q_W < 2) || (II < 1)) begin : g_param_check
    $error("acg_div_iter: need NUM_W >= 2, DEN_W >= 1, Q_W >= 2, II >= 1");
  end
  // The unit's remainder register holds the whole high part (overflow compare at step 1).
  if (HI_W > DEN_W) begin : g_hi_check
    $error("acg_div_iter: the high part of N must fit DEN_W bits");
  end

  typedef logic [DEN_W-1:0] rem_t;
  typedef logic [Q_W-1:0] qbits_t;

  // ------------------------------------------------------------------------------------------
  // Start: magnitude and split of N (combinational on the operands, as stage 1 of acg_div).
  // ------------------------------------------------------------------------------------------
  logic   [HI_W-1:0] n_hi;
  qbits_t            n_lo;
  logic              n_neg;
  logic              n_dz;

  acg_div_prep #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .Q_W  (Q_W),
      .FRAC (FRAC)
  ) u_prep (
      .num_i (num_i),
      .den_i (den_i),
      .n_hi_o(n_hi),
      .n_lo_o(n_lo),
      .neg_o (n_neg),
      .dz_o  (n_dz)
  );

  // Unit taken by the next start (in turn).
  logic [U_W-1:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else if (valid_i) begin
      sel_q <= (sel_q == U_W'(UNITS - 1)) ? '0 : sel_q + 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Units: r' = {r, next bit of N}; if r' >= den: bit = 1, r = r' - den; else bit = 0,
  // r = r'. rq holds the bits of N still to be shifted in (upper part) and the quotient bits
  // already produced (lower part); it shifts left by one each step.
  // ------------------------------------------------------------------------------------------
  logic   [CNT_W-1:0] cnt_q[UNITS];
  rem_t               rem_q[UNITS];
  qbits_t             rq_q [UNITS];
  rem_t               den_q[UNITS];
  logic               neg_q[UNITS];
  logic               dz_q [UNITS];
  logic               ovf_q[UNITS];
  tag_t               tag_q[UNITS];
  logic   [UNITS-1:0] load;
  logic   [UNITS-1:0] done;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    logic [DEN_W:0] trial;
    logic [DEN_W:0] diff;
    logic           bit_q;
    logic           step;

    assign load[u] = valid_i && (sel_q == U_W'(u));
    assign done[u] = (cnt_q[u] == CNT_DONE);
    assign step    = (cnt_q[u] != '0) && !done[u];
    assign trial   = {rem_q[u], rq_q[u][Q_W-1]};
    assign diff    = trial - {1'b0, den_q[u]};
    // No borrow: trial >= den.
    assign bit_q   = ~diff[DEN_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[u] <= '0;
      end else if (load[u]) begin
        cnt_q[u] <= CNT_W'(1);
      end else if (done[u]) begin
        cnt_q[u] <= '0;
      end else if (step) begin
        cnt_q[u] <= cnt_q[u] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load[u]) begin
        rem_q[u] <= rem_t'(n_hi);
        rq_q[u]  <= n_lo;
        den_q[u] <= den_i;
        neg_q[u] <= n_neg;
        dz_q[u]  <= n_dz;
        tag_q[u] <= tag_i;
      end else if (step) begin
        rem_q[u] <= bit_q ? diff[DEN_W-1:0] : trial[DEN_W-1:0];
        rq_q[u]  <= {rq_q[u][Q_W-2:0], bit_q};
      end
    end

    // The overflow compare of the high part with den, beside the first quotient bit.
    always_ff @(posedge clk_i) begin
      if (step && (cnt_q[u] == CNT_W'(1))) begin
        ovf_q[u] <= (rem_q[u] >= den_q[u]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Output stage: the finishing unit's quotient (one unit at most, asserted), sign and
  // saturation.
  // ------------------------------------------------------------------------------------------
  qbits_t                mag;
  logic                  f_neg;
  logic                  f_dz;
  logic                  f_ovf;
  tag_t                  f_tag;
  logic                  saturate;
  logic signed [Q_W-1:0] quo_next;

  always_comb begin
    mag   = '0;
    f_neg = 1'b0;
    f_dz  = 1'b0;
    f_ovf = 1'b0;
    f_tag = tag_t'(0);
    for (int u = 0; u < UNITS; u++) begin
      if (done[u]) begin
        mag |= rq_q[u];
        f_neg |= neg_q[u];
        f_dz |= dz_q[u];
        f_ovf |= ovf_q[u];
        f_tag = tag_t'(f_tag | tag_q[u]);
      end
    end
  end

  acg_div_sat #(
      .Q_W(Q_W)
  ) u_sat (
      .mag_i(mag),
      .neg_i(f_neg),
      .dz_i (f_dz),
      .ovf_i(f_ovf),
      .quo_o(quo_next),
      .sat_o(saturate)
  );

  logic                  out_valid_q;
  logic signed [Q_W-1:0] out_quo_q;
  logic                  out_sat_q;
  logic                  out_dz_q;
  tag_t                  out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= |done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|done) begin
      out_quo_q <= quo_next;
      out_sat_q <= saturate;
      out_dz_q  <= f_dz;
      out_tag_q <= f_tag;
    end
  end

  assign valid_o       = out_valid_q;
  assign quo_o         = out_quo_q;
  assign sat_o         = out_sat_q;
  assign div_by_zero_o = out_dz_q;
  assign tag_o         = out_tag_q;

  // Assertions
`ifndef SYNTHESIS
  // The unit taken by a start is idle or finishing in this cycle.
  a_unit_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> ((cnt_q[sel_q] == '0) || (cnt_q[sel_q] == CNT_DONE)))
  else $error("acg_div_iter: start while its unit is busy (starts closer than II cycles)");

  // One unit finishes at a time (starts are at least one cycle apart).
  a_one_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done))
  else $error("acg_div_iter: more than one unit finishing");

  a_zero_den_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o && div_by_zero_o) |-> sat_o)
  else $error("acg_div_iter: divide by zero without saturation");
`endif

endmodule
