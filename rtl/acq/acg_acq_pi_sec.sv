// acg_acq_pi_sec: one section of the post-integrator (acg_acq_pi): its parity and pass-buffer
//   banks, its read-modify-write pipeline and its own copy of the beat control.
// Function: the beat (phase j, buffer, flags) is registered in the section (c0) and follows
//   the section's own stage registers, from which its bank requests, addresses and enables
//   come, so no shared register drives the section's macros. The B cells of the word read in
//   c0 are updated in c1 .. c4 and written in c5: CI = ssat_16((first block ? 0 : CI) + RI),
//   CQ likewise; at the last block of a coherent interval A = mx + (mn >> 2) + (mn >> 3) of
//   |CI| and |CQ|, NC = usat_32((first interval ? 0 : NC) + A). A search read request selects
//   its bank in the same cycle; srch_word_o is the read data of the bank srch_sel_* selects.
// Latency: read in c0 (the cycle after the beat), write 6 cycles after the beat; search read
//   data one cycle after srch_rd_i, held until that bank's next read; clamp flags one cycle
//   after their stage (c2 coherent, c5 non-coherent).
// Handshakes: pi_i valid only; the caller keeps search reads off the banks being computed.
// Synthesis: kept as its own hierarchy, so that the sections' stage registers, which have the
//   same inputs, are not merged into one register driving every section's macros.
(* keep_hierarchy *)
module acg_acq_pi_sec #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam int unsigned       J_W    = $clog2(N),
    localparam int unsigned       R_W    = acg_acq_pkg::R_W,
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Post-integrator beat and the section's rotated values ([b][0] I, [1] Q)
    input  acg_acq_pkg::acg_acq_pi_t                                pi_i,
    input  logic signed              [  B-1:0][       1:0][R_W-1:0] pi_r_i,
    // Search read request and read data
    input  logic                                                    srch_rd_i,
    input  logic                                                    srch_pbuf_i,
    input  logic                     [J_W-1:0]                      srch_j_i,
    input  logic                                                    srch_sel_pbuf_i,
    input  logic                                                    srch_sel_par_i,
    output logic                     [  B-1:0][CELL_W-1:0]          srch_word_o,
    // Clamp flags of the beats at c2 and c5
    output logic                                                    sat2_o,
    output logic                                                    nc_sat5_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam bit SPLIT = split_pbuf(CFG);
  localparam int unsigned NBANK = SPLIT ? 4 : 2;  // banks
  localparam int unsigned BANK_W = SPLIT ? 2 : 1;  // bank index {pass buffer, parity}
  localparam int unsigned WORDS = SPLIT ? (N / 2) : N;  // words per bank
  localparam int unsigned AW = $clog2(WORDS);
  localparam int unsigned WORD_W = B * CELL_W;
  localparam int unsigned ABS_W = COH_W - 1;  // |CI| of a symmetric 16-bit value
  localparam logic signed [COH_W:0] COH_MAX = (COH_W + 1)'((1 << (COH_W - 1)) - 1);
  localparam logic signed [COH_W:0] COH_MIN = -COH_MAX;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_pi_sec: invalid configuration");
  end

  // Beat control of a stage: valid, bank and word address of the beat's phase, flags.
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic [AW-1:0]     addr;
    logic              coh_first;
    logic              coh_last;
    logic              nc_first;
  } stg_t;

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

  // ------------------------------------------------------------------------------------------
  // Stage control of the section: c0 bank read, c1 read data, c2 .. c4 compute, c5 write.
  // Each stage register is the section's own, so the bank requests, addresses and the stage
  // enables below are driven inside the section (the beat and the search request are the
  // only inputs shared by the sections).
  // ------------------------------------------------------------------------------------------
  // Word address of phase pair jh = j >> 1: with split_pbuf jh, otherwise {pbuf, jh}.
  function automatic logic [AW-1:0] word_addr(logic pbuf, logic [J_W-2:0] jh);
    logic [J_W-1:0] a;
    a = {pbuf, jh};
    return AW'(SPLIT ? {1'b0, jh} : a);
  endfunction

  // Bank of a phase parity: with split_pbuf {pbuf, parity}, otherwise the parity.
  function automatic logic [BANK_W-1:0] bank_idx(logic pbuf, logic par);
    return SPLIT ? BANK_W'({pbuf, par}) : BANK_W'({pbuf && 1'b0, par});
  endfunction

  stg_t st_in;
  stg_t c0_q;
  stg_t c1_q;
  stg_t c2_q;
  stg_t c3_q;
  stg_t c4_q;
  stg_t c5_q;

  always_comb begin
    st_in.valid     = pi_i.valid;
    st_in.bank      = bank_idx(pi_i.pbuf, pi_i.j[0]);
    st_in.addr      = word_addr(pi_i.pbuf, pi_i.j[J_W-1:1]);
    st_in.coh_first = pi_i.coh_first;
    st_in.coh_last  = pi_i.coh_last;
    st_in.nc_first  = pi_i.nc_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_q <= '0;
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      c4_q <= '0;
      c5_q <= '0;
    end else begin
      c0_q <= st_in;
      c1_q <= c0_q;
      c2_q <= c1_q;
      c3_q <= c2_q;
      c4_q <= c3_q;
      c5_q <= c4_q;
    end
  end

  // The write stage needs the bank and address only (the flags of the later stages are
  // removed by synthesis); the last interval's flag is the shared control's.
  logic unused_stage_fields;
  assign unused_stage_fields = ^{c5_q.coh_first, c5_q.coh_last, c5_q.nc_first, pi_i.nc_last};

  // Bank requests: read in c0, write in c5, search reads (one access a bank and cycle).
  logic [NBANK-1:0]         rmw_rd;
  logic [NBANK-1:0]         rmw_wr;
  logic [NBANK-1:0]         srch_rd;
  logic [NBANK-1:0]         bank_req;
  logic [NBANK-1:0][AW-1:0] bank_addr;

  always_comb begin
    for (int k = 0; k < NBANK; k++) begin
      rmw_rd[k]   = c0_q.valid && (c0_q.bank == BANK_W'(k));
      rmw_wr[k]   = c5_q.valid && (c5_q.bank == BANK_W'(k));
      srch_rd[k]  = srch_rd_i && (bank_idx(srch_pbuf_i, srch_j_i[0]) == BANK_W'(k));
      bank_req[k] = rmw_rd[k] || rmw_wr[k] || srch_rd[k];
      if (rmw_wr[k]) begin
        bank_addr[k] = c5_q.addr;
      end else if (rmw_rd[k]) begin
        bank_addr[k] = c0_q.addr;
      end else begin
        bank_addr[k] = word_addr(srch_pbuf_i, srch_j_i[J_W-1:1]);
      end
    end
  end

  // Bank shown on srch_word_o: the caller's choice of buffer and parity. A bank's read data
  // stays on its output until the bank's next read, so the caller may read the word of the
  // other parity while it scans the shown one.
  logic [BANK_W-1:0] srch_sel;

  assign srch_sel = bank_idx(srch_sel_pbuf_i, srch_sel_par_i);

  for (genvar k = 0; k < NBANK; k++) begin : g_bank
    acg_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req[k]),
        .we_i   (rmw_wr[k]),
        .addr_i (bank_addr[k]),
        .wdata_i(wword),
        .rdata_o(rdata[k])
    );
  end

  assign rword = rdata[c1_q.bank];
  assign wword = w5_q;

  always_comb begin
    for (int b = 0; b < B; b++) begin
      srch_word_o[b] = rdata[srch_sel][b*CELL_W+:CELL_W];
    end
  end

  // Input register of the rotated values, then aligned with the read data.
  always_ff @(posedge clk_i) begin
    if (pi_i.valid) begin
      r0_q <= pi_r_i;
    end
    if (c0_q.valid) begin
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
      base_i = c1_q.coh_first ? '0 : (COH_W + 1)'(rword[b].ci);
      base_q = c1_q.coh_first ? '0 : (COH_W + 1)'(rword[b].cq);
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
      nc2_d[b] = c1_q.nc_first ? '0 : rword[b].nc;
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
      if (c4_q.coh_last) begin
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
    if (c1_q.valid) begin
      ci2_q <= ci2_d;
      cq2_q <= cq2_d;
      nc2_q <= nc2_d;
    end
    if (c2_q.valid) begin
      ci3_q <= ci2_q;
      cq3_q <= cq2_q;
      nc3_q <= nc2_q;
      mx3_q <= mx3_d;
      mn3_q <= mn3_d;
    end
    if (c3_q.valid) begin
      ci4_q <= ci3_q;
      cq4_q <= cq3_q;
      nc4_q <= nc3_q;
      a4_q  <= a4_d;
    end
    if (c4_q.valid) begin
      w5_q <= w5_d;
    end
  end

  // Clamp flags of the beat, registered with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat2_q    <= 1'b0;
      nc_sat5_q <= 1'b0;
    end else begin
      sat2_q    <= c1_q.valid && sat2_d;
      nc_sat5_q <= c4_q.valid && nc_sat5_d;
    end
  end

  assign sat2_o    = sat2_q;
  assign nc_sat5_o = nc_sat5_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar k = 0; k < NBANK; k++) begin : g_bank_chk
    a_bank_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {rmw_rd[k], rmw_wr[k], srch_rd[k]}
    ))
    else $error("acg_acq_pi_sec: two accesses to one single-port bank in a cycle");
  end

  a_stage_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pi_i.valid, c0_q.valid, c1_q.valid, c2_q.valid, c3_q.valid, c4_q.valid, c5_q.valid}
  ) && !$isunknown(
      srch_rd_i
  ))
  else $error("acg_acq_pi_sec: unknown stage valid or search read request");
`endif

endmodule
