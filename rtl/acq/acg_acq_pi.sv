// acg_acq_pi: post-integrator of the acquisition engine (coherent and non-coherent memories).
// Function: for each beat of the post-integrator stream (phase j of a block, S x B rotated
//   values) a read-modify-write of the word of phase j in every section's memory:
//   CI = ssat_16((first block ? 0 : CI) + RI), CQ likewise; at the last block of a coherent
//   interval A = mx + (mn >> 2) + (mn >> 3) of |CI| and |CQ|, NC = usat_32((first interval ?
//   0 : NC) + A). Per section: single-port banks by phase parity and, when split_pbuf, by pass
//   buffer (otherwise the word address holds the pass buffer); a word holds the B cells of one
//   phase, cell b at [64 b +: 64] = {NC, CQ, CI}. Phase j comes in a cycle of parity j mod 2;
//   its bank is read one cycle later and written WR_LAT (odd) cycles after the read, so reads
//   and writes of a bank fall on opposite parities; a cell is read again only N > WR_LAT
//   cycles later. sat_o / nc_sat_o [x]: a clamp in the pass last computed into buffer x.
//   Search read port: the word of phase srch_j_i of buffer srch_pbuf_i in every section.
// Latency: input register, read, four compute stages; the write comes 6 cycles after the
//   beat, pi_done_o (1 cycle) the cycle after the write of the pass's last beat. Search read
//   data one cycle after srch_rd_i, held until the next search read.
// Handshakes: pi_i valid only. The caller keeps searches off the banks being computed (other
//   pass buffer when split_pbuf, no computation at all otherwise); srch_act_i marks a running
//   search for the checks.
module acg_acq_pi #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       B      = CFG.acq_bins,
    localparam int unsigned       J_W    = $clog2(N),
    localparam int unsigned       R_W    = acg_acq_pkg::R_W,
    localparam int unsigned       CELL_W = acg_acq_pkg::CELL_W
) (
    // Clock and reset
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Post-integrator stream from the datapath ([s][b][0] I, [1] Q)
    input  acg_acq_pkg::acg_acq_pi_t                                       pi_i,
    input  logic signed              [  S-1:0][B-1:0][       1:0][R_W-1:0] pi_r_i,
    output logic                                                           pi_done_o,
    // Clamp flags of the pass last computed into each pass buffer
    output logic                     [    1:0]                             sat_o,
    output logic                     [    1:0]                             nc_sat_o,
    // Search read port
    input  logic                                                           srch_act_i,
    input  logic                                                           srch_rd_i,
    input  logic                                                           srch_pbuf_i,
    input  logic                     [J_W-1:0]                             srch_j_i,
    output logic                     [  S-1:0][B-1:0][CELL_W-1:0]          srch_word_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam bit SPLIT = split_pbuf(CFG);
  localparam int unsigned NBANK = SPLIT ? 4 : 2;  // banks per section
  localparam int unsigned BANK_W = SPLIT ? 2 : 1;  // bank index {pass buffer, parity}
  localparam int unsigned WORDS = SPLIT ? (N / 2) : N;  // words per bank
  localparam int unsigned AW = $clog2(WORDS);
  localparam int unsigned WORD_W = B * CELL_W;
  localparam int unsigned ABS_W = COH_W - 1;  // |CI| of a symmetric 16-bit value
  localparam int unsigned WR_LAT = 5;  // read to write, cycles (odd)
  localparam logic signed [COH_W:0] COH_MAX = (COH_W + 1)'((1 << (COH_W - 1)) - 1);
  localparam logic signed [COH_W:0] COH_MIN = -COH_MAX;

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_pi: invalid configuration");
  end
  if (!is_pow2(N) || (N <= WR_LAT) || (N > MAX_TAPS)) begin : g_taps_check
    $error("acg_acq_pi: acq_taps must be a power of two above the write latency");
  end
  if (!is_pow2(B) || (B < 4) || (B > MAX_BINS) || (S > MAX_SEC)) begin : g_bins_check
    $error("acg_acq_pi: acq_bins must be a power of two of 4 .. 8, acq_sections at most 16");
  end
  if ((WR_LAT % 2) != 1) begin : g_lat_check
    $error("acg_acq_pi: the write latency must be odd");
  end

  typedef struct packed {
    logic [NC_W-1:0]         nc;
    logic signed [COH_W-1:0] cq;
    logic signed [COH_W-1:0] ci;
  } cell_t;

  // Beat control, the same for all sections and bins.
  typedef struct packed {
    logic           valid;
    logic [J_W-1:0] j;
    logic           pbuf;
    logic           coh_first;
    logic           coh_last;
    logic           nc_first;
    logic           pass_first;  // first beat of the pass
    logic           pass_last;   // last beat of the pass
  } ctl_t;

  // ------------------------------------------------------------------------------------------
  // Control pipeline: c0 input register (bank read), c1 read data, c2 .. c4 compute, c5 write.
  // ------------------------------------------------------------------------------------------
  ctl_t ctl_in;
  ctl_t c0_q;
  ctl_t c1_q;
  ctl_t c2_q;
  ctl_t c3_q;
  ctl_t c4_q;
  ctl_t c5_q;

  always_comb begin
    ctl_in.valid      = pi_i.valid;
    ctl_in.j          = pi_i.j[J_W-1:0];
    ctl_in.pbuf       = pi_i.pbuf;
    ctl_in.coh_first  = pi_i.coh_first;
    ctl_in.coh_last   = pi_i.coh_last;
    ctl_in.nc_first   = pi_i.nc_first;
    ctl_in.pass_first = pi_i.nc_first && pi_i.coh_first && (pi_i.j == '0);
    ctl_in.pass_last  = pi_i.nc_last && pi_i.coh_last && (32'(pi_i.j) == (N - 1));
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
      c0_q <= ctl_in;
      c1_q <= c0_q;
      c2_q <= c1_q;
      c3_q <= c2_q;
      c4_q <= c3_q;
      c5_q <= c4_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Bank requests (shared by the sections): read in c0, write in c5, search reads.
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

  logic [NBANK-1:0]         rmw_rd;
  logic [NBANK-1:0]         rmw_wr;
  logic [NBANK-1:0]         srch_rd;
  logic [NBANK-1:0]         bank_req;
  logic [NBANK-1:0][AW-1:0] bank_addr;

  always_comb begin
    for (int k = 0; k < NBANK; k++) begin
      rmw_rd[k]   = c0_q.valid && (bank_idx(c0_q.pbuf, c0_q.j[0]) == BANK_W'(k));
      rmw_wr[k]   = c5_q.valid && (bank_idx(c5_q.pbuf, c5_q.j[0]) == BANK_W'(k));
      srch_rd[k]  = srch_rd_i && (bank_idx(srch_pbuf_i, srch_j_i[0]) == BANK_W'(k));
      bank_req[k] = rmw_rd[k] || rmw_wr[k] || srch_rd[k];
      if (rmw_wr[k]) begin
        bank_addr[k] = word_addr(c5_q.pbuf, c5_q.j[J_W-1:1]);
      end else if (rmw_rd[k]) begin
        bank_addr[k] = word_addr(c0_q.pbuf, c0_q.j[J_W-1:1]);
      end else begin
        bank_addr[k] = word_addr(srch_pbuf_i, srch_j_i[J_W-1:1]);
      end
    end
  end

  // Bank of the last search read: its read data stays on the bank output until the bank's
  // next read, which the caller keeps away for the duration of a search.
  logic [BANK_W-1:0] srch_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srch_bank_q <= '0;
    end else if (srch_rd_i) begin
      srch_bank_q <= bank_idx(srch_pbuf_i, srch_j_i[0]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Datapath per section
  // ------------------------------------------------------------------------------------------
  logic [S-1:0] sat2_q;  // a coherent clamp in the beat at c2
  logic [S-1:0] nc_sat5_q;  // a non-coherent clamp in the beat at c5

  for (genvar s = 0; s < S; s++) begin : g_sec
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
          .req_i  (bank_req[k]),
          .we_i   (rmw_wr[k]),
          .addr_i (bank_addr[k]),
          .wdata_i(wword),
          .rdata_o(rdata[k])
      );
    end

    assign rword = rdata[bank_idx(c1_q.pbuf, c1_q.j[0])];
    assign wword = w5_q;

    always_comb begin
      for (int b = 0; b < B; b++) begin
        srch_word_o[s][b] = rdata[srch_bank_q][b*CELL_W+:CELL_W];
      end
    end

    // Input register of the rotated values, then aligned with the read data.
    always_ff @(posedge clk_i) begin
      if (pi_i.valid) begin
        r0_q <= pi_r_i[s];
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
        sat2_q[s]    <= 1'b0;
        nc_sat5_q[s] <= 1'b0;
      end else begin
        sat2_q[s]    <= c1_q.valid && sat2_d;
        nc_sat5_q[s] <= c4_q.valid && nc_sat5_d;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Clamp flags per pass buffer (cleared by the first beat of a pass into the buffer) and
  // the end of a pass.
  // ------------------------------------------------------------------------------------------
  logic [1:0] sat_q;
  logic [1:0] nc_sat_q;
  logic       done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (c2_q.valid) begin
      sat_q[c2_q.pbuf] <= (c2_q.pass_first ? 1'b0 : sat_q[c2_q.pbuf]) | (|sat2_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nc_sat_q <= '0;
    end else if (c5_q.valid) begin
      nc_sat_q[c5_q.pbuf] <= (c5_q.pass_first ? 1'b0 : nc_sat_q[c5_q.pbuf]) | (|nc_sat5_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= c5_q.valid && c5_q.pass_last;
    end
  end

  // The write stage needs only the phase, buffer and end-of-pass fields.
  logic unused_c5_flags;
  assign unused_c5_flags = ^{c5_q.coh_first, c5_q.coh_last, c5_q.nc_first};

  assign sat_o           = sat_q;
  assign nc_sat_o        = nc_sat_q;
  assign pi_done_o       = done_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar k = 0; k < NBANK; k++) begin : g_bank_chk
    a_bank_one_access :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        {rmw_rd[k], rmw_wr[k], srch_rd[k]}
    ))
    else $error("acg_acq_pi: two accesses to one single-port bank in a cycle");
  end

  // While a search runs, no beat of the searched pass buffer (any buffer when the buffers
  // share banks) is in the pipeline: its reads would replace the held search read data and
  // its writes would change the cells being searched.
  logic [5:0] stage_v;
  logic [5:0] stage_pbuf;
  logic       busy_on_srch;

  assign stage_v      = {c5_q.valid, c4_q.valid, c3_q.valid, c2_q.valid, c1_q.valid, c0_q.valid};
  assign stage_pbuf   = {c5_q.pbuf, c4_q.pbuf, c3_q.pbuf, c2_q.pbuf, c1_q.pbuf, c0_q.pbuf};
  assign busy_on_srch = |(stage_v & (SPLIT ? ~(stage_pbuf ^{6{srch_pbuf_i}}) : 6'h3f));

  a_srch_vs_compute :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srch_act_i |-> !busy_on_srch)
  else $error("acg_acq_pi: search overlaps a computation on the same banks");

  a_srch_rd_in_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srch_rd_i |-> srch_act_i)
  else $error("acg_acq_pi: search read outside a search");

  a_pi_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      pi_i.valid
  ) && (!pi_i.valid || !$isunknown(
      pi_i
  )))
  else $error("acg_acq_pi: unknown post-integrator beat");

  a_pi_j_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_i.valid |-> (32'(pi_i.j) < N))
  else $error("acg_acq_pi: phase beyond acq_taps");

  // A block runs j = 0 .. N - 1 on consecutive cycles with the same flags. A pass that the
  // datapath drops (abort, overrun) may end inside a block; the next beat then starts a
  // block at j = 0.
  logic           pi_cont_q;  // the previous cycle's beat has a successor in its block
  logic [J_W-1:0] pi_j_q;
  logic [    4:0] pi_flags_q;
  logic [    4:0] pi_flags;

  assign pi_flags = {pi_i.coh_first, pi_i.coh_last, pi_i.nc_first, pi_i.nc_last, pi_i.pbuf};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_cont_q  <= 1'b0;
      pi_j_q     <= '0;
      pi_flags_q <= '0;
    end else begin
      pi_cont_q  <= pi_i.valid && (32'(pi_i.j) != (N - 1));
      pi_j_q     <= pi_i.j[J_W-1:0];
      pi_flags_q <= pi_flags;
    end
  end

  a_pi_block_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pi_i.valid && pi_cont_q) |->
      ((pi_i.j[J_W-1:0] == (pi_j_q + 1'b1)) && (pi_flags == pi_flags_q)))
  else $error("acg_acq_pi: post-integrator block not contiguous");

  a_pi_block_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pi_i.valid && !pi_cont_q) |-> (pi_i.j == '0))
  else $error("acg_acq_pi: post-integrator block does not start at phase 0");

  a_srch_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {srch_act_i, srch_rd_i}
  ) && (!srch_rd_i || !$isunknown(
      {srch_pbuf_i, srch_j_i}
  )))
  else $error("acg_acq_pi: unknown search read request");
`endif

endmodule
