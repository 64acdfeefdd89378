// acg_acq_bin: Doppler bin mixer bank of the group correlator.
// Function: per block, the bin phases th = (beta * theta1) mod 2^32 for beta = b - B/2
//   (b = 0 .. B - 1; small constant multiples by shift and add), the table index
//   e = th >> 26 and the COS[e], SIN[e] values of the shared 64-entry table. Per cycle, every
//   section's partial correlation P is rotated for every bin (formats chapter, section
//   Acquisition engine): RI = rhu(PI COS + PQ SIN, 7), RQ = rhu(PQ COS - PI SIN, 7), four
//   multiplies of a P_W-bit by an 8-bit value per rotation, S x B rotations a cycle (one
//   acg_acq_rot per section).
// Latency: th_load_i in cycle T loads theta1: e registered at the end of T, the table values
//   at the end of T + 1, used by the partial correlations from T + 2 on (the sections'
//   latency, so th_load_i is the block's first computing cycle). p_valid_i in cycle C: the
//   products registered at the end of C, r_o registered at the end of C + 1 (valid in C + 2).
// Handshakes: none.
module acg_acq_bin #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S   = CFG.acq_sections,
    localparam int unsigned       B   = CFG.acq_bins,
    localparam int unsigned       P_W = acg_acq_pkg::ZQ_W + $clog2(CFG.acq_taps),
    localparam int unsigned       R_W = acg_acq_pkg::R_W
) (
    // Clock and reset
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Block phase theta1 (unit 2^-32 turn per input sample offset)
    input  logic                                                      th_load_i,
    input  logic        [acg_pkg::NCO_W-1:0]                          th_i,
    // Partial correlations of the cycle ([s][0] I, [s][1] Q)
    input  logic                                                      p_valid_i,
    input  logic signed [             S-1:0][  1:0][P_W-1:0]          p_i,
    // Rotated values ([s][b][0] I, [s][b][1] Q)
    output logic signed [             S-1:0][B-1:0][    1:0][R_W-1:0] r_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || !acg_pkg::is_pow2(B) || (B < 4) || (B > 8)) begin : g_cfg_check
    $error("acg_acq_bin: invalid configuration (bins a power of two, 4 .. 8)");
  end

  localparam int unsigned K_W = 6;  // table index
  localparam int unsigned TAB_W = 8;  // table value

  // beta * x mod 2^32 for a constant beta (|beta| <= 4, B <= 8): one adder, subtractor or
  // negation, so the bin phase takes one carry chain.
  function automatic logic [NCO_W-1:0] mul_beta(logic [NCO_W-1:0] x, int beta);
    unique case (beta)
      -4:      return '0 - (x << 2);
      -3:      return x - (x << 2);
      -2:      return '0 - (x << 1);
      -1:      return '0 - x;
      1:       return x;
      2:       return x << 1;
      3:       return (x << 1) + x;
      default: return '0;
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bin phases and table values, once per block
  // ------------------------------------------------------------------------------------------
  logic                           tab_load_q;
  logic        [B-1:0][  K_W-1:0] e_q;
  logic signed [B-1:0][TAB_W-1:0] cos_q;
  logic signed [B-1:0][TAB_W-1:0] sin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tab_load_q <= 1'b0;
    end else begin
      tab_load_q <= th_load_i;
    end
  end

  for (genvar b = 0; b < B; b++) begin : g_phase
    localparam int BETA = b - int'(B / 2);

    always_ff @(posedge clk_i) begin
      if (th_load_i) begin
        e_q[b] <= K_W'(mul_beta(th_i, BETA) >> (NCO_W - K_W));
      end
      if (tab_load_q) begin
        cos_q[b] <= cos_tab64(e_q[b]);
        sin_q[b] <= cos_tab64(e_q[b] + K_W'(48));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Rotations: products (stage 1), sums and rounding (stage 2)
  // ------------------------------------------------------------------------------------------
  logic prod_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= p_valid_i;
    end
  end

  for (genvar s = 0; s < S; s++) begin : g_sec
    acg_acq_rot #(
        .CFG(CFG)
    ) u_rot (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cos_i       (cos_q),
        .sin_i       (sin_q),
        .p_valid_i   (p_valid_i),
        .prod_valid_i(prod_valid_q),
        .p_i         (p_i[s]),
        .r_o         (r_o[s])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  // A block's table values are loaded one cycle after its phase and never while the phase
  // register changes (a block lasts at least 16 cycles).
  a_load_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) th_load_i |=> !th_load_i)
  else $error("acg_acq_bin: theta1 loaded in consecutive cycles");

  a_p_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_i |-> !$isunknown(p_i))
  else $error("acg_acq_bin: partial correlation unknown");
`endif

endmodule
