// acg_acq_pi_sec: one section of the post-integrator (acg_acq_pi): its parity and pass-buffer
//   banks and its read-modify-write pipeline.
// Function: for each beat the B cells of the word read in c0 are updated in c1 .. c4 and
//   written in c5: CI = ssat_16((first block ? 0 : CI) + RI), CQ likewise; at the last block
//   of a coherent interval A = mx + (mn >> 2) + (mn >> 3) of |CI| and |CQ|, NC = usat_32((first
//   interval ? 0 : NC) + A). The bank requests, write enables and addresses come from
//   acg_acq_pi (shared by all sections); srch_word_o is the search read data of the bank of
//   the last search read.
// Latency: rotated values registered with pi_valid_i and aligned with the read data of c1;
//   clamp flags one cycle after their stage (c2 coherent, c5 non-coherent).
// Handshakes: none (valid flags of the stages from acg_acq_pi).
module acg_acq_pi_sec #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam bit                SPLIT  = acg_acq_pkg::split_pbuf(CFG),
    localparam int unsigned       NBANK  = SPLIT ? 4 : 2,
    localparam int unsigned       BANK_W = SPLIT ? 2 : 1,
    localparam int unsigned       WORDS  = SPLIT ? (N / 2) : N,
    localparam int unsigned       AW     = $clog2(WORDS),
    localparam int unsigned       R_W    = acg_acq_pkg::R_W,
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W
) (
    // Clock and reset
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Rotated values of the section (with the post-integrator beat)
    input  logic                                          pi_valid_i,
    input  logic signed [     B-1:0][       1:0][R_W-1:0] pi_r_i,
    // Stage control: c0 read, c1 read data, c2 .. c4 compute
    input  logic                                          c0_valid_i,
    input  logic                                          c1_valid_i,
    input  logic        [BANK_W-1:0]                      c1_bank_i,
    input  logic                                          c1_coh_first_i,
    input  logic                                          c1_nc_first_i,
    input  logic                                          c2_valid_i,
    input  logic                                          c3_valid_i,
    input  logic                                          c4_valid_i,
    input  logic                                          c4_coh_last_i,
    // Bank requests (read in c0, write in c5, search reads)
    input  logic        [ NBANK-1:0]                      bank_req_i,
    input  logic        [ NBANK-1:0]                      bank_we_i,
    input  logic        [ NBANK-1:0][    AW-1:0]          bank_addr_i,
    // Search read data
    input  logic        [BANK_W-1:0]                      srch_bank_i,
    output logic        [     B-1:0][CELL_W-1:0]          srch_word_o,
    // Clamp flags of the beats at c2 and c5
    output logic                                          sat2_o,
    output logic                                          nc_sat5_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned WORD_W = B * CELL_W;
  localparam int unsigned ABS_W = COH_W - 1;  // |CI| of a symmetric 16-bit value
  localparam logic signed [COH_W:0] COH_MAX = (COH_W + 1)'((1 << (COH_W - 1)) - 1);
  localparam logic signed [COH_W:0] COH_MIN = -COH_MAX;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_pi_sec: invalid configuration");
  end

  typedef struct packed {
    logic [NC_W-1:0]         nc;
    logic signed [COH_W-1:0] cq;
    logic signed [COH_W-1:0] ci;
  } cell_t;

  logic                                         sat2_q;
  logic                                         nc_sat5_q;

  logic        [NBANK-1:0][WORD_W-1:0]          rdata;
  cell_t       [    B-1:0]                      wword;  // word written in c5
  cell_t       [    B-1:0]                      rword;  // read data of the c1 beat

  // Stage registers (datapath: enabled by the beat, not reset)
  logic signed [    B-1:0][       1:0][R_W-1:0] r0_q;
  logic signed [    B-1:0][       1:0][R_W-1:0] r1_q;
  logic signed [    B-1:0][ COH_W-1:0]          ci2_q;
  logic signed [    B-1:0][ COH_W-1:0]          cq2_q;
  logic        [    B-1:0][  NC_W-1:0]          nc2_q;
  logic signed [    B-1:0][ COH_W-1:0]          ci3_q;
  logic signed [    B-1:0][ COH_W-1:0]          cq3_q;
  logic        [    B-1:0][  NC_W-1:0]          nc3_q;
  logic        [    B-1:0][ ABS_W-1:0]          mx3_q;
  logic        [    B-1:0][ ABS_W-1:0]          mn3_q;
  logic signed [    B-1:0][ COH_W-1:0]          ci4_q;
  logic signed [    B-1:0][ COH_W-1:0]          cq4_q;
  logic        [    B-1:0][  NC_W-1:0]          nc4_q;
  logic        [    B-1:0][ AMP_W-1:0]          a4_q;
  cell_t       [    B-1:0]                      w5_q;

  // Stage combinational values
  logic signed [    B-1:0][ COH_W-1:0]          ci2_d;
  logic signed [    B-1:0][ COH_W-1:0]          cq2_d;
  logic        [    B-1:0][  NC_W-1:0]          nc2_d;
  logic                                         sat2_d;
  logic        [    B-1:0][ ABS_W-1:0]          mx3_d;
  logic        [    B-1:0][ ABS_W-1:0]          mn3_d;
  logic        [    B-1:0][ AMP_W-1:0]          a4_d;
  cell_t       [    B-1:0]                      w5_d;
  logic                                         nc_sat5_d;

  for (genvar k = 0; k < NBANK; k++) begin : g_bank
    acg_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req_i[k]),
        .we_i   (bank_we_i[k]),
        .addr_i (bank_addr_i[k]),
        .wdata_i(wword),
        .rdata_o(rdata[k])
    );
  end

  assign rword = rdata[c1_bank_i];
  assign wword = w5_q;

  always_comb begin
    for (int b = 0; b < B; b++) begin
      srch_word_o[b] = rdata[srch_bank_i][b*CELL_W+:CELL_W];
    end
  end

  // Input register of the rotated values, then aligned with the read data.
  always_ff @(posedge clk_i) begin
    if (pi_valid_i) begin
      r0_q <= pi_r_i;
    end
    if (c0_valid_i) begin
      r1_q <= r0_q;
    end
  end

  // Stage c1 -> c2: coherent sums with symmetric saturation; the old CI, CQ count as 0 at
  // the first block of an interval and the old NC as 0 in the pass's first interval.
  always_comb begin
    logic signed [COH_W:0] base_i;
    logic signed [COH_W:0] base_q;
    logic signed [COH_W:0] sum_i;
    logic signed [COH_W:0] sum_q;
    sat2_d = 1'b0;
    for (int b = 0; b < B; b++) begin
      base_i = c1_coh_first_i ? '0 : (COH_W + 1)'(rword[b].ci);
      base_q = c1_coh_first_i ? '0 : (COH_W + 1)'(rword[b].cq);
      sum_i  = base_i + (COH_W + 1)'($signed(r1_q[b][0]));
      sum_q  = base_q + (COH_W + 1)'($signed(r1_q[b][1]));
      if (sum_i > COH_MAX) begin
        sum_i  = COH_MAX;
        sat2_d = 1'b1;
      end else if (sum_i < COH_MIN) begin
        sum_i  = COH_MIN;
        sat2_d = 1'b1;
      end
      if (sum_q > COH_MAX) begin
        sum_q  = COH_MAX;
        sat2_d = 1'b1;
      end else if (sum_q < COH_MIN) begin
        sum_q  = COH_MIN;
        sat2_d = 1'b1;
      end
      ci2_d[b] = sum_i[COH_W-1:0];
      cq2_d[b] = sum_q[COH_W-1:0];
      nc2_d[b] = c1_nc_first_i ? '0 : rword[b].nc;
    end
  end

  // Stage c2 -> c3: magnitudes, larger and smaller.
  always_comb begin
    logic signed [COH_W-1:0] vi;
    logic signed [COH_W-1:0] vq;
    logic        [ABS_W-1:0] ai;
    logic        [ABS_W-1:0] aq;
    for (int b = 0; b < B; b++) begin
      vi       = ci2_q[b];
      vq       = cq2_q[b];
      ai       = ABS_W'((vi < 0) ? -vi : vi);
      aq       = ABS_W'((vq < 0) ? -vq : vq);
      mx3_d[b] = (ai >= aq) ? ai : aq;
      mn3_d[b] = (ai >= aq) ? aq : ai;
    end
  end

  // Stage c3 -> c4: amplitude A = mx + (mn >> 2) + (mn >> 3).
  always_comb begin
    for (int b = 0; b < B; b++) begin
      a4_d[b] = AMP_W'(mx3_q[b]) + AMP_W'(mn3_q[b] >> 2) + AMP_W'(mn3_q[b] >> 3);
    end
  end

  // Stage c4 -> c5: non-coherent sum at the interval's last block, unsigned saturation.
  always_comb begin
    logic [NC_W:0] sum;
    nc_sat5_d = 1'b0;
    for (int b = 0; b < B; b++) begin
      sum        = (NC_W + 1)'(nc4_q[b]) + (NC_W + 1)'(a4_q[b]);
      w5_d[b].ci = ci4_q[b];
      w5_d[b].cq = cq4_q[b];
      w5_d[b].nc = nc4_q[b];
      if (c4_coh_last_i) begin
        if (sum[NC_W]) begin
          w5_d[b].nc = '1;
          nc_sat5_d  = 1'b1;
        end else begin
          w5_d[b].nc = sum[NC_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_i) begin
      ci2_q <= ci2_d;
      cq2_q <= cq2_d;
      nc2_q <= nc2_d;
    end
    if (c2_valid_i) begin
      ci3_q <= ci2_q;
      cq3_q <= cq2_q;
      nc3_q <= nc2_q;
      mx3_q <= mx3_d;
      mn3_q <= mn3_d;
    end
    if (c3_valid_i) begin
      ci4_q <= ci3_q;
      cq4_q <= cq3_q;
      nc4_q <= nc3_q;
      a4_q  <= a4_d;
    end
    if (c4_valid_i) begin
      w5_q <= w5_d;
    end
  end

  // Clamp flags of the beat, registered with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat2_q    <= 1'b0;
      nc_sat5_q <= 1'b0;
    end else begin
      sat2_q    <= c1_valid_i && sat2_d;
      nc_sat5_q <= c4_valid_i && nc_sat5_d;
    end
  end

  assign sat2_o    = sat2_q;
  assign nc_sat5_o = nc_sat5_q;

  // Assertions
`ifndef SYNTHESIS
  a_we_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_we_i & ~bank_req_i) == '0)
  else $error("acg_acq_pi_sec: bank write without a request");

  a_stage_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pi_valid_i, c0_valid_i, c1_valid_i, c2_valid_i, c3_valid_i, c4_valid_i, bank_req_i}
  ))
  else $error("acg_acq_pi_sec: unknown stage valid or bank request");
`endif

endmodule
