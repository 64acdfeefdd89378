// acg_acq_rd: input reader of the group-correlator acquisition engine.
// Function: reads the pass's band from its first input sample in streams of up to 64 words
//   (shorter near the pass end, from an upper bound of the samples still needed) and, per
//   word of 8 samples (formats chapter, section Acquisition engine): levels, coarse carrier
//   removal (psi[n] = n FW, k = psi >> 26, shared COS/SIN table), integrate and dump with the
//   code-rate NCO (RES + DS, one dump at most per sample, up to 8 per word), requantization
//   q() and compaction of the decimated samples, in order, onto the output. It counts blocks
//   of N decimated samples, gives with every block end the next block's theta1 = nk DOP_STEP
//   (nk its first input sample) and ends the pass at the MP-th dump (MP = COH NONCOH N): the
//   rest of that word is dropped, end_o takes the next input sample and the residue, and
//   the port's open streams are cancelled (sb_cmd_cancel_o), also those waiting for samples
//   not yet written. A word with overrun that the pass needs pulses ovr_o and drops the
//   pass, as abort_i does; both cancel the streams the same way.
// Latency: 8 pipeline stages from the read port to out_*; one word a cycle at most. start_i
//   in cycle T loads the pass (fields stable from T to the pass end); commands from T + 2.
// Handshakes: read port command and data valid/ready; out_valid_o/out_ready_i: the pipeline
//   holds while out_valid_o is high and out_ready_i is low. wait_o (level): the pass needs
//   a word and has room for it, a stream is open past the port's first-word latency and no
//   word arrives (the writer has not written it yet).
module acg_acq_rd #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               cmd_t  = acg_pkg::acg_sbuf_cmd_t,
    parameter  type               data_t = acg_pkg::acg_sbuf_data_t,
    localparam int unsigned       N      = CFG.acq_taps,
    localparam int unsigned       ZW     = acg_acq_pkg::ZQ_W,
    localparam int unsigned       W      = acg_pkg::SMP_PER_WORD,
    localparam int unsigned       CNT_W  = $clog2(W + 1)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Pass start and fields (stable from start_i to the end of the pass)
    input logic start_i,
    input logic [acg_pkg::PORT_ID_W-1:0] band_i,
    input logic [acg_pkg::SIDX_W-1:0] sidx_i,
    input logic [acg_pkg::NCO_W-1:0] res0_i,
    input logic [acg_pkg::NCO_W-1:0] ds_i,
    input logic [acg_pkg::NCO_W-1:0] fw_i,
    input logic [acg_pkg::NCO_W-1:0] dop_i,
    input logic [3:0] rq_shift_i,
    input logic [7:0] coh_i,
    input logic [15:0] noncoh_i,
    // Drop the pass
    input logic abort_i,
    // Sample-buffer read port
    output logic sb_cmd_valid_o,
    input logic sb_cmd_ready_i,
    output cmd_t sb_cmd_o,
    output logic sb_cmd_cancel_o,
    input logic sb_data_valid_i,
    output logic sb_data_ready_o,
    input data_t sb_data_i,
    // Decimated samples of one word, compacted ([r][0] I, [r][1] Q for r < out_cnt_o)
    output logic out_valid_o,
    input logic out_ready_i,
    output logic [CNT_W-1:0] out_cnt_o,
    output logic signed [W-1:0][1:0][ZW-1:0] out_smp_o,
    output logic out_bnd_o,  // a block ends in the word
    output logic [acg_pkg::NCO_W-1:0] out_theta_o,  // theta1 of the next block
    // Pass result and events
    output acg_acq_pkg::acg_acq_rd_end_t end_o,
    output logic ovr_o,
    output logic wait_o
);

  import acg_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (N < 32) || ((N % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_rd: invalid configuration (taps even, at least 32)");
  end

  localparam int unsigned STREAM_WORDS = 64;  // longest read command, words
  localparam int unsigned SW_W = $clog2(STREAM_WORDS + 1);
  localparam int unsigned REM_W = 32;  // dumps still needed by the pass
  localparam int unsigned SH_W = 6;  // 1 .. 32
  localparam int unsigned UB_W = 12;  // bound of the samples still needed, saturated
  localparam int unsigned UB_MAX = 2047;  // saturation: more than 64 words in any case
  localparam int unsigned WC_W = 10;  // word counts, modulo 1024 (differences stay small)
  localparam logic [5:0] K_ONE = 6'd32;  // k for DS a power of two
  localparam int unsigned SB_LAT = 8;  // port's first-word latency after the command, cycles
  localparam int unsigned LV_W = 5;  // sample level, -15 .. +15
  localparam int unsigned K_W = 6;  // table index
  localparam int unsigned TAB_W = 8;  // table value
  localparam int unsigned Y_W = acg_acq_pkg::Y_W;  // mixed sample component
  localparam int unsigned SEG_W = Y_W + 3;  // sum of up to 8 mixed samples
  localparam int unsigned IAD_W = 32;  // integrate-and-dump sum across words
  localparam int unsigned T_W = NCO_W + 3;  // RES + up to 8 DS
  localparam int unsigned WIDX_W = SIDX_W - 3;  // word index within the pass
  localparam int unsigned RK_W = 3;  // rank of a dump within the word
  localparam int unsigned MB_W = $clog2(N) + 1;  // dumps in the current block, plus a word
  localparam int unsigned NB_W = 24;  // blocks of the pass
  localparam int unsigned LAT_W = $clog2(SB_LAT + 1);

  typedef enum logic [1:0] {
    RD_IDLE  = 2'd0,  // no pass, no stream
    RD_PREP  = 2'd3,  // one cycle: the first stream length from the pass's dump count
    RD_RUN   = 2'd1,  // reading the pass
    RD_DRAIN = 2'd2   // after a pass end: its streams cancelled, until the port is free
  } rd_e;

  typedef logic signed [LV_W-1:0] lv_t;
  typedef logic signed [TAB_W-1:0] tab_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [SEG_W-1:0] seg_t;
  typedef logic signed [IAD_W-1:0] acc_t;
  typedef logic signed [ZW-1:0] z_t;

  // Level of a stored component code (formats chapter, section Sample levels).
  function automatic lv_t level(acg_smp_code_t c);
    logic [LV_W-1:0] mag;
    if (CFG.smp_bits == 4) begin
      mag = {1'b0, c.mag, 1'b1};
    end else begin
      mag = {3'b000, c.mag[2], 1'b1};
    end
    return c.sign ? -$signed(mag) : $signed(mag);
  endfunction

  // x k mod 2^w for k = 0 .. 8, one adder at most.
  function automatic logic [T_W-1:0] mul_small(logic [T_W-1:0] x, int unsigned k);
    unique case (k)
      0:       return '0;
      1:       return x;
      2:       return x << 1;
      3:       return (x << 1) + x;
      4:       return x << 2;
      5:       return (x << 2) + x;
      6:       return (x << 2) + (x << 1);
      7:       return (x << 3) - x;
      default: return x << 3;
    endcase
  endfunction

  // q(a) = ssat_4(s == 0 ? a : rhu(a, s)) with rhu(a, s) = ((a >>> (s - 1)) + 1) >>> 1; the
  // shifted value is clamped to 5 bits first, which keeps the result.
  function automatic z_t requant_acc(acc_t a, logic [3:0] s);
    acc_t              b;
    logic signed [5:0] c;
    logic signed [5:0] r;
    b = (s == 4'd0) ? a : (a >>> (s - 4'd1));
    if (b > 15) begin
      c = 6'sd15;
    end else if (b < -16) begin
      c = -6'sd16;
    end else begin
      c = 6'(b);
    end
    r = (s == 4'd0) ? c : ((c + 6'sd1) >>> 1);
    if (r > 7) begin
      r = 6'sd7;
    end else if (r < -7) begin
      r = -6'sd7;
    end
    return z_t'(r);
  endfunction

  function automatic z_t requant_seg(seg_t a, logic [3:0] s);
    seg_t              b;
    logic signed [5:0] c;
    logic signed [5:0] r;
    b = (s == 4'd0) ? a : (a >>> (s - 4'd1));
    if (b > 15) begin
      c = 6'sd15;
    end else if (b < -16) begin
      c = -6'sd16;
    end else begin
      c = 6'(b);
    end
    r = (s == 4'd0) ? c : ((c + 6'sd1) >>> 1);
    if (r > 7) begin
      r = 6'sd7;
    end else if (r < -7) begin
      r = -6'sd7;
    end
    return z_t'(r);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Pass constants: multiples of the carrier word, the step and the bin step
  // ------------------------------------------------------------------------------------------
  logic [   W-1:0][NCO_W-1:0] fw_mul_q;  // i FW, i = 0 .. 7
  logic [   W-1:0][  T_W-1:0] ds_mul_q;  // (i + 1) DS, i = 0 .. 7
  logic [     W:0][NCO_W-1:0] dop_mul_q;  // i DOP_STEP, i = 0 .. 8
  logic [NB_W-1:0]            nb_last_q;  // blocks of the pass less one
  logic [SH_W-1:0]            ds_sh_q;  // 32 - floor(log2 DS)
  logic [     5:0]            ds_k_q;  // at most 2^sh k / 32 input samples per dump

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int i = 0; i < W; i++) begin
        fw_mul_q[i] <= NCO_W'(mul_small(T_W'(fw_i), i));
        ds_mul_q[i] <= mul_small(T_W'(ds_i), i + 1);
      end
      for (int i = 0; i <= W; i++) begin
        dop_mul_q[i] <= NCO_W'(mul_small(T_W'(dop_i), i));
      end
      nb_last_q <= NB_W'(coh_i * noncoh_i) - NB_W'(1);
      ds_sh_q   <= SH_W'(32);
      ds_k_q    <= K_ONE;
      for (int b = 0; b < NCO_W; b++) begin
        if (ds_i[b]) begin
          ds_sh_q <= SH_W'(NCO_W - b);
          // DS >= 2^b (1 + m / 8) with m the three bits below the leading one: at most
          // 2^sh 8 / (8 + m) <= 2^sh k / 32 input samples per dump.
          if (b >= 3) begin
            unique case ({
              ds_i[(b>=3)?b-1 : 0], ds_i[(b>=3)?b-2 : 0], ds_i[(b>=3)?b-3 : 0]
            })
              3'd0:    ds_k_q <= 6'd32;
              3'd1:    ds_k_q <= 6'd29;
              3'd2:    ds_k_q <= 6'd26;
              3'd3:    ds_k_q <= 6'd24;
              3'd4:    ds_k_q <= 6'd22;
              3'd5:    ds_k_q <= 6'd20;
              3'd6:    ds_k_q <= 6'd19;
              default: ds_k_q <= 6'd18;
            endcase
          end else begin
            ds_k_q <= K_ONE;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // State, read commands and stream tracking
  // ------------------------------------------------------------------------------------------
  rd_e                  state_q;
  rd_e                  state_d;
  logic                 run_pend_q;  // a pass waits for the open stream's drain
  logic                 cmd_pend_q;
  logic [          1:0] open_q;  // streams accepted by the port and not yet ended (0 .. 2)
  logic                 ovr_seen_q;  // an overrun word was taken; no further command
  logic [   SIDX_W-1:0] next_cmd_q;
  logic [    LAT_W-1:0] lat_q;
  logic                 take;
  logic                 take_pass;
  logic                 adv;  // the pipeline moves
  logic                 done_evt;  // the pass's last dump leaves stage 1
  logic                 ovr_evt;  // a word the pass needs has overrun
  logic                 flush;  // the pass ends or is dropped: empty the pipeline head
  logic                 strm_busy;
  logic                 cmd_raise;
  logic [     SW_W-1:0] words_now;  // stream length for the present dump count
  logic [     UB_W-1:0] ub_q;  // samples still needed after word ub_wcnt_q, at most
  logic [     WC_W-1:0] ub_wcnt_q;
  logic [     WC_W-1:0] w_iss_q;  // words of the commands raised in the pass (low bits)
  logic [     WC_W-1:0] w_cnt_q;  // words counted by stage 1 (low bits)
  logic [     SW_W-1:0] cmd_words_q;  // the pending command: length, first sample, band
  logic [   SIDX_W-1:0] cmd_start_q;
  logic [PORT_ID_W-1:0] cmd_band_q;
  logic [    REM_W-1:0] rem_q;  // dumps the pass still needs (counted in stage 1)

  assign strm_busy = cmd_pend_q || (open_q != '0);
  assign sb_data_ready_o = (open_q != '0) && ((state_q == RD_DRAIN) ||
                                           ((state_q == RD_RUN) && adv && !ovr_seen_q));
  assign take = sb_data_valid_i && sb_data_ready_o;
  assign take_pass = take && (state_q == RD_RUN);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RD_IDLE: begin
        if (start_i) begin
          state_d = strm_busy ? RD_DRAIN : RD_PREP;
        end
      end
      RD_PREP: begin
        state_d = abort_i ? RD_IDLE : RD_RUN;
      end
      RD_RUN: begin
        if (flush) begin
          state_d = RD_DRAIN;
        end
      end
      RD_DRAIN: begin
        if (!strm_busy) begin
          state_d = (run_pend_q || start_i) ? RD_PREP : RD_IDLE;
        end
      end
      default: state_d = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= RD_IDLE;
      run_pend_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start_i && (state_q != RD_IDLE || strm_busy)) begin
        run_pend_q <= 1'b1;
      end else if (abort_i || (state_d != RD_DRAIN)) begin
        run_pend_q <= 1'b0;
      end
    end
  end

  // Streams: the next command is offered as soon as the previous one is accepted; the port
  // takes it while the previous stream's words are still delivered (or, on a port that serves
  // one stream at a time, after its last word), so at most two streams are open. A cancel
  // ends them all and refuses the pending command in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_pend_q <= 1'b0;
      open_q     <= '0;
      lat_q      <= '0;
    end else if (sb_cmd_cancel_o) begin
      cmd_pend_q <= 1'b0;
      open_q     <= '0;
      lat_q      <= '0;
    end else begin
      if (sb_cmd_valid_o && sb_cmd_ready_i) begin
        cmd_pend_q <= 1'b0;
      end else if (cmd_raise) begin
        cmd_pend_q <= 1'b1;
      end
      if ((sb_cmd_valid_o && sb_cmd_ready_i) && !(take && sb_data_i.last)) begin
        open_q <= open_q + 1'b1;
      end else if (!(sb_cmd_valid_o && sb_cmd_ready_i) && (take && sb_data_i.last)) begin
        open_q <= open_q - 1'b1;
      end
      if (sb_cmd_valid_o && sb_cmd_ready_i) begin
        lat_q <= LAT_W'(SB_LAT);
      end else if (lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_seen_q <= 1'b0;
    end else if (start_i) begin
      ovr_seen_q <= 1'b0;
    end else if (take_pass && sb_data_i.overrun) begin
      ovr_seen_q <= 1'b1;
    end
  end

  // None while the words already requested cover what the pass can still need. A full
  // stream is offered during the previous one; a shorter (last) one only with the previous
  // stream's last word, when the bound is tightest.
  assign cmd_raise = (state_q == RD_RUN) && !ovr_seen_q && !flush && !cmd_pend_q &&
      (words_now != '0) && ((open_q == '0) || ((open_q == 2'd1) &&
      ((words_now == SW_W'(STREAM_WORDS)) || (take && sb_data_i.last))));

  // Stream length: 64 words, fewer near the pass end, so that as little as possible of the
  // last stream lies beyond the pass's last dump (its drain waits for the writer). The r-th
  // dump from any residue comes within ceil(r 2^32 / DS) input samples, and 2^32 / DS <=
  // 2^sh k / 32. ub_q bounds the samples still needed after the words counted by stage 1
  // (taken at the same time as rem_q); the words taken since (at most a few, in stages 0 and
  // 1 or at the port) are subtracted. The bound is exact for DS a power of two and at most
  // 6 % long otherwise; a short one would cost a command, never data.
  always_ff @(posedge clk_i) begin
    logic [NCO_W+15:0] full;
    full = ((((NCO_W + 16)'(rem_q[9:0]) * (NCO_W + 16)'(ds_k_q)) << ds_sh_q) +
            (NCO_W + 16)'(31)) >> 5;
    if ((rem_q >= REM_W'(1024)) || (full >= (NCO_W + 16)'(UB_MAX))) begin
      ub_q <= UB_W'(UB_MAX);
    end else begin
      ub_q <= UB_W'(full);
    end
    ub_wcnt_q <= w_cnt_q;
  end

  always_comb begin
    logic [UB_W-1:0] need_w;  // words needed after the counted ones
    logic [WC_W-1:0] ahead;  // words taken or requested beyond the counted ones
    need_w = (ub_q + UB_W'(W - 1)) >> 3;
    ahead  = w_iss_q - ub_wcnt_q;
    if (need_w <= UB_W'(ahead)) begin
      words_now = '0;
    end else if (need_w - UB_W'(ahead) >= UB_W'(STREAM_WORDS)) begin
      words_now = SW_W'(STREAM_WORDS);
    end else begin
      words_now = SW_W'(need_w - UB_W'(ahead));
    end
  end

  // The command is formed when it is raised and held in its own registers: a pass may end
  // or be dropped and the next one start while it waits for the port.
  always_ff @(posedge clk_i) begin
    if (cmd_raise) begin
      cmd_words_q <= words_now;
      cmd_start_q <= next_cmd_q;
      cmd_band_q  <= band_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_iss_q <= '0;
    end else if (start_i) begin
      w_iss_q <= '0;
    end else if (cmd_raise) begin
      w_iss_q <= w_iss_q + WC_W'(words_now);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      next_cmd_q <= sidx_i;
    end else if (cmd_raise) begin
      next_cmd_q <= next_cmd_q + (SIDX_W'(words_now) << 3);
    end
  end

  always_comb begin
    sb_cmd_o       = '0;
    sb_cmd_o.band  = cmd_band_q;
    sb_cmd_o.start = cmd_start_q;
    sb_cmd_o.words = SBUF_LEN_W'(cmd_words_q);
  end
  assign sb_cmd_valid_o = cmd_pend_q;

  assign wait_o = (open_q != '0) && (lat_q == '0) && !sb_data_valid_i &&
      (((state_q == RD_RUN) && adv && !ovr_seen_q) || ((state_q == RD_DRAIN) && run_pend_q));

  assign flush = abort_i || ovr_evt || done_evt;
  // Every end of a pass cancels the port's streams: the words after the pass's last needed
  // word are never used, and a stream waiting for samples not yet written would otherwise
  // hold the port until the writer reaches them.
  assign sb_cmd_cancel_o = flush;
  assign ovr_o = ovr_evt;

  // ------------------------------------------------------------------------------------------
  // Stage 0: word register; carrier table indices and dumps from the word's base values
  // ------------------------------------------------------------------------------------------
  logic                              v0_q;
  acg_smp_iq_t [     W-1:0]          smp0_q;
  logic                              ovr0_q;
  logic        [ NCO_W-1:0]          ph_q;  // n FW at the word's first sample
  logic        [ NCO_W-1:0]          res_q;  // residue before the word's first sample
  logic        [ NCO_W-1:0]          th_q;  // n DOP_STEP at the word's first sample
  logic        [WIDX_W-1:0]          widx_q;  // word index within the pass
  lv_t         [     W-1:0][    1:0] lv0;
  logic        [     W-1:0][K_W-1:0] k0;
  logic        [     W-1:0]          dump0;
  logic        [     W-1:0][    2:0] carry0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q <= 1'b0;
    end else if (flush || start_i) begin
      v0_q <= 1'b0;
    end else if (adv) begin
      v0_q <= take_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_pass) begin
      smp0_q <= sb_data_i.smp;
      ovr0_q <= sb_data_i.overrun;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ph_q   <= '0;
      res_q  <= res0_i;
      th_q   <= '0;
      widx_q <= '0;
    end else if (adv && v0_q) begin
      ph_q   <= ph_q + (fw_i << 3);
      res_q  <= res_q + ds_mul_q[W-1][NCO_W-1:0];
      th_q   <= th_q + dop_mul_q[W];
      widx_q <= widx_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      lv0[i][0] = level(smp0_q[i].i);
      lv0[i][1] = level(smp0_q[i].q);
      k0[i]     = K_W'((ph_q + fw_mul_q[i]) >> (NCO_W - K_W));
      carry0[i] = 3'((T_W'(res_q) + ds_mul_q[i]) >> NCO_W);
      dump0[i]  = (carry0[i] != ((i == 0) ? 3'd0 : carry0[(i==0)?0 : i-1]));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 1: table values; dump ranks, block ends and the pass end
  // ------------------------------------------------------------------------------------------
  logic                        v1_q;
  lv_t  [     W-1:0][     1:0] lv1_q;
  logic [     W-1:0][ K_W-1:0] k1_q;
  logic [     W-1:0]           dump1_q;
  logic                        ovr1_q;
  logic [ NCO_W-1:0]           res1_q;
  logic [ NCO_W-1:0]           th1_q;
  logic [WIDX_W-1:0]           widx1_q;
  logic [  MB_W-1:0]           mb_q;  // dumps of the current block so far
  logic [  NB_W-1:0]           bc_q;  // blocks completed
  logic [     W-1:0][RK_W-1:0] rk1;
  logic [ CNT_W-1:0]           cnt1;
  logic [    MB_W:0]           mb_sum;
  logic                        bnd1;
  logic [  RK_W-1:0]           rb1;  // rank of the block's last dump
  logic [  RK_W-1:0]           ib1;  // its position in the word
  logic                        last1;
  logic [     W-1:0]           dm1;  // dumps that belong to the pass

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else if (flush || start_i) begin
      v1_q <= 1'b0;
    end else if (adv) begin
      v1_q <= v0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v0_q) begin
      lv1_q   <= lv0;
      k1_q    <= k0;
      dump1_q <= dump0;
      ovr1_q  <= ovr0_q;
      res1_q  <= res_q;
      th1_q   <= th_q;
      widx1_q <= widx_q;
    end
  end

  always_comb begin
    rk1  = '0;
    cnt1 = '0;
    for (int i = 0; i < W; i++) begin
      rk1[i] = RK_W'(cnt1);
      cnt1   = cnt1 + CNT_W'(dump1_q[i]);
    end
  end

  assign mb_sum = (MB_W + 1)'(mb_q) + (MB_W + 1)'(cnt1);
  assign bnd1   = v1_q && (mb_sum >= (MB_W + 1)'(N));
  assign rb1    = RK_W'((MB_W + 1)'(N - 1) - (MB_W + 1)'(mb_q));
  assign last1  = bnd1 && (bc_q == nb_last_q);

  always_comb begin
    ib1 = '0;
    for (int i = 0; i < W; i++) begin
      if (dump1_q[i] && (rk1[i] == rb1)) begin
        ib1 = ib1 | RK_W'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      dm1[i] = dump1_q[i] && (!last1 || (rk1[i] <= rb1));
    end
  end

  assign ovr_evt  = v1_q && ovr1_q;
  assign done_evt = adv && last1 && !ovr1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q <= '0;
    end else if (start_i) begin
      rem_q <= REM_W'(coh_i * noncoh_i) * REM_W'(N);
    end else if (adv && v1_q) begin
      rem_q <= rem_q - REM_W'(cnt1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_cnt_q <= '0;
    end else if (start_i) begin
      w_cnt_q <= '0;
    end else if (adv && v1_q) begin
      w_cnt_q <= WC_W'(widx1_q) + WC_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_q <= '0;
      bc_q <= '0;
    end else if (start_i) begin
      mb_q <= '0;
      bc_q <= '0;
    end else if (adv && v1_q) begin
      mb_q <= bnd1 ? MB_W'(mb_sum - (MB_W + 1)'(N)) : MB_W'(mb_sum);
      bc_q <= bc_q + NB_W'(bnd1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 2: carrier removal; next block's theta1; the pass's end state
  // ------------------------------------------------------------------------------------------
  logic                                                v2_q;
  lv_t                          [     W-1:0][     1:0] lv2_q;
  tab_t                         [     W-1:0][     1:0] cs2_q;  // [i][0] COS, [i][1] SIN
  logic                         [     W-1:0]           dm2_q;
  logic                         [     W-1:0][RK_W-1:0] rk2_q;
  logic                                                bnd2_q;
  logic                                                last2_q;
  logic                         [  RK_W-1:0]           ib2_q;
  logic                         [ NCO_W-1:0]           res2_q;
  logic                         [ NCO_W-1:0]           th2_q;
  logic                         [WIDX_W-1:0]           widx2_q;
  y_t                           [     W-1:0][     1:0] y2;
  acg_acq_pkg::acg_acq_rd_end_t                        end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v2_q <= 1'b0;
    end else if (adv) begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v1_q) begin
      lv2_q <= lv1_q;
      for (int i = 0; i < W; i++) begin
        cs2_q[i][0] <= cos_tab64(k1_q[i]);
        cs2_q[i][1] <= cos_tab64(k1_q[i] + K_W'(48));
      end
      dm2_q   <= dm1;
      rk2_q   <= rk1;
      bnd2_q  <= bnd1;
      last2_q <= last1;
      ib2_q   <= ib1;
      res2_q  <= res1_q;
      th2_q   <= th1_q;
      widx2_q <= widx1_q;
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      y2[i][0] = y_t'($signed(lv2_q[i][0])) * y_t'($signed(cs2_q[i][0])) +
          y_t'($signed(lv2_q[i][1])) * y_t'($signed(cs2_q[i][1]));
      y2[i][1] = y_t'($signed(lv2_q[i][1])) * y_t'($signed(cs2_q[i][0])) -
          y_t'($signed(lv2_q[i][0])) * y_t'($signed(cs2_q[i][1]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v2_q && last2_q) begin
      end_q.res       <= res2_q + ds_mul_q[ib2_q][NCO_W-1:0];
      end_q.next_sidx <= sidx_i + {widx2_q, 3'b000} + SIDX_W'(ib2_q) + SIDX_W'(1);
    end
  end

  assign end_o = end_q;

  // ------------------------------------------------------------------------------------------
  // Stage 3: prefix sums of the mixed samples within the word
  // ------------------------------------------------------------------------------------------
  logic                       v3_q;
  y_t   [    W-1:0][     1:0] y3_q;
  logic [    W-1:0]           dm3_q;
  logic [    W-1:0][RK_W-1:0] rk3_q;
  logic                       bnd3_q;
  logic [NCO_W-1:0]           thn3_q;
  seg_t [    W-1:0][     1:0] pre3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v3_q <= 1'b0;
    end else if (adv) begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v2_q) begin
      y3_q   <= y2;
      dm3_q  <= dm2_q;
      rk3_q  <= rk2_q;
      bnd3_q <= bnd2_q;
      thn3_q <= th2_q + dop_mul_q[{1'b0, ib2_q}+4'd1];
    end
  end

  // Three levels of a parallel prefix (distances 1, 2, 4).
  always_comb begin
    seg_t [W-1:0][1:0] l1;
    seg_t [W-1:0][1:0] l2;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < W; i++) begin
        l1[i][c] = seg_t'(y3_q[i][c]) + ((i >= 1) ? seg_t'(y3_q[(i>=1)?i-1 : 0][c]) : '0);
      end
      for (int i = 0; i < W; i++) begin
        l2[i][c] = l1[i][c] + ((i >= 2) ? l1[(i>=2)?i-2 : 0][c] : '0);
      end
      for (int i = 0; i < W; i++) begin
        pre3[i][c] = l2[i][c] + ((i >= 4) ? l2[(i>=4)?i-4 : 0][c] : '0);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 4: integrate and dump (sums of the samples of each decimated sample)
  // ------------------------------------------------------------------------------------------
  logic                       v4_q;
  seg_t [    W-1:0][     1:0] pre4_q;
  logic [    W-1:0]           dm4_q;
  logic [    W-1:0][RK_W-1:0] rk4_q;
  logic                       bnd4_q;
  logic [NCO_W-1:0]           thn4_q;
  acc_t [      1:0]           acc_q;  // sum since the last dump
  logic [    W-1:0]           first4;  // the word's first dump
  seg_t [    W-1:0][     1:0] seg4;  // sums of the dumps after the first one
  acc_t [      1:0]           afirst4;  // sum of the first dump
  acc_t [      1:0]           acc_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v4_q <= 1'b0;
    end else if (adv) begin
      v4_q <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v3_q) begin
      pre4_q <= pre3;
      dm4_q  <= dm3_q;
      rk4_q  <= rk3_q;
      bnd4_q <= bnd3_q;
      thn4_q <= thn3_q;
    end
  end

  always_comb begin
    logic       any;
    seg_t [1:0] prev;
    any    = 1'b0;
    prev   = '0;
    first4 = '0;
    seg4   = '0;
    for (int i = 0; i < W; i++) begin
      first4[i] = dm4_q[i] && !any;
      for (int c = 0; c < 2; c++) begin
        seg4[i][c] = pre4_q[i][c] - prev[c];
      end
      if (dm4_q[i]) begin
        any  = 1'b1;
        prev = pre4_q[i];
      end
    end
    for (int c = 0; c < 2; c++) begin
      seg_t sel_first;
      seg_t tail;  // samples after the word's last dump
      sel_first = '0;
      for (int i = 0; i < W; i++) begin
        if (first4[i]) begin
          sel_first = sel_first | pre4_q[i][c];
        end
      end
      tail       = pre4_q[W-1][c] - prev[c];
      afirst4[c] = acc_q[c] + acc_t'(sel_first);
      acc_d[c]   = any ? acc_t'(tail) : acc_q[c] + acc_t'(pre4_q[W-1][c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= '0;
    end else if (adv && v4_q) begin
      acc_q <= acc_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 5: requantization
  // ------------------------------------------------------------------------------------------
  logic                       v5_q;
  seg_t [    W-1:0][     1:0] seg5_q;
  acc_t [      1:0]           afirst5_q;
  logic [    W-1:0]           first5_q;
  logic [    W-1:0]           dm5_q;
  logic [    W-1:0][RK_W-1:0] rk5_q;
  logic                       bnd5_q;
  logic [NCO_W-1:0]           thn5_q;
  z_t   [    W-1:0][     1:0] z5;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v5_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v5_q <= 1'b0;
    end else if (adv) begin
      v5_q <= v4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v4_q) begin
      seg5_q    <= seg4;
      afirst5_q <= afirst4;
      first5_q  <= first4;
      dm5_q     <= dm4_q;
      rk5_q     <= rk4_q;
      bnd5_q    <= bnd4_q;
      thn5_q    <= thn4_q;
    end
  end

  always_comb begin
    z_t [1:0] zf;
    for (int c = 0; c < 2; c++) begin
      zf[c] = requant_acc(afirst5_q[c], rq_shift_i);
    end
    for (int i = 0; i < W; i++) begin
      for (int c = 0; c < 2; c++) begin
        z5[i][c] = first5_q[i] ? zf[c] : requant_seg(seg5_q[i][c], rq_shift_i);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 6: compaction of the decimated samples in order
  // ------------------------------------------------------------------------------------------
  logic                       v6_q;
  z_t   [    W-1:0][     1:0] z6_q;
  logic [    W-1:0]           dm6_q;
  logic [    W-1:0][RK_W-1:0] rk6_q;
  logic                       bnd6_q;
  logic [NCO_W-1:0]           thn6_q;
  z_t   [    W-1:0][     1:0] cmp6;
  logic [CNT_W-1:0]           cnt6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v6_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v6_q <= 1'b0;
    end else if (adv) begin
      v6_q <= v5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v5_q) begin
      z6_q   <= z5;
      dm6_q  <= dm5_q;
      rk6_q  <= rk5_q;
      bnd6_q <= bnd5_q;
      thn6_q <= thn5_q;
    end
  end

  always_comb begin
    cmp6 = '0;
    cnt6 = '0;
    for (int i = 0; i < W; i++) begin
      cnt6 = cnt6 + CNT_W'(dm6_q[i]);
      for (int r = 0; r < W; r++) begin
        if (dm6_q[i] && (rk6_q[i] == RK_W'(r))) begin
          cmp6[r] = cmp6[r] | z6_q[i];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 7: output register
  // ------------------------------------------------------------------------------------------
  logic                  v7_q;
  z_t   [    W-1:0][1:0] cmp7_q;
  logic [CNT_W-1:0]      cnt7_q;
  logic                  bnd7_q;
  logic [NCO_W-1:0]      thn7_q;

  assign adv = !v7_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v7_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v7_q <= 1'b0;
    end else if (adv) begin
      v7_q <= v6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && v6_q) begin
      cmp7_q <= cmp6;
      cnt7_q <= cnt6;
      bnd7_q <= bnd6_q;
      thn7_q <= thn6_q;
    end
  end

  assign out_valid_o = v7_q;
  assign out_cnt_o   = cnt7_q;
  assign out_smp_o   = cmp7_q;
  assign out_bnd_o   = bnd7_q;
  assign out_theta_o = thn7_q;

  // Assertions
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_cmd_valid_o && !sb_cmd_ready_i && !sb_cmd_cancel_o) |=> (sb_cmd_valid_o && $stable(
      sb_cmd_o
  )))
  else $error("acg_acq_rd: read command withdrawn or changed before it was accepted");

  a_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sb_data_valid_i && !sb_data_ready_o && !sb_cmd_cancel_o) |=> (sb_data_valid_i && $stable(
      sb_data_i
  )))
  else $error("acg_acq_rd: read-port word changed before it was taken");

  a_one_dump_per_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v0_q |-> (carry0[0] <= 3'd1) && (carry0[1] - carry0[0] <= 3'd1) &&
               (carry0[2] - carry0[1] <= 3'd1) && (carry0[3] - carry0[2] <= 3'd1) &&
               (carry0[4] - carry0[3] <= 3'd1) && (carry0[5] - carry0[4] <= 3'd1) &&
               (carry0[6] - carry0[5] <= 3'd1) && (carry0[7] - carry0[6] <= 3'd1))
  else $error("acg_acq_rd: more than one dump for an input sample (DS >= 2^32)");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (state_q inside {RD_IDLE, RD_DRAIN}))
  else $error("acg_acq_rd: pass started while a pass is read");

  a_one_block_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (v1_q && bnd1) |-> (mb_sum < (MB_W + 1)'(2 * N)))
  else $error("acg_acq_rd: two block ends in one word");

  a_two_streams :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= 2'd2)
  else $error("acg_acq_rd: more than two read streams open");

  a_no_data_without_stream :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (open_q != '0))
  else $error("acg_acq_rd: word taken without an open stream");
`endif

endmodule
