// acg_acq_peak_sum: noise sums of the acquisition search (formats chapter, Acquisition engine:
//   peak list and noise): SUM (64 bits) and CNT of the MAG values of the valid cells.
// Function: takes the scan's presented half (S / 2 sections of B cells) and, for each half
//   used, adds its valid cells: pairs of bins (stage 0, from the read port), the sections
//   (stage 1), the half (stage 2), then SUM as two 32-bit halves and CNT (stage 3); the low
//   half's carry joins the high half one cycle later.
// Latency: a used half is in SUM and CNT 4 cycles later, its carry 5; busy_o until then.
// Handshakes: load_i (a half is presented: the stage-0 registers take it, so their enable is
//   a flop), used_i (that half is used in this cycle); clr_i clears SUM and CNT.
module acg_acq_peak_sum #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S    = CFG.acq_sections,
    localparam int unsigned       B    = CFG.acq_bins,
    localparam int unsigned       HS   = S / 2,
    localparam int unsigned       NC_W = acg_acq_pkg::NC_W
) (
    // Clock and reset
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Control
    input  logic                           clr_i,
    input  logic                           abort_i,
    // Presented half from the scan
    input  logic                           load_i,
    input  logic                           used_i,
    input  logic [HS-1:0][B-1:0][NC_W-1:0] mag_i,
    input  logic [HS-1:0]                  lv_i,
    // Results
    output logic [  63:0]                  sum_o,
    output logic [  31:0]                  cnt_o,
    output logic                           busy_o
);

  localparam int unsigned LOG2B = $clog2(B);
  localparam int unsigned HB = B / 2;  // bin pairs of a section
  localparam int unsigned PSUM_W = NC_W + 1;  // sum of two cells
  localparam int unsigned SSUM_W = NC_W + LOG2B;  // sum of a section's B cells
  localparam int unsigned HSUM_W = SSUM_W + $clog2(HS) + 1;  // sum of a half's sections
  localparam int unsigned HCNT_W = LOG2B + $clog2(HS) + 1;  // valid cells of a half

  if (!acg_pkg::cfg_ok(CFG) || (B < 4) || (HSUM_W > 64)) begin : g_cfg_check
    $error("acg_acq_peak_sum: invalid configuration");
  end

  logic [    HS-1:0][    HB-1:0][PSUM_W-1:0] psum_q;
  logic [    HS-1:0]                         p_lv_q;
  logic                                      s0_v_q;
  logic [    HS-1:0][SSUM_W-1:0]             ssum_q;
  logic [    HS-1:0]                         s_lv_q;
  logic                                      s1_v_q;
  logic [HSUM_W-1:0]                         hsum_q;
  logic [HCNT_W-1:0]                         hcnt_q;
  logic                                      s2_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_v_q <= 1'b0;
      s1_v_q <= 1'b0;
      s2_v_q <= 1'b0;
    end else begin
      s0_v_q <= used_i && !abort_i;
      s1_v_q <= s0_v_q && !abort_i;
      s2_v_q <= s1_v_q && !abort_i;
    end
  end

  // Stage 0 from the read port: one adder between the port and a register.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int s = 0; s < HS; s++) begin
        for (int k = 0; k < HB; k++) begin
          psum_q[s][k] <= PSUM_W'(mag_i[s][2*k]) + PSUM_W'(mag_i[s][2*k+1]);
        end
      end
      p_lv_q <= lv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_v_q) begin
      for (int s = 0; s < HS; s++) begin
        logic [SSUM_W-1:0] a;
        a = '0;
        for (int k = 0; k < HB; k++) begin
          a += SSUM_W'(psum_q[s][k]);
        end
        ssum_q[s] <= p_lv_q[s] ? a : '0;
      end
      s_lv_q <= p_lv_q;
    end
    if (s1_v_q) begin
      logic [HSUM_W-1:0] a;
      logic [HCNT_W-1:0] c;
      a = '0;
      c = '0;
      for (int s = 0; s < HS; s++) begin
        a += HSUM_W'(ssum_q[s]);
        c += HCNT_W'(s_lv_q[s]);
      end
      hsum_q <= a;
      hcnt_q <= c << LOG2B;
    end
  end

  // Job SUM (64 bits) as two 32-bit halves: the low half's carry joins the high half one
  // cycle later; busy_o covers it.
  logic [31:0] sum_lo_q;
  logic [31:0] sum_hi_q;
  logic        sum_cy_q;
  logic [31:0] cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      sum_cy_q <= 1'b0;
      cnt_q    <= '0;
    end else if (clr_i) begin
      sum_lo_q <= '0;
      sum_hi_q <= '0;
      sum_cy_q <= 1'b0;
      cnt_q    <= '0;
    end else begin
      logic [32:0] lo;
      lo = {1'b0, sum_lo_q} + (s2_v_q ? 33'(hsum_q[31:0]) : 33'd0);
      sum_lo_q <= lo[31:0];
      sum_cy_q <= lo[32];
      sum_hi_q <= sum_hi_q + (s2_v_q ? 32'(hsum_q[HSUM_W-1:32]) : 32'd0) + 32'(sum_cy_q);
      if (s2_v_q) begin
        cnt_q <= cnt_q + 32'(hcnt_q);
      end
    end
  end

  assign sum_o  = {sum_hi_q, sum_lo_q};
  assign cnt_o  = cnt_q;
  assign busy_o = s0_v_q || s1_v_q || s2_v_q || sum_cy_q;

  // Assertions
`ifndef SYNTHESIS
  a_used_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_i |-> load_i)
  else $error("acg_acq_peak_sum: half used without being presented");

  a_cnt_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_v_q |-> (32'(hcnt_q) <= HS * B))
  else $error("acg_acq_peak_sum: more valid cells than a half holds");
`endif

endmodule
