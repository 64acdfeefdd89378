// acg_acq_pi: post-integrator of the acquisition engine (coherent and non-coherent memories).
// Function: for each beat of the post-integrator stream (phase j of a block, S x B rotated
//   values) a read-modify-write of the word of phase j in every section's memory:
//   CI = ssat_16((first block ? 0 : CI) + RI), CQ likewise; at the last block of a coherent
//   interval A = mx + (mn >> 2) + (mn >> 3) of |CI| and |CQ|, NC = usat_32((first interval ?
//   0 : NC) + A). Per section (acg_acq_pi_sec, with its own copy of the beat control, bank
//   requests and addresses): single-port banks by phase parity and, when split_pbuf, by pass
//   buffer (otherwise the word address holds the pass buffer); a word holds the B cells of one
//   phase, cell b at [64 b +: 64] = {NC, CQ, CI}. Phase j comes in a cycle of parity j mod 2;
//   its bank is read one cycle later and written WR_LAT (odd) cycles after the read, so reads
//   and writes of a bank fall on opposite parities; a cell is read again only N > WR_LAT
//   cycles later. sat_o / nc_sat_o [x]: a clamp in the pass last computed into buffer x.
//   Search read port: the word of phase srch_j_i of buffer srch_pbuf_i in every section; the
//   word shown is the last one read from the bank of srch_sel_pbuf_i and srch_sel_par_i.
// Latency: input register, read, four compute stages; the write comes 6 cycles after the
//   beat, pi_done_o (1 cycle) the cycle after the write of the pass's last beat. Search read
//   data one cycle after srch_rd_i, held until that bank's next read.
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
    input  logic                                                           srch_sel_pbuf_i,
    input  logic                                                           srch_sel_par_i,
    output logic                     [  S-1:0][B-1:0][CELL_W-1:0]          srch_word_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam bit SPLIT = split_pbuf(CFG);
  localparam int unsigned WR_LAT = 5;  // read to write in acg_acq_pi_sec, cycles (odd)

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

  // Beat control of the clamp flags and the end of a pass. The sections keep their own copy
  // of the beat control (acg_acq_pi_sec), so these registers drive no bank.
  typedef struct packed {
    logic valid;
    logic pbuf;
    logic pass_first;  // first beat of the pass
    logic pass_last;   // last beat of the pass
  } ctl_t;

  // ------------------------------------------------------------------------------------------
  // Control pipeline, in step with the sections' stages: c0 input register (bank read), c1 read
  // data, c2 .. c4 compute, c5 write.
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
    ctl_in.pbuf       = pi_i.pbuf;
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
  // Datapath per section
  // ------------------------------------------------------------------------------------------
  logic [S-1:0] sat2_q;  // a coherent clamp in the beat at c2
  logic [S-1:0] nc_sat5_q;  // a non-coherent clamp in the beat at c5

  for (genvar s = 0; s < S; s++) begin : g_sec
    acg_acq_pi_sec #(
        .CFG(CFG)
    ) u_sec (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .pi_i           (pi_i),
        .pi_r_i         (pi_r_i[s]),
        .srch_rd_i      (srch_rd_i),
        .srch_pbuf_i    (srch_pbuf_i),
        .srch_j_i       (srch_j_i),
        .srch_sel_pbuf_i(srch_sel_pbuf_i),
        .srch_sel_par_i (srch_sel_par_i),
        .srch_word_o    (srch_word_o[s]),
        .sat2_o         (sat2_q[s]),
        .nc_sat5_o      (nc_sat5_q[s])
    );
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

  assign sat_o     = sat_q;
  assign nc_sat_o  = nc_sat_q;
  assign pi_done_o = done_q;

  // Assertions
`ifndef SYNTHESIS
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
