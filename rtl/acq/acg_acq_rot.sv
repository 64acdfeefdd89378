// acg_acq_rot: Doppler bin rotations of one section's partial correlation (bin mixer bank).
// Function: rotates the section's partial correlation P for every bin b with the bin's table
//   values COS[e_b], SIN[e_b] (formats chapter, section Acquisition engine):
//   RI = rhu(PI COS + PQ SIN, 7), RQ = rhu(PQ COS - PI SIN, 7); four multiplies of a P_W-bit
//   by an 8-bit value per bin.
// Latency: p_valid_i in cycle C: the products registered at the end of C, r_o registered at
//   the end of C + 1 (valid in C + 2). cos_i and sin_i are held while a block computes.
// Handshakes: none.
module acg_acq_rot #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       B     = CFG.acq_bins,
    localparam int unsigned       P_W   = acg_acq_pkg::ZQ_W + $clog2(CFG.acq_taps),
    localparam int unsigned       R_W   = acg_acq_pkg::R_W,
    localparam int unsigned       TAB_W = 8
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Bin table values of the block
    input  logic signed [B-1:0][TAB_W-1:0]          cos_i,
    input  logic signed [B-1:0][TAB_W-1:0]          sin_i,
    // Partial correlation of the cycle ([0] I, [1] Q) and the products' valid
    input  logic                                    p_valid_i,
    input  logic                                    prod_valid_i,
    input  logic signed [  1:0][  P_W-1:0]          p_i,
    // Rotated values ([b][0] I, [b][1] Q)
    output logic signed [B-1:0][      1:0][R_W-1:0] r_o
);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_rot: invalid configuration");
  end

  localparam int unsigned M_W = P_W + TAB_W;  // one product
  localparam int unsigned SUM_W = M_W + 1;  // sum of two products
  localparam logic signed [SUM_W-1:0] RHU7 = SUM_W'(64);  // rounding constant of rhu(., 7)

  // The arithmetic sits in the register blocks, so the simulator evaluates it once per clock
  // edge; the logic is the same.
  for (genvar b = 0; b < B; b++) begin : g_bin
    logic signed [3:0][M_W-1:0] prod_q;  // [0] PI COS, [1] PQ SIN, [2] PQ COS, [3] PI SIN
    logic signed [1:0][R_W-1:0] r_q;

    always_ff @(posedge clk_i) begin
      if (p_valid_i) begin
        prod_q[0] <= M_W'($signed(p_i[0])) * M_W'($signed(cos_i[b]));
        prod_q[1] <= M_W'($signed(p_i[1])) * M_W'($signed(sin_i[b]));
        prod_q[2] <= M_W'($signed(p_i[1])) * M_W'($signed(cos_i[b]));
        prod_q[3] <= M_W'($signed(p_i[0])) * M_W'($signed(sin_i[b]));
      end
    end

    always_ff @(posedge clk_i) begin
      logic signed [SUM_W-1:0] mi;
      logic signed [SUM_W-1:0] mq;
      if (prod_valid_i) begin
        mi = SUM_W'($signed(prod_q[0])) + SUM_W'($signed(prod_q[1])) + RHU7;
        mq = SUM_W'($signed(prod_q[2])) - SUM_W'($signed(prod_q[3])) + RHU7;
        r_q[0] <= R_W'(mi >>> 7);
        r_q[1] <= R_W'(mq >>> 7);
      end
    end

    assign r_o[b] = r_q;
  end

  // Assertions
`ifndef SYNTHESIS
  a_p_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_i |-> !$isunknown(p_i))
  else $error("acg_acq_rot: partial correlation unknown");
`endif

endmodule
