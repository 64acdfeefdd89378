// acg_div: pipelined fixed-point divider, radix 2 restoring, one result a cycle.
// Function: quo_o = trunc_toward_zero(num_i * 2^FRAC / den_i) for signed num_i (NUM_W) and
//   unsigned den_i (DEN_W), saturated to the signed Q_W range [-2^(Q_W-1), 2^(Q_W-1) - 1];
//   sat_o marks a saturated result. den_i == 0 gives the saturated value of num_i's sign
//   (2^(Q_W-1) - 1 for num_i >= 0, -2^(Q_W-1) for num_i < 0) with div_by_zero_o and sat_o.
// Algorithm: N = |num_i| * 2^FRAC; the quotient magnitude has Q_W bits unless
//   (N >> Q_W) >= den_i (overflow, saturate). Stage 1 takes |num_i|, stages 2 .. Q_W + 1
//   each produce one quotient bit (shift in the next bit of N, compare with den_i, subtract),
//   the overflow compare runs beside stage 2, and stage Q_W + 2 applies sign and saturation.
// Latency: Q_W + 2 cycles from valid_i to valid_o; one input every cycle.
// Handshakes: valid only (no back-pressure); tag_i travels with its operands to tag_o.
module acg_div #(
    parameter int unsigned NUM_W = 32,
    parameter int unsigned DEN_W = 32,
    parameter int unsigned Q_W   = 32,
    parameter int unsigned FRAC  = 16,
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

  // N = |num| * 2^FRAC (acg_div_prep); its high part above the quotient bits must be below
  // den for no overflow.
  localparam int unsigned N_W = NUM_W + FRAC;
  localparam int unsigned HI_W = (N_W > Q_W) ? N_W - Q_W : 1;
  localparam int unsigned CMP_W = ((HI_W > DEN_W) ? HI_W : DEN_W) + 1;

  if ((NUM_W < 2) || (DEN_W < 1) || (Q_W < 2)) begin : g_param_check
    $error("acg_div: need NUM_W >= 2, DEN_W >= 1, Q_W >= 2");
  end

  typedef logic [DEN_W-1:0] rem_t;
  typedef logic [Q_W-1:0] qbits_t;

  // ------------------------------------------------------------------------------------------
  // Stage 1: magnitude, sign, divide-by-zero; split N into its high part and quotient bits.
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

  logic              s1_valid_q;
  logic   [HI_W-1:0] s1_hi_q;
  qbits_t            s1_lo_q;
  rem_t              s1_den_q;
  logic              s1_neg_q;
  logic              s1_dz_q;
  tag_t              s1_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_hi_q  <= n_hi;
      s1_lo_q  <= n_lo;
      s1_den_q <= den_i;
      s1_neg_q <= n_neg;
      s1_dz_q  <= n_dz;
      s1_tag_q <= tag_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stages 2 .. Q_W + 1: quotient bit Q_W - k at stage k + 1 (k = 1 .. Q_W).
  //   r' = {r, next bit of N}; if r' >= den: bit = 1, r = r' - den; else bit = 0, r = r'.
  // rq_q holds the bits of N still to be shifted in (upper part) and the quotient bits
  // already produced (lower part); it shifts left by one each stage.
  // The partial remainder r stays below den, so DEN_W bits hold it (r' needs DEN_W + 1).
  // ------------------------------------------------------------------------------------------
  logic               valid_q     [Q_W+1];
  rem_t               rem_q       [Q_W+1];
  qbits_t             rq_q        [Q_W+1];
  rem_t               den_q       [Q_W+1];
  logic               neg_q       [Q_W+1];
  logic               dz_q        [Q_W+1];
  logic               ovf_q       [Q_W+1];
  tag_t               tag_q       [Q_W+1];

  // Index 0 is stage 1's output; the overflow compare of the high part with den is made
  // beside the first quotient bit.
  logic   [CMP_W-1:0] ovf_hi_ext;
  logic   [CMP_W-1:0] ovf_den_ext;

  assign ovf_hi_ext  = CMP_W'(s1_hi_q);
  assign ovf_den_ext = CMP_W'(s1_den_q);

  always_comb begin
    valid_q[0] = s1_valid_q;
    rem_q[0]   = rem_t'(s1_hi_q);
    rq_q[0]    = s1_lo_q;
    den_q[0]   = s1_den_q;
    neg_q[0]   = s1_neg_q;
    dz_q[0]    = s1_dz_q;
    ovf_q[0]   = (ovf_hi_ext >= ovf_den_ext);
    tag_q[0]   = s1_tag_q;
  end

  for (genvar k = 1; k <= Q_W; k++) begin : g_stage
    logic [DEN_W:0] trial;
    logic [DEN_W:0] diff;
    logic           bit_q;
    rem_t           rem_next;

    assign trial    = {rem_q[k-1], rq_q[k-1][Q_W-1]};
    assign diff     = trial - {1'b0, den_q[k-1]};
    // No borrow: trial >= den.
    assign bit_q    = ~diff[DEN_W];
    assign rem_next = bit_q ? diff[DEN_W-1:0] : trial[DEN_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[k] <= 1'b0;
      end else begin
        valid_q[k] <= valid_q[k-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[k-1]) begin
        rem_q[k] <= rem_next;
        rq_q[k]  <= {rq_q[k-1][Q_W-2:0], bit_q};
        den_q[k] <= den_q[k-1];
        neg_q[k] <= neg_q[k-1];
        dz_q[k]  <= dz_q[k-1];
        ovf_q[k] <= ovf_q[k-1];
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage Q_W + 2: sign and saturation (acg_div_sat).
  // ------------------------------------------------------------------------------------------
  logic                  saturate;
  logic signed [Q_W-1:0] quo_next;

  acg_div_sat #(
      .Q_W(Q_W)
  ) u_sat (
      .mag_i(rq_q[Q_W]),
      .neg_i(neg_q[Q_W]),
      .dz_i (dz_q[Q_W]),
      .ovf_i(ovf_q[Q_W]),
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
      out_valid_q <= valid_q[Q_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[Q_W]) begin
      out_quo_q <= quo_next;
      out_sat_q <= saturate;
      out_dz_q  <= dz_q[Q_W];
      out_tag_q <= tag_q[Q_W];
    end
  end

  assign valid_o       = out_valid_q;
  assign quo_o         = out_quo_q;
  assign sat_o         = out_sat_q;
  assign div_by_zero_o = out_dz_q;
  assign tag_o         = out_tag_q;

  // Assertions
`ifndef SYNTHESIS
  // Without overflow the partial remainder entering the quotient stages is below den.
  a_rem_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s1_valid_q && !ovf_q[0] && !s1_dz_q) |-> (rem_q[0] < s1_den_q))
  else $error("acg_div: initial remainder not below the denominator");

  a_zero_den_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_o && div_by_zero_o) |-> sat_o)
  else $error("acg_div: divide by zero without saturation");
`endif

endmodule
