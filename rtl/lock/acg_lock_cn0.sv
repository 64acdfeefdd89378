// acg_lock_cn0: narrowband/wideband C/N0 estimator of one request.
// Function: formats chapter, C/N0 estimator: block scale s at block position 0 (from LI, LQ
//   before this epoch and |I_P|, |Q_P|), I' = ssat_16(I_P >>> s), block sums SI, SQ, WB; at
//   block position M - 1: NB = SI^2 + SQ^2, normalization by t, NP = div(NB >> t, WB >> t)
//   (acg_div_iter, FRAC 10, 0 for a zero denominator), MU_SUM += NP; after K = 2^LOG2K blocks
//   mu = MU_SUM >> LOG2K and CN0 = cn0(mu) (floor and ceiling, mu ratio acg_div_iter FRAC 16,
//   log2 table, dB scaling, CN0_OFS, usat_16), CN0_VALID. Runs with CN0_EN and update_i.
//   A waiting block (CN0_POS_WAIT, after bit synchronization) starts at the first epoch with
//   bit position 0 (bs_align_i). The average word (MU_SUM, block count, CN0) is read from the
//   caller's RAM at r25 and written at r69; FIRST (first_i) reads it as zero.
// Pipeline (r = cycles after valid_i): r0 scale; r1 I', Q'; r2 SI, SQ, squares; r3 WB, block
//   state out; r3 .. r4 NB; r5, r6 normalization; r7 .. r26 power ratio division; r26 MU_SUM;
//   r27 mu, floor, ceiling; r28 .. r63 mu ratio division; r63 .. r67 log2 and dB; r68 CN0.
// Latency: block state (st_o) CN0_EARLY_LAT = 4 cycles after valid_i (valid_e_o); CN0 and
//   CN0_VALID CN0_LAT = 69 cycles after valid_i (valid_o); both held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; st_i, li_i, lq_i, abs_*_i and
//   bs_align_i are held r0 .. r4, the request fields r0 .. r3 (taken at r0 where used later).
module acg_lock_cn0 #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       CH_W = $clog2(CFG.num_chan)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Start and inputs
    input logic valid_i,
    input logic update_i,
    input logic first_i,
    input logic cn0_en_i,
    input logic [CH_W-1:0] chan_i,
    input acg_lock_pkg::acg_lock_cn0_st_t st_i,
    input logic cn0_valid_i,
    input logic [30:0] li_sh_i,  // LI >> 8, before
    input logic [30:0] lq_sh_i,
    input logic [31:0] abs_i_i,
    input logic [31:0] abs_q_i,
    input logic [31:0] i_p_i,
    input logic [31:0] q_p_i,
    input logic bs_align_i,
    input logic [4:0] m_i,
    input logic [2:0] log2k_i,
    input logic [15:0] ofs_i,
    // Shared squarers (caller): operands at r2 (I', Q') and r3 (SI, SQ), squares back
    output logic sq_use_o,
    output logic signed [acg_lock_pkg::SI_W-1:0] sq_i_o,
    output logic signed [acg_lock_pkg::SI_W-1:0] sq_q_o,
    input logic [acg_lock_pkg::SQ_W-1:0] sq_i_i,
    input logic [acg_lock_pkg::SQ_W-1:0] sq_q_i,
    // Block state after this epoch
    output logic valid_e_o,
    output acg_lock_pkg::acg_lock_cn0_st_t st_o,
    // Average word RAM (read data one cycle after the read)
    output logic avg_rd_en_o,
    output logic [CH_W-1:0] avg_rd_addr_o,
    input acg_lock_pkg::acg_lock_avg_t avg_rd_data_i,
    output logic avg_wr_en_o,
    output logic [CH_W-1:0] avg_wr_addr_o,
    output acg_lock_pkg::acg_lock_avg_t avg_wr_data_o,
    // C/N0 after this epoch
    output logic valid_o,
    output logic cn0_valid_o,
    output logic [15:0] cn0_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = CN0_LAT;
  localparam int unsigned R_DIV1 = 7;  // power ratio divider input
  localparam int unsigned R_NP = R_DIV1 + 19;  // 26: NP
  localparam int unsigned R_MU = R_NP + 1;  // 27: mu, floor, ceiling
  localparam int unsigned R_DIV2 = R_MU + 1;  // 28: mu ratio divider input
  localparam int unsigned R_R = R_DIV2 + 35;  // 63: R
  localparam int unsigned R_OUT = STAGES - 1;  // 68: CN0 registered, valid at 69
  localparam int unsigned CTL_HOPS = 9;  // request fields r1 .. r72
  localparam int unsigned D1_HOPS = 3;  // block end, zero denominator r7 .. r30
  localparam int unsigned A_HOPS = 6;  // average results r28 .. r75
  localparam logic [19:0] DB_SCALE = 20'd197283;  // 10 log10(2) * 2^16
  // Hop holding a field at cycle r: ctl (from r0) (r - 1) / 8, a (from R_MU) (r - R_MU - 1) / 8.
  localparam int unsigned H_AVG_RD = (R_NP - 2) / 8;
  localparam int unsigned H_NP = (R_NP - 1) / 8;
  localparam int unsigned H_MU = (R_MU - 1) / 8;
  localparam int unsigned H_DB = (R_R + 3) / 8;
  localparam int unsigned H_OUT = (R_OUT - 1) / 8;
  localparam int unsigned HA_R = (R_R - R_MU - 1) / 8;
  localparam int unsigned HA_OUT = (R_OUT - R_MU - 1) / 8;

  if ((R_NP != CN0_AVG_RD + 1) || (R_OUT + 1 != CN0_LAT)) begin : g_sched_check
    $error("acg_lock_cn0: schedule does not match acg_lock_pkg");
  end

  typedef struct packed {
    logic [CH_W-1:0] chan;
    logic            first;
    logic            update;
    logic            cn0_valid;
    logic [4:0]      m;
    logic [2:0]      log2k;
    logic [15:0]     ofs;
  } ctl_t;

  typedef struct packed {
    logic blk_end;
    logic zero_den;
  } d1_t;

  typedef struct packed {
    logic                avg_end;
    logic                floor;
    logic                ceil;
    logic [MU_SUM_W-1:0] mu_next;
    logic [6:0]          blk_next;
    logic [CN0_W-1:0]    cn0_old;
  } a_t;

  logic [STAGES:1] vq;
  logic [STAGES:0] v;
  // Zero-input flags of the leading-zero counts (a zero input gives the largest count, which
  // the formulas use as is) and the divider flags (the operands are guarded).
  logic [     2:0] unused_lzc_empty;
  logic [     3:0] unused_div_flags;
  logic [     1:0] unused_div_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vq <= '0;
    end else begin
      vq <= {vq[STAGES-1:1], valid_i};
    end
  end

  always_comb begin
    v[0] = valid_i;
    for (int i = 1; i <= STAGES; i++) begin
      v[i] = vq[i];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Hop registers: a field registered at the end of cycle 8 h (h >= 1) holds for cycles
  // 8 h + 1 .. 8 h + 8, so a field used at cycle r is read from hop (r - 1) / 8.
  // ------------------------------------------------------------------------------------------
  ctl_t ctl_q [CTL_HOPS];
  d1_t  d1_in;
  d1_t  d1_q  [ D1_HOPS];
  a_t   a_in;
  a_t   a_q   [  A_HOPS];

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      ctl_q[0].chan      <= chan_i;
      ctl_q[0].first     <= first_i;
      ctl_q[0].update    <= update_i;
      ctl_q[0].cn0_valid <= cn0_valid_i;
      ctl_q[0].m         <= m_i;
      ctl_q[0].log2k     <= log2k_i;
      ctl_q[0].ofs       <= ofs_i;
    end
  end

  for (genvar h = 1; h < CTL_HOPS; h++) begin : g_ctl_hop
    always_ff @(posedge clk_i) begin
      if (v[8*h]) begin
        ctl_q[h] <= ctl_q[h-1];
      end
    end
  end

  // d1 is registered at the end of r6 (hop 0 holds r7 .. r14), then at r14 and r22.
  always_ff @(posedge clk_i) begin
    if (v[6]) begin
      d1_q[0] <= d1_in;
    end
  end

  for (genvar h = 1; h < D1_HOPS; h++) begin : g_d1_hop
    always_ff @(posedge clk_i) begin
      if (v[6+8*h]) begin
        d1_q[h] <= d1_q[h-1];
      end
    end
  end

  // a is registered at the end of r27 (hop 0 holds r28 .. r35), then every 8 cycles.
  always_ff @(posedge clk_i) begin
    if (v[R_MU]) begin
      a_q[0] <= a_in;
    end
  end

  for (genvar h = 1; h < A_HOPS; h++) begin : g_a_hop
    always_ff @(posedge clk_i) begin
      if (v[R_MU+8*h]) begin
        a_q[h] <= a_q[h-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // r0: block position, scale s at block position 0.
  // ------------------------------------------------------------------------------------------
  logic [31:0] or4;
  logic [ 5:0] lz_s;
  logic [ 5:0] bl_s;
  logic        waiting;
  logic        active;
  logic [ 4:0] pos_this;
  logic [ 4:0] s_new_q;
  logic [ 4:0] pos_this_q;
  logic        active_q;
  logic        start_q;

  assign or4      = {1'b0, li_sh_i} | {1'b0, lq_sh_i} | abs_i_i | abs_q_i;
  assign bl_s     = 6'd32 - lz_s;
  assign waiting  = (st_i.pos == CN0_POS_WAIT);
  assign active   = cn0_en_i && update_i && (!waiting || bs_align_i);
  assign pos_this = waiting ? '0 : st_i.pos;

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_s (
      .in_i   (or4),
      .cnt_o  (lz_s),
      .empty_o(unused_lzc_empty[0])
  );

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      s_new_q    <= (bl_s > 6'd11) ? 5'(bl_s - 6'd11) : '0;
      pos_this_q <= pos_this;
      active_q   <= active;
      start_q    <= (pos_this == '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // r1 .. r3: I', Q', block sums, block state.
  // ------------------------------------------------------------------------------------------
  logic        [     4:0] s_use;
  logic signed [    15:0] ip_q;
  logic signed [    15:0] qp_q;
  logic        [     4:0] s_use_q;
  logic signed [SI_W-1:0] si_new_q;
  logic signed [SI_W-1:0] sq_new_q;
  logic        [    30:0] ii_q;
  logic        [    30:0] qq_q;
  logic        [WB_W-1:0] wb_new;
  logic                   blk_end;
  logic        [WB_W-1:0] wb_q;
  logic                   blk_end_q;
  logic        [SQ_W-1:0] si2_q;
  logic        [SQ_W-1:0] sq2_q;
  logic                   unused_sq_hi;  // I'^2, Q'^2 at r2 fit 31 bits

  assign s_use = start_q ? s_new_q : st_i.s;

  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      ip_q    <= ssat16_shr(i_p_i, s_use);
      qp_q    <= ssat16_shr(q_p_i, s_use);
      s_use_q <= s_use;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[2]) begin
      si_new_q <= (start_q ? '0 : st_i.si) + SI_W'(ip_q);
      sq_new_q <= (start_q ? '0 : st_i.sq) + SI_W'(qp_q);
      ii_q     <= 31'(sq_i_i);
      qq_q     <= 31'(sq_q_i);
    end
  end

  // The caller's squarers: I'^2, Q'^2 (at most 2^30) at r2, SI^2, SQ^2 (at most 2^40) at r3.
  assign sq_use_o     = v[2] || v[3];
  assign sq_i_o       = v[3] ? si_new_q : SI_W'(ip_q);
  assign sq_q_o       = v[3] ? sq_new_q : SI_W'(qp_q);
  assign unused_sq_hi = ^{sq_i_i[SQ_W-1:31], sq_q_i[SQ_W-1:31]};

  assign wb_new       = (start_q ? '0 : st_i.wb) + WB_W'(ii_q) + WB_W'(qq_q);
  assign blk_end      = active_q && ((6'(pos_this_q) + 6'd1) >= 6'(ctl_q[0].m));

  always_ff @(posedge clk_i) begin
    if (v[3]) begin
      wb_q      <= wb_new;
      blk_end_q <= blk_end;
      si2_q     <= sq_i_i;
      sq2_q     <= sq_q_i;
      if (active_q) begin
        st_o.pos <= blk_end ? '0 : pos_this_q + 5'd1;
        st_o.s   <= s_use_q;
        st_o.si  <= blk_end ? '0 : si_new_q;
        st_o.sq  <= blk_end ? '0 : sq_new_q;
        st_o.wb  <= blk_end ? '0 : wb_new;
      end else begin
        st_o <= st_i;
      end
    end
  end

  assign valid_e_o = v[CN0_EARLY_LAT];

  // ------------------------------------------------------------------------------------------
  // r4 .. r6: NB, t = max(0, bitlen(NB | WB) - 32), NB >> t, WB >> t.
  // ------------------------------------------------------------------------------------------
  logic [NB_W-1:0] nb_q;
  logic [     5:0] lz_t;
  logic [     5:0] bl_t;
  logic [     3:0] t_q;
  logic [    31:0] den;
  logic [    31:0] num_q;
  logic [    31:0] den_q;

  always_ff @(posedge clk_i) begin
    if (v[4]) begin
      nb_q <= NB_W'(si2_q) + NB_W'(sq2_q);
    end
  end

  acg_lzc #(
      .WIDTH(NB_W)
  ) u_lzc_t (
      .in_i   (nb_q | NB_W'(wb_q)),
      .cnt_o  (lz_t),
      .empty_o(unused_lzc_empty[1])
  );

  assign bl_t = 6'(NB_W) - lz_t;

  always_ff @(posedge clk_i) begin
    if (v[5]) begin
      t_q <= (bl_t > 6'd32) ? 4'(bl_t - 6'd32) : '0;
    end
  end

  assign den            = 32'(NB_W'(wb_q) >> t_q);
  assign d1_in.blk_end  = blk_end_q;
  assign d1_in.zero_den = (den == '0);

  always_ff @(posedge clk_i) begin
    if (v[6]) begin
      num_q <= 32'(nb_q >> t_q);
      den_q <= den;
    end
  end

  // ------------------------------------------------------------------------------------------
  // r7 .. r26: NP = div(NB >> t, WB >> t), FRAC 10.
  // ------------------------------------------------------------------------------------------
  logic               np_valid;
  logic signed [16:0] np_quo;

  acg_div_iter #(
      .NUM_W(33),
      .DEN_W(32),
      .Q_W  (17),
      .FRAC (10),
      .II   (LOCK_II)
  ) u_div_np (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (v[R_DIV1]),
      .num_i        ({1'b0, num_q}),
      .den_i        (den_q),
      .tag_i        (1'b0),
      .valid_o      (np_valid),
      .quo_o        (np_quo),
      .sat_o        (unused_div_flags[0]),
      .div_by_zero_o(unused_div_flags[1]),
      .tag_o        (unused_div_tag[0])
  );

  // ------------------------------------------------------------------------------------------
  // r25, r26: average word read; MU_SUM, block count.
  // ------------------------------------------------------------------------------------------
  acg_lock_avg_t                avg_old;
  logic          [        16:0] np;
  logic          [MU_SUM_W-1:0] sum;
  logic          [         7:0] blk1;
  logic          [         7:0] k_blocks;
  logic          [MU_SUM_W-1:0] sum_q;

  assign avg_rd_en_o   = v[R_NP-1];
  assign avg_rd_addr_o = ctl_q[H_AVG_RD].chan;

  assign avg_old       = ctl_q[H_NP].first ? '0 : avg_rd_data_i;
  assign np            = (d1_q[D1_HOPS-1].blk_end && !d1_q[D1_HOPS-1].zero_den) ? np_quo : '0;
  assign sum           = avg_old.mu_sum + MU_SUM_W'(np);
  assign blk1          = {1'b0, avg_old.blk} + 8'd1;
  assign k_blocks      = 8'd1 << ctl_q[H_NP].log2k;

  logic                avg_end_q;
  logic [MU_SUM_W-1:0] mu_next_q;
  logic [         6:0] blk_next_q;
  logic [   CN0_W-1:0] cn0_old_q;

  always_ff @(posedge clk_i) begin
    if (v[R_NP]) begin
      sum_q     <= sum;
      cn0_old_q <= avg_old.cn0;
      if (d1_q[D1_HOPS-1].blk_end) begin
        avg_end_q  <= (blk1 >= k_blocks);
        mu_next_q  <= (blk1 >= k_blocks) ? '0 : sum;
        blk_next_q <= (blk1 >= k_blocks) ? '0 : blk1[6:0];
      end else begin
        avg_end_q  <= 1'b0;
        mu_next_q  <= avg_old.mu_sum;
        blk_next_q <= avg_old.blk;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // r27: mu, floor and ceiling, operands of the mu ratio.
  // ------------------------------------------------------------------------------------------
  logic        [MU_W-1:0] mu;
  logic        [    14:0] m_1024;
  logic                   mu_floor;
  logic                   mu_ceil;
  logic                   go_q;
  logic signed [    16:0] num2_q;
  logic        [    15:0] den2_q;

  assign mu            = MU_W'(sum_q >> ctl_q[H_MU].log2k);
  assign m_1024        = {ctl_q[H_MU].m, 10'd0};
  assign mu_floor      = (mu <= 17'd1024);
  assign mu_ceil       = (mu >= 17'(m_1024));

  assign a_in.avg_end  = avg_end_q;
  assign a_in.floor    = mu_floor;
  assign a_in.ceil     = mu_ceil;
  assign a_in.mu_next  = mu_next_q;
  assign a_in.blk_next = blk_next_q;
  assign a_in.cn0_old  = cn0_old_q;

  always_ff @(posedge clk_i) begin
    if (v[R_MU]) begin
      go_q   <= avg_end_q && !mu_floor && !mu_ceil;
      num2_q <= $signed(mu - 17'd1024);
      den2_q <= 16'(17'(m_1024) - mu);
    end
  end

  // ------------------------------------------------------------------------------------------
  // r28 .. r63: R = div(mu - 1024, M * 1024 - mu), FRAC 16 (operands only when needed; the
  // guard above keeps the denominator non-zero).
  // ------------------------------------------------------------------------------------------
  logic               r_valid;
  logic signed [32:0] r_quo;

  acg_div_iter #(
      .NUM_W(17),
      .DEN_W(16),
      .Q_W  (33),
      .FRAC (16),
      .II   (LOCK_II)
  ) u_div_r (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (v[R_DIV2]),
      .num_i        (go_q ? num2_q : '0),
      .den_i        (go_q ? den2_q : 16'd1),
      .tag_i        (1'b0),
      .valid_o      (r_valid),
      .quo_o        (r_quo),
      .sat_o        (unused_div_flags[2]),
      .div_by_zero_o(unused_div_flags[3]),
      .tag_o        (unused_div_tag[1])
  );

  // ------------------------------------------------------------------------------------------
  // r63 .. r67: e = bitlen(R) - 1, m6 (six bits below the leading one), L8, dB, CN0_OFS.
  // ------------------------------------------------------------------------------------------
  logic        [      5:0] lz_r;
  logic        [     31:0] r_q;
  logic        [      5:0] lz_r_q;
  logic        [     31:0] rn;
  logic        [     25:0] unused_rn;  // the leading one and the bits below m6
  logic signed [     14:0] e_ofs;
  logic        [      5:0] m6_q;
  logic        [      5:0] e_q;
  logic signed [     14:0] l8_q;
  logic signed [     35:0] p_q;
  logic signed [     35:0] p_rnd;
  logic signed [     19:0] db;
  logic signed [     19:0] x;
  logic        [CN0_W-1:0] calc_q;

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_r (
      .in_i   (r_quo[31:0]),
      .cnt_o  (lz_r),
      .empty_o(unused_lzc_empty[2])
  );

  always_ff @(posedge clk_i) begin
    if (v[R_R]) begin
      r_q    <= r_quo[31:0];
      lz_r_q <= lz_r;
    end
  end

  assign rn        = r_q << lz_r_q;
  assign unused_rn = {rn[31], rn[24:0]};

  always_ff @(posedge clk_i) begin
    if (v[R_R+1]) begin
      m6_q <= rn[30:25];
      e_q  <= 6'd31 - lz_r_q;
    end
  end

  assign e_ofs = $signed({9'd0, e_q}) - 15'sd16;

  always_ff @(posedge clk_i) begin
    if (v[R_R+2]) begin
      l8_q <= (e_ofs <<< 8) + $signed({7'd0, LOG2_TAB[m6_q]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[R_R+3]) begin
      p_q <= 36'(l8_q) * $signed({16'd0, DB_SCALE});
    end
  end

  assign p_rnd = p_q + 36'sd32768;
  assign db    = 20'(p_rnd >>> 16);
  assign x     = db + 20'($signed(ctl_q[H_DB].ofs));

  always_ff @(posedge clk_i) begin
    if (v[R_R+4]) begin
      if (x < 0) begin
        calc_q <= '0;
      end else if (x > 20'sd65535) begin
        calc_q <= '1;
      end else begin
        calc_q <= x[CN0_W-1:0];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // r68: CN0 after this epoch; average word write at r69.
  // ------------------------------------------------------------------------------------------
  a_t                        a_out;
  ctl_t                      ctl_out;
  logic                      unused_ctl;  // profile fields, used earlier
  logic          [CN0_W-1:0] cn0_new;
  logic                      wr_en_q;
  logic          [ CH_W-1:0] wr_addr_q;
  acg_lock_avg_t             wr_data_q;

  assign a_out      = a_q[HA_OUT];
  assign ctl_out    = ctl_q[H_OUT];
  assign unused_ctl = ^{ctl_out.m, ctl_out.log2k, ctl_out.ofs};

  always_comb begin
    if (!a_out.avg_end) begin
      cn0_new = a_out.cn0_old;
    end else if (a_out.floor) begin
      cn0_new = '0;
    end else if (a_out.ceil) begin
      cn0_new = '1;
    end else begin
      cn0_new = calc_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= v[R_OUT] && (ctl_out.update || ctl_out.first);
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[R_OUT]) begin
      wr_addr_q        <= ctl_out.chan;
      wr_data_q.mu_sum <= a_out.mu_next;
      wr_data_q.blk    <= a_out.blk_next;
      wr_data_q.cn0    <= cn0_new;
      cn0_o            <= cn0_new;
      cn0_valid_o      <= ctl_out.cn0_valid | a_out.avg_end;
    end
  end

  assign avg_wr_en_o   = wr_en_q;
  assign avg_wr_addr_o = wr_addr_q;
  assign avg_wr_data_o = wr_data_q;
  assign valid_o       = v[STAGES];

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[7:1] == '0))
  else $error("acg_lock_cn0: starts closer than 8 cycles");

  a_div_np_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_valid == v[R_NP])
  else $error("acg_lock_cn0: power ratio result off the schedule");

  a_div_r_schedule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid == v[R_R])
  else $error("acg_lock_cn0: mu ratio result off the schedule");

  // NP <= M * 1024 (Cauchy-Schwarz); MU_SUM then fits its 22 bits.
  a_np_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v[R_NP] |-> (np <= 17'({ctl_q[H_NP].m, 10'd0})))
  else $error("acg_lock_cn0: NP above M * 1024");

  a_r_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v[R_R] && a_q[HA_R].avg_end && !a_q[HA_R].floor &&
      !a_q[HA_R].ceil |-> (r_quo >= 33'sd2) && (r_quo[32] == 1'b0))
  else $error("acg_lock_cn0: mu ratio out of range");

  // Reference dividers: the pipelined acg_div on the same operands gives the results of the
  // shared dividers, in the same cycle.
  logic               ref_np_valid;
  logic signed [16:0] ref_np_quo;
  logic               ref_np_sat;
  logic               ref_np_dz;
  logic               ref_r_valid;
  logic signed [32:0] ref_r_quo;
  logic               ref_r_sat;
  logic               ref_r_dz;
  logic        [ 1:0] unused_ref_tag;

  acg_div #(
      .NUM_W(33),
      .DEN_W(32),
      .Q_W  (17),
      .FRAC (10)
  ) u_ref_div_np (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (v[R_DIV1]),
      .num_i        ({1'b0, num_q}),
      .den_i        (den_q),
      .tag_i        (1'b0),
      .valid_o      (ref_np_valid),
      .quo_o        (ref_np_quo),
      .sat_o        (ref_np_sat),
      .div_by_zero_o(ref_np_dz),
      .tag_o        (unused_ref_tag[0])
  );

  acg_div #(
      .NUM_W(17),
      .DEN_W(16),
      .Q_W  (33),
      .FRAC (16)
  ) u_ref_div_r (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (v[R_DIV2]),
      .num_i        (go_q ? num2_q : '0),
      .den_i        (go_q ? den2_q : 16'd1),
      .tag_i        (1'b0),
      .valid_o      (ref_r_valid),
      .quo_o        (ref_r_quo),
      .sat_o        (ref_r_sat),
      .div_by_zero_o(ref_r_dz),
      .tag_o        (unused_ref_tag[1])
  );

  a_div_np_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (np_valid == ref_np_valid) && (!np_valid ||
      ((np_quo == ref_np_quo) && (unused_div_flags[1:0] == {ref_np_dz, ref_np_sat}))))
  else $error("acg_lock_cn0: power ratio differs from acg_div");

  a_div_r_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_valid == ref_r_valid) && (!r_valid ||
      ((r_quo == ref_r_quo) && (unused_div_flags[3:2] == {ref_r_dz, ref_r_sat}))))
  else $error("acg_lock_cn0: mu ratio differs from acg_div");

  // Cover points
  cp_cn0_floor :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[R_MU] && avg_end_q && mu_floor);

  cp_cn0_ceiling :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[R_MU] && avg_end_q && mu_ceil);

  cp_cn0_block_realign :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[0] && waiting && active);
`endif

endmodule
