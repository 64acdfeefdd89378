// acg_lock_bsync: energy-search bit synchronization (GPS L1 C/A) with a pool of search
//   contexts.
// Function: formats chapter, Bit synchronization. A channel with BS_EN that is neither
//   synchronized nor failed holds one of BS_CTX contexts (the lowest free one, taken at one
//   of its epochs; without a free context it waits). Per epoch of a held context: I', Q' =
//   ssat_16(prompt >>> s), sliding sums SX, SY over the last NB epochs (history H), energy
//   E[k] += (SX^2 + SY^2) >> 16 (usat_32) at every complete window (one RAM word {H[k],
//   E[k]} per entry), the running maximum over the final round of a search (strict >), the
//   decision after NB * BS_WIN windows with confirmation, BIT_SYNC and the bit position, or
//   BS_FAIL after BS_MAX searches. A context is released at BIT_SYNC, BS_FAIL, BS_EN
//   cleared, FIRST, or while its channel is out of RUN; an owner compare (busy and owner
//   channel) finds a channel's context.
// Pipeline (r = cycles after valid_i): r0 owner compare, allocation, scale; r1 context,
//   I', Q', RAM read; r2 history, SX, SY; r3 squares; r4 energy increment; r5 E[k]; r6
//   maximum, decision, context write, history and energy write, release. Allocation (r0) and
//   release (r6) are 6 cycles apart, so the next request (8 cycles later at the earliest)
//   sees both.
// Latency: BS_LAT = 7: valid_o and the results 7 cycles after valid_i, held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; inputs are held r0 .. r5 (taken
//   at r0 where used later).
module acg_lock_bsync #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NCH   = CFG.num_chan,
    localparam int unsigned       CH_W  = $clog2(NCH),
    localparam int unsigned       NCTX  = acg_lock_pkg::bs_ctx(CFG.num_chan),
    localparam int unsigned       CTX_W = $clog2(NCTX)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Channels in RUN
    input logic [NCH-1:0] run_i,
    // Start and inputs
    input logic valid_i,
    input logic update_i,
    input logic first_i,
    input logic bs_en_i,
    input logic [CH_W-1:0] chan_i,
    input logic bit_sync_i,  // flags before this epoch (0 at FIRST)
    input logic bs_fail_i,
    input logic [4:0] bit_pos_i,  // bit position of the previous epoch
    input logic [31:0] i_p_i,
    input logic [31:0] q_p_i,
    input logic [31:0] abs_i_i,
    input logic [31:0] abs_q_i,
    input logic [30:0] li_sh_i,  // LI >> 8, LQ >> 8 after this epoch's update
    input logic [30:0] lq_sh_i,
    input logic [4:0] nb_i,  // BS_EPOCHS
    input logic [6:0] win_i,  // BS_WIN
    input logic [2:0] confirm_i,  // BS_CONFIRM
    input logic [3:0] max_i,  // BS_MAX
    // Shared squarers (caller): SX, SY at r3, squares back
    output logic sq_use_o,
    output logic signed [acg_lock_pkg::SI_W-1:0] sq_i_o,
    output logic signed [acg_lock_pkg::SI_W-1:0] sq_q_o,
    input logic [acg_lock_pkg::SQ_W-1:0] sq_i_i,
    input logic [acg_lock_pkg::SQ_W-1:0] sq_q_i,
    // Results (held for 8 cycles from valid_o)
    output logic valid_o,
    output logic bit_sync_o,
    output logic bs_fail_o,
    output logic [4:0] bit_pos_o,  // bit position of this epoch (0 unless synced)
    output logic bs_new_o,  // BIT_SYNC declared at this epoch
    // Status: contexts in use; whether a channel holds a context (register readback)
    output logic [NCTX-1:0] busy_o,
    input logic [CH_W-1:0] reg_chan_i,
    output logic reg_search_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = BS_LAT;
  // Stages that a start 7 or fewer cycles after the previous one would find busy.
  localparam int unsigned SPACE_CHK = (STAGES < LOCK_II - 1) ? STAGES : LOCK_II - 1;
  localparam int unsigned RAM_WORDS = NCTX * BS_ENTRIES;
  localparam int unsigned RAM_A_W = $clog2(RAM_WORDS);
  // RAM depth: RAM_WORDS words are used; a smaller array than a RAM macro is padded in depth
  // so that it maps onto one (acg_lock_pkg::ram_words).
  localparam int unsigned HE_WORDS = ram_words(RAM_WORDS, 2 * BS_E_W);
  localparam int unsigned HE_AW = $clog2(HE_WORDS);

  if ((NCTX < 2) || (NCTX > 16)) begin : g_ctx_check
    $error("acg_lock_bsync: BS_CTX must be 2 .. 16");
  end

  logic [STAGES:1] vq;
  logic [STAGES:0] v;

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
  // Context pool: busy and owner (control), context data (datapath).
  // ------------------------------------------------------------------------------------------
  logic             [NCTX-1:0] busy_q;
  logic             [CH_W-1:0] owner_q[NCTX];
  acg_lock_bs_ctx_t            ctx_q  [NCTX];
  logic             [ NCH-1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= run_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // r0: owner compare, allocation of the lowest free context, release by FIRST or BS_EN.
  // ------------------------------------------------------------------------------------------
  logic [ NCTX-1:0] own_raw;
  logic [ NCTX-1:0] own;
  logic [ NCTX-1:0] free;
  logic             have;
  logic             any_free;
  logic [CTX_W-1:0] own_idx;
  logic [CTX_W-1:0] free_idx;
  logic             need;
  logic             alloc;
  logic             active;
  logic [ NCTX-1:0] rel_start;
  logic [ NCTX-1:0] set_start;
  logic [ NCTX-1:0] rel_dec;
  logic [ NCTX-1:0] rel_stop;
  logic [     31:0] or4;
  logic             unused_lzc_empty;  // a zero input gives bitlen 0 through the count
  logic [      5:0] lz_s;
  logic [      5:0] bl_s;

  always_comb begin
    own_idx  = '0;
    free_idx = '0;
    any_free = 1'b0;
    for (int x = NCTX - 1; x >= 0; x--) begin
      own_raw[x] = busy_q[x] && (owner_q[x] == chan_i);
      free[x]    = !busy_q[x];
      if (own_raw[x]) begin
        own_idx = CTX_W'(x);
      end
      if (free[x]) begin
        free_idx = CTX_W'(x);
        any_free = 1'b1;
      end
    end
  end

  assign own       = first_i ? '0 : own_raw;
  assign have      = |own;
  assign need      = update_i && bs_en_i && !bit_sync_i && !bs_fail_i;
  assign alloc     = need && !have && any_free && run_q[chan_i];
  assign active    = need && (have || alloc);
  assign rel_start = first_i ? own_raw : ((update_i && have && !need) ? own : '0);
  assign set_start = alloc ? (NCTX'(1) << free_idx) : '0;

  for (genvar x = 0; x < NCTX; x++) begin : g_stop
    assign rel_stop[x] = busy_q[x] && !run_q[owner_q[x]];
  end

  assign or4  = {1'b0, li_sh_i} | {1'b0, lq_sh_i} | abs_i_i | abs_q_i;
  assign bl_s = 6'd32 - lz_s;

  acg_lzc #(
      .WIDTH(32)
  ) u_lzc_s (
      .in_i   (or4),
      .cnt_o  (lz_s),
      .empty_o(unused_lzc_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q | (v[0] ? set_start : '0)) &
          ~((v[0] ? rel_start : '0) | (v[6] ? rel_dec : '0) | rel_stop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int x = 0; x < NCTX; x++) begin
        owner_q[x] <= '0;
      end
    end else if (v[0] && alloc) begin
      owner_q[free_idx] <= chan_i;
    end
  end

  logic [CTX_W-1:0] idx_q;
  logic             active_q;
  logic             newc_q;
  logic [      4:0] s_calc_q;
  logic             update_q;
  logic             bit_sync_q;
  logic             bs_fail_q;
  logic [      4:0] bit_pos_q;
  logic [      4:0] nb_q;
  logic [      2:0] confirm_q;
  logic [      3:0] max_q;

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      idx_q      <= have ? own_idx : free_idx;
      active_q   <= active;
      newc_q     <= alloc;
      s_calc_q   <= (bl_s > 6'd10) ? 5'(bl_s - 6'd10) : '0;
      update_q   <= update_i;
      bit_sync_q <= bit_sync_i;
      bs_fail_q  <= bs_fail_i;
      bit_pos_q  <= bit_pos_i;
      nb_q       <= nb_i;
      confirm_q  <= confirm_i;
      max_q      <= max_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // r1: context (initial for a new one), I', Q', history and energy reads.
  // ------------------------------------------------------------------------------------------
  acg_lock_bs_ctx_t               cur;
  acg_lock_bs_ctx_t               cur_q;
  logic signed      [       15:0] ip_q;
  logic signed      [       15:0] qp_q;
  logic             [ BS_W_W-1:0] nbw_q;
  logic             [RAM_A_W-1:0] rd_addr;
  logic                           rd_en;
  logic             [       31:0] h_rd;
  logic             [       31:0] e_rd;

  always_comb begin
    if (newc_q) begin
      cur   = '0;
      cur.s = s_calc_q;
    end else begin
      cur = ctx_q[idx_q];
    end
  end

  assign rd_en   = v[1] && active_q && !newc_q;
  assign rd_addr = {idx_q, cur.k};

  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      cur_q <= cur;
      ip_q  <= ssat16_shr(i_p_i, cur.s);
      qp_q  <= ssat16_shr(q_p_i, cur.s);
      nbw_q <= BS_W_W'(nb_q * win_i);
    end
  end

  // ------------------------------------------------------------------------------------------
  // r2: oldest window entry out, newest in; r3, r4: window energy; r5: E[k].
  // ------------------------------------------------------------------------------------------
  logic signed [      15:0] h_i;
  logic signed [      15:0] h_q;
  logic signed [  SI_W-1:0] sx_new_q;
  logic signed [  SI_W-1:0] sy_new_q;
  logic        [BS_E_W-1:0] e_old_q;
  logic                     win_q;
  logic        [  SQ_W-1:0] sxx_q;
  logic        [  SQ_W-1:0] syy_q;
  logic        [      25:0] en_q;
  logic        [BS_E_W-1:0] e_new_q;
  logic        [      41:0] sq_sum;
  logic        [      15:0] unused_sq_lo;  // below the >> 16 of the window energy
  logic        [  BS_E_W:0] e_sum;

  // H[k] and E[k] count only once written in this search (j >= NB, w >= NB).
  assign h_i = (5'(cur_q.j) >= nb_q) ? $signed(h_rd[31:16]) : '0;
  assign h_q = (5'(cur_q.j) >= nb_q) ? $signed(h_rd[15:0]) : '0;

  always_ff @(posedge clk_i) begin
    if (v[2]) begin
      sx_new_q <= cur_q.sx + SI_W'(ip_q) - SI_W'(h_i);
      sy_new_q <= cur_q.sy + SI_W'(qp_q) - SI_W'(h_q);
      e_old_q  <= (cur_q.w >= BS_W_W'(nb_q)) ? e_rd : '0;
      win_q    <= (6'(cur_q.j) + 6'd1) >= 6'(nb_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[3]) begin
      sxx_q <= sq_i_i;
      syy_q <= sq_q_i;
    end
  end

  assign sq_use_o     = v[3];
  assign sq_i_o       = sx_new_q;
  assign sq_q_o       = sy_new_q;
  assign sq_sum       = 42'(sxx_q) + 42'(syy_q);
  assign unused_sq_lo = sq_sum[15:0];

  always_ff @(posedge clk_i) begin
    if (v[4]) begin
      en_q <= sq_sum[41:16];
    end
  end

  assign e_sum = {1'b0, e_old_q} + (BS_E_W + 1)'(en_q);

  always_ff @(posedge clk_i) begin
    if (v[5]) begin
      e_new_q <= e_sum[BS_E_W] ? '1 : e_sum[BS_E_W-1:0];
    end
  end

  // History and energy entries share one RAM word {H[k], E[k]}, both written at r6: the
  // next request reads at its r1, 8 cycles after this one's r1 at the earliest, and reads
  // another context's words until this channel's next request. I', Q' (registered at r1)
  // and the read word hold until the next request's r1. Before the first complete window of
  // a context no energy is computed and the word read is written back; when no word was
  // read (a new context) that energy is stale, but every E[k] is written by the first NB
  // windows of a search, before it is counted (w >= NB).
  logic [2*BS_E_W-1:0] he_rd;
  logic [  BS_E_W-1:0] e_wr;

  assign e_wr = win_q ? e_new_q : e_rd;

  acg_ram_1r1w #(
      .WORDS(HE_WORDS),
      .WIDTH(2 * BS_E_W)
  ) u_hist_energy (
      .clk_i    (clk_i),
      .wr_en_i  (v[6] && active_q),
      .wr_addr_i(HE_AW'({idx_q, cur_q.k})),
      .wr_data_i({ip_q, qp_q, e_wr}),
      .rd_en_i  (rd_en),
      .rd_addr_i(HE_AW'(rd_addr)),
      .rd_data_o(he_rd)
  );

  assign h_rd = he_rd[2*BS_E_W-1:BS_E_W];
  assign e_rd = he_rd[BS_E_W-1:0];

  // ------------------------------------------------------------------------------------------
  // r6: running maximum, end of search, decision, context write.
  // ------------------------------------------------------------------------------------------
  logic             [BS_W_W-1:0] fin0;
  logic                          in_final;
  logic                          upd_max;
  logic             [       4:0] h_new;
  logic                          last;
  logic             [       2:0] conf_new;
  logic             [       3:0] srch_new;
  logic                          sync;
  logic                          fail;
  logic signed      [       6:0] d_pos;
  logic             [       4:0] pos_dec;
  logic             [       4:0] pos_inc;
  acg_lock_bs_ctx_t              nxt;

  assign fin0     = nbw_q - BS_W_W'(nb_q);
  assign in_final = win_q && (cur_q.w >= fin0);
  assign upd_max  = in_final && ((cur_q.w == fin0) || (e_new_q > cur_q.e_max));
  assign h_new    = upd_max ? cur_q.k : cur_q.h;
  assign last     = win_q && ((cur_q.w + 1'b1) == nbw_q);
  assign conf_new = (h_new != cur_q.prev_h) ? 3'd1 : ((cur_q.conf == '1) ? '1 : cur_q.conf + 1'b1);
  assign srch_new = (cur_q.srch == '1) ? '1 : cur_q.srch + 1'b1;
  assign sync     = active_q && last && (conf_new >= confirm_q);
  assign fail     = active_q && last && !sync && (srch_new == max_q);
  assign d_pos    = $signed({2'b00, cur_q.k}) - $signed({2'b00, h_new}) - 7'sd1;
  assign pos_dec  = (d_pos < 0) ? 5'(d_pos + $signed({2'b00, nb_q})) : 5'(d_pos);
  assign pos_inc  = ((6'(bit_pos_q) + 6'd1) >= 6'(nb_q)) ? '0 : bit_pos_q + 5'd1;
  assign rel_dec  = (sync || fail) ? (NCTX'(1) << idx_q) : '0;

  always_comb begin
    nxt       = cur_q;
    nxt.k     = ((6'(cur_q.k) + 6'd1) >= 6'(nb_q)) ? '0 : cur_q.k + 5'd1;
    nxt.j     = (cur_q.j == '1) ? cur_q.j : cur_q.j + 5'd1;
    nxt.sx    = sx_new_q;
    nxt.sy    = sy_new_q;
    nxt.e_max = upd_max ? e_new_q : cur_q.e_max;
    nxt.h     = h_new;
    if (last) begin
      nxt.w      = '0;
      nxt.conf   = conf_new;
      nxt.prev_h = h_new;
      nxt.srch   = srch_new;
    end else if (win_q) begin
      nxt.w = cur_q.w + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[6] && active_q) begin
      ctx_q[idx_q] <= nxt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[6]) begin
      if (active_q) begin
        bit_sync_o <= sync;
        bs_fail_o  <= fail;
        bit_pos_o  <= sync ? pos_dec : '0;
        bs_new_o   <= sync;
      end else begin
        bit_sync_o <= bit_sync_q;
        bs_fail_o  <= bs_fail_q;
        bit_pos_o  <= bit_sync_q ? (update_q ? pos_inc : bit_pos_q) : '0;
        bs_new_o   <= 1'b0;
      end
    end
  end

  assign valid_o = v[STAGES];
  assign busy_o  = busy_q;

  always_comb begin
    reg_search_o = 1'b0;
    for (int x = 0; x < NCTX; x++) begin
      reg_search_o |= busy_q[x] && (owner_q[x] == reg_chan_i);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[SPACE_CHK:1] == '0))
  else $error("acg_lock_bsync: starts closer than 8 cycles");

  // A channel holds at most one context.
  a_one_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v[0] |-> $onehot0(own_raw))
  else $error("acg_lock_bsync: a channel holds more than one context");

  a_no_sync_with_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v[0] && (bit_sync_i || bs_fail_i) |-> !have)
  else $error("acg_lock_bsync: a synchronized or failed channel holds a context");

  a_pos_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (bit_pos_o < nb_q))
  else $error("acg_lock_bsync: bit position out of range");

  // Cover points
  cp_bsync_found :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[6] && sync);

  cp_bsync_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[6] && fail);

  cp_bsync_ctx_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[0] && need && !have && !alloc);

  cp_bsync_ctx_release_on_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rel_stop);
`endif

endmodule
