// acg_fe_mon: spectrum monitor of one front-end port: capture, transform and power
//   averaging (front-end chapter, section Spectrum monitor).
// Function: capture c writes the N blanked samples c * R .. c * R + N - 1 at bit-reversed
//   addresses of the transform RAM; an in-place radix-2 decimation-in-time transform follows
//   (one butterfly every two cycles on the RAM's read and write ports, its four twiddle
//   products on two multipliers in two cycles, both outputs scaled by 127/128 with one
//   rounding, an 8-cycle drain between stages); the power pass then reads the N bins in
//   order, adds |X|**2 (the same two multipliers) to the accumulation RAM and, for the
//   group's last capture, streams P[k] = ACC[k] >> AVG to the detector and writes it to the
//   result RAM (host reads through MON_BIN). Widths from the bounds of the chapter.
// Latency: capture end to the last P at most N (L + 1) + 8 L + 16 cycles, always less than
//   R - N (the bound on MON_INT), so a transform never overlaps the next capture (asserted).
// Handshakes: valid only (the sample stream is never stalled).
module acg_fe_mon #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N   = CFG.fe_mon_points,
    localparam int unsigned       L   = $clog2(N)
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Configuration (static while running)
    input  logic                                    run_i,
    input  logic                                    en_i,
    input  logic        [                      2:0] avg_i,
    input  logic        [acg_fe_pkg::MON_INT_W-1:0] int_i,
    // Blanked samples (BLK stage)
    input  logic                                    blk_valid_i,
    input  logic signed [    acg_fe_pkg::LVL_W-1:0] blk_lvl_i_i,
    input  logic signed [    acg_fe_pkg::LVL_W-1:0] blk_lvl_q_i,
    // Interval start: the sample c * R is at the BLK stage in this cycle
    output logic                                    int_start_o,
    // Power stream of a group's last capture (bins in order)
    output logic                                    pw_valid_o,
    output logic        [                    L-1:0] pw_k_o,
    output logic        [                     28:0] pw_p_o,
    // Result RAM read port (host), data one cycle after rd_en_i
    input  logic                                    rd_en_i,
    input  logic        [                    L-1:0] rd_idx_i,
    output logic        [                     28:0] rd_data_o,
    // Result RAM writes are held off while set (a dump is reading it)
    input  logic                                    res_lock_i,
    output logic                                    res_wr_o
);

  import acg_fe_pkg::*;

  // Bounds of the chapter (Spectrum monitor, transform and power): every component of a
  // stage of an L-stage transform is below 2**(L+5) in magnitude for 4-bit input levels
  // (+-15), below 2**(L+3) for 2-bit levels (+-3), and |X|**2 below 2**(2L+9) and 2**(2L+5).
  localparam int unsigned LVL_HEAD = (CFG.smp_bits == 4) ? 5 : 3;
  localparam int unsigned XW = L + LVL_HEAD + 1;  // transform component, signed
  localparam int unsigned MW = 2 * XW;  // product of two components
  localparam int unsigned TW = XW + TRIG_W + 1;  // twiddle product sum
  localparam int unsigned BW = TW + 2;  // butterfly sum before the shift
  localparam int unsigned PW = 2 * (L + LVL_HEAD) - 1;  // |X|**2 and P
  localparam int unsigned AW = PW + MON_AVG_MAX;  // accumulation of up to 16 captures
  localparam int unsigned DRAIN = 8;
  localparam int unsigned AVG_CW = 5;  // captures within a group, 0 .. 15
  // RAM shapes: N words of the stated width are used. The RAM wrapper keeps an array of at
  // most RAM_FLOP_MAX_BITS bits in flops; such an array is padded in depth up to the depth of
  // the largest one-read one-write macro (128 words) and then in width to just over the flop
  // limit, so that it maps onto one macro. The extra words are never addressed, the extra
  // bits are written 0 and never read.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;
  localparam int unsigned RAM_MACRO_WORDS = 128;

  function automatic int unsigned ram_words(int unsigned width);
    int unsigned n;
    n = N;
    while ((n < RAM_MACRO_WORDS) && ((n * width) <= RAM_FLOP_MAX_BITS)) begin
      n = 2 * n;
    end
    return n;
  endfunction

  function automatic int unsigned ram_width(int unsigned width);
    int unsigned n;
    n = ram_words(width);
    return ((n * width) <= RAM_FLOP_MAX_BITS) ? (RAM_FLOP_MAX_BITS / n + 1) : width;
  endfunction

  localparam int unsigned X_WORDS = ram_words(2 * XW);
  localparam int unsigned A_WORDS = ram_words(AW);
  localparam int unsigned R_WORDS = ram_words(PW);
  localparam int unsigned X_BITS = ram_width(2 * XW);
  localparam int unsigned A_BITS = ram_width(AW);
  localparam int unsigned R_BITS = ram_width(PW);
  localparam int unsigned X_AW = $clog2(X_WORDS);
  localparam int unsigned A_AW = $clog2(A_WORDS);
  localparam int unsigned R_AW = $clog2(R_WORDS);

  if ((L < 4) || (L > 10)) begin : g_cfg_check
    $error("acg_fe_mon: 16 .. 1024 points");
  end
  if ((XW < TRIG_W) || (PW > 29) || (XW > 16)) begin : g_width_check
    $error("acg_fe_mon: component width below the twiddle width or power beyond 29 bits");
  end

  typedef enum logic [2:0] {
    MS_IDLE,   // waiting for a capture to complete
    MS_BFLY,   // butterflies of the current stage
    MS_DRAIN,  // writes of the stage in flight
    MS_POWER,  // power pass
    MS_END     // last writes of the power pass
  } ms_state_e;

  typedef logic [L-1:0] idx_t;

  // Quarter cosine table of the N-point circle: QN[i] = floor(127 cos(2 pi i / N) + 0.5).
  function automatic logic [TRIG_W-2:0] qn(int unsigned i);
    if (N <= 256) begin
      return quarter_cos(7'(i * (256 / N)));
    end
    return 7'($rtoi($floor(127.0 * $cos(2.0 * 3.14159265358979323846 * i / N) + 0.5)));
  endfunction

  function automatic idx_t bitrev(idx_t v);
    idx_t r;
    for (int unsigned b = 0; b < L; b++) begin
      r[b] = v[L-1-b];
    end
    return r;
  endfunction

  // Capture
  logic        [MON_INT_W-1:0] scnt_q;
  logic                        step;
  logic                        cap_wr;
  logic                        cap_last;
  logic        [   AVG_CW-1:0] cap_num_q;
  // Sequencer
  ms_state_e                   state_q;
  logic        [        L-1:0] bf_q;
  logic                        ph_q;
  logic        [          3:0] stage_q;
  logic        [          3:0] drain_q;
  logic        [        L-1:0] pk_q;
  logic                        grp_last_q;
  logic                        grp_first_q;
  // RAM ports
  logic                        x_wr_en;
  idx_t                        x_wr_addr;
  logic        [     2*XW-1:0] x_wr_data;
  logic                        x_rd_en;
  idx_t                        x_rd_addr;
  logic        [     2*XW-1:0] x_rd_data;
  logic        [   X_BITS-1:0] x_ram_rd_data;
  logic        [   A_BITS-1:0] acc_ram_rd_data;
  logic        [   R_BITS-1:0] res_ram_rd_data;
  // Butterfly pipeline
  idx_t                        ia;
  idx_t                        ib;
  idx_t                        tw_m;
  logic                        rd_b_q;
  logic                        cmp_q;
  idx_t                        ia_q;
  idx_t                        ib_q;
  idx_t                        m_q;
  idx_t                        m2_q;
  logic signed [       XW-1:0] a_i_q;
  logic signed [       XW-1:0] a_q_q;
  logic signed [       XW-1:0] x_i_q;
  logic signed [       XW-1:0] x_q_q;
  logic signed [       XW-1:0] y_i_q;
  logic signed [       XW-1:0] y_q_q;
  idx_t                        wa_q;
  idx_t                        wb_q;
  idx_t                        wa2_q;
  idx_t                        wb2_q;
  logic                        wx_q;
  logic                        wy_q;
  logic signed [   TRIG_W-1:0] tc;
  logic signed [   TRIG_W-1:0] ts;
  logic signed [       XW-1:0] b_i;
  logic signed [       XW-1:0] b_q;
  logic signed [       XW-1:0] bi_q;
  logic signed [       XW-1:0] bq_q;
  logic                        cmp2_q;
  logic signed [       TW-1:0] t_i;
  logic signed [       TW-1:0] t_i_q;
  logic signed [       TW-1:0] t_q;
  // Shared multipliers: m0 = mul0_a * mul0_b, m1 = mul1_a * mul1_b
  logic signed [       XW-1:0] mul0_a;
  logic signed [       XW-1:0] mul0_b;
  logic signed [       XW-1:0] mul1_a;
  logic signed [       XW-1:0] mul1_b;
  logic signed [       MW-1:0] m0;
  logic signed [       MW-1:0] m1;
  logic signed [       BW-1:0] sx_i;
  logic signed [       BW-1:0] sx_q;
  logic signed [       BW-1:0] sy_i;
  logic signed [       BW-1:0] sy_q;
  // Power pass
  logic                        pw_rd_q;
  idx_t                        pw_k_q;
  logic                        pw_v_q;
  idx_t                        pw_k2_q;
  logic        [       AW-1:0] acc_sum_q;
  logic        [       AW-1:0] acc_rd_data;
  logic        [       MW-1:0] pwr_full;
  logic        [       PW-1:0] pwr;
  logic        [       AW-1:0] acc_new;
  logic        [       PW-1:0] p_new;
  logic                        res_wr;
  logic        [       PW-1:0] res_rd_data;
  logic        [       PW-1:0] fwd_q;
  logic                        fwd_use_q;

  assign step        = run_i & en_i & blk_valid_i;

  // ------------------------------------------------------------------------------------------
  // Capture: interval position 0 .. R-1; the first N samples of an interval are captured.
  // ------------------------------------------------------------------------------------------
  assign int_start_o = step & (scnt_q == '0);
  assign cap_wr      = step & (scnt_q < MON_INT_W'(N));
  assign cap_last    = step & (scnt_q == MON_INT_W'(N - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scnt_q    <= '0;
      cap_num_q <= '0;
    end else if (!run_i || !en_i) begin
      scnt_q    <= '0;
      cap_num_q <= '0;
    end else if (step) begin
      scnt_q <= (scnt_q == int_i - MON_INT_W'(1)) ? '0 : scnt_q + MON_INT_W'(1);
      if (cap_last) begin
        cap_num_q <= (cap_num_q == AVG_CW'((1 << avg_i) - 1)) ? '0 : cap_num_q + AVG_CW'(1);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Transform sequencer: butterfly b of stage s reads A at 2b, B at 2b+1; computes at 2b+2;
  // writes X at 2b+3 and Y at 2b+4. Consecutive butterflies of a stage touch other words.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    idx_t hmask;
    idx_t grp;
    hmask = idx_t'((1 << (stage_q - 4'd1)) - 1);
    grp   = (bf_q >> (stage_q - 4'd1)) << stage_q;
    ia    = grp | (bf_q & hmask);
    ib    = ia | idx_t'(1 << (stage_q - 4'd1));
    tw_m  = (bf_q & hmask) << (4'(L) - stage_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= MS_IDLE;
      bf_q        <= '0;
      ph_q        <= 1'b0;
      stage_q     <= 4'd1;
      drain_q     <= '0;
      pk_q        <= '0;
      grp_last_q  <= 1'b0;
      grp_first_q <= 1'b0;
    end else if (!run_i || !en_i) begin
      state_q <= MS_IDLE;
      bf_q    <= '0;
      ph_q    <= 1'b0;
      stage_q <= 4'd1;
    end else begin
      unique case (state_q)
        MS_IDLE: begin
          if (cap_last) begin
            state_q     <= MS_BFLY;
            bf_q        <= '0;
            ph_q        <= 1'b0;
            stage_q     <= 4'd1;
            grp_first_q <= (cap_num_q == '0);
            grp_last_q  <= (cap_num_q == AVG_CW'((1 << avg_i) - 1));
          end
        end
        MS_BFLY: begin
          ph_q <= ~ph_q;
          if (ph_q) begin
            bf_q <= bf_q + idx_t'(1);
            if (bf_q == idx_t'(N / 2 - 1)) begin
              state_q <= MS_DRAIN;
              drain_q <= '0;
            end
          end
        end
        MS_DRAIN: begin
          drain_q <= drain_q + 4'd1;
          if (drain_q == 4'(DRAIN - 1)) begin
            bf_q <= '0;
            if (stage_q == 4'(L)) begin
              state_q <= MS_POWER;
              pk_q    <= '0;
            end else begin
              state_q <= MS_BFLY;
              stage_q <= stage_q + 4'd1;
            end
          end
        end
        MS_POWER: begin
          pk_q <= pk_q + idx_t'(1);
          if (pk_q == idx_t'(N - 1)) begin
            state_q <= MS_END;
            drain_q <= '0;
          end
        end
        default: begin
          drain_q <= drain_q + 4'd1;
          if (drain_q == 4'd3) state_q <= MS_IDLE;
        end
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Transform RAM: capture writes, butterfly reads and writes, power-pass reads.
  // ------------------------------------------------------------------------------------------
  assign x_rd_en   = ((state_q == MS_BFLY) || (state_q == MS_POWER)) && run_i && en_i;
  assign x_rd_addr = (state_q == MS_POWER) ? pk_q : (ph_q ? ib : ia);

  always_comb begin
    x_wr_en   = 1'b0;
    x_wr_addr = '0;
    x_wr_data = '0;
    if (cap_wr) begin
      x_wr_en   = 1'b1;
      x_wr_addr = bitrev(idx_t'(scnt_q));
      x_wr_data = {XW'(blk_lvl_i_i), XW'(blk_lvl_q_i)};
    end else if (wx_q) begin
      x_wr_en   = 1'b1;
      x_wr_addr = wa2_q;
      x_wr_data = {x_i_q, x_q_q};
    end else if (wy_q) begin
      x_wr_en   = 1'b1;
      x_wr_addr = wb2_q;
      x_wr_data = {y_i_q, y_q_q};
    end
  end

  acg_ram_1r1w #(
      .WORDS(X_WORDS),
      .WIDTH(X_BITS)
  ) u_x_ram (
      .clk_i    (clk_i),
      .wr_en_i  (x_wr_en),
      .wr_addr_i(X_AW'(x_wr_addr)),
      .wr_data_i(X_BITS'(x_wr_data)),
      .rd_en_i  (x_rd_en),
      .rd_addr_i(X_AW'(x_rd_addr)),
      .rd_data_o(x_ram_rd_data)
  );

  assign x_rd_data = x_ram_rd_data[2*XW-1:0];

  // Twiddle W = (C - jS) / 127 for m = 0 .. N/2 - 1 (quadrants 0 and 1 of the N-point circle).
  always_comb begin
    int unsigned mi;
    int unsigned qi;
    mi = 32'(m2_q);
    qi = mi % (N / 4);
    if (mi < N / 4) begin
      tc = $signed({1'b0, qn(qi)});
      ts = $signed({1'b0, qn(N / 4 - qi)});
    end else begin
      tc = -$signed({1'b0, qn(N / 4 - qi)});
      ts = $signed({1'b0, qn(qi)});
    end
  end

  // Butterfly: A registered at 2b+1, B from the RAM at 2b+2 (and registered for 2b+3).
  // The two multipliers form C * BI and S * BQ at 2b+2 (TI) and C * BQ and S * BI at 2b+3
  // (TQ); in the power pass they form BI**2 and BQ**2 of the bin on the RAM output. The
  // twiddle (|C|, |S| <= 127) fits a component's width, so both operands are XW bits.
  assign b_i = x_rd_data[2*XW-1:XW];
  assign b_q = x_rd_data[XW-1:0];

  always_comb begin
    mul0_a = XW'(tc);
    mul0_b = b_i;
    mul1_a = XW'(ts);
    mul1_b = b_q;
    if (cmp2_q) begin
      mul0_b = bq_q;
      mul1_b = bi_q;
    end else if (pw_rd_q) begin
      mul0_a = b_i;
      mul1_a = b_q;
    end
  end

  assign m0   = MW'(mul0_a) * MW'(mul0_b);
  assign m1   = MW'(mul1_a) * MW'(mul1_b);
  assign t_i  = TW'(m0) + TW'(m1);
  assign t_q  = TW'(m0) - TW'(m1);
  assign sx_i = (BW'(a_i_q) <<< 7) - BW'(a_i_q) + BW'(t_i_q) + BW'(64);
  assign sx_q = (BW'(a_q_q) <<< 7) - BW'(a_q_q) + BW'(t_q) + BW'(64);
  assign sy_i = (BW'(a_i_q) <<< 7) - BW'(a_i_q) - BW'(t_i_q) + BW'(64);
  assign sy_q = (BW'(a_q_q) <<< 7) - BW'(a_q_q) - BW'(t_q) + BW'(64);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_b_q <= 1'b0;
      cmp_q  <= 1'b0;
      cmp2_q <= 1'b0;
      wx_q   <= 1'b0;
      wy_q   <= 1'b0;
    end else if (!run_i || !en_i) begin
      rd_b_q <= 1'b0;
      cmp_q  <= 1'b0;
      cmp2_q <= 1'b0;
      wx_q   <= 1'b0;
      wy_q   <= 1'b0;
    end else begin
      // rd_b_q: B was read in the previous cycle (its data is on the RAM output now); cmp2_q:
      // the second product cycle; X is written in the cycle after it, Y in the next.
      rd_b_q <= (state_q == MS_BFLY) && ph_q;
      cmp2_q <= rd_b_q;
      cmp_q  <= cmp2_q;
      wx_q   <= cmp2_q;
      wy_q   <= wx_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == MS_BFLY) && !ph_q) begin
      ia_q <= ia;
      ib_q <= ib;
      m_q  <= tw_m;
    end
    if ((state_q == MS_BFLY) && ph_q) begin
      // A's data is on the RAM output in the cycle B is read.
      a_i_q <= $signed(x_rd_data[2*XW-1:XW]);
      a_q_q <= $signed(x_rd_data[XW-1:0]);
      m2_q  <= m_q;
      wa_q  <= ia_q;
      wb_q  <= ib_q;
    end
    if (rd_b_q) begin
      bi_q  <= b_i;
      bq_q  <= b_q;
      t_i_q <= t_i;
    end
    if (cmp2_q) begin
      wa2_q <= wa_q;
      wb2_q <= wb_q;
      x_i_q <= XW'(sx_i >>> 7);
      x_q_q <= XW'(sx_q >>> 7);
      y_i_q <= XW'(sy_i >>> 7);
      y_q_q <= XW'(sy_q >>> 7);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Power pass: X[k] and ACC[k] read at cycle k, summed in the next; P for the last capture.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pw_rd_q <= 1'b0;
      pw_v_q  <= 1'b0;
    end else if (!run_i || !en_i) begin
      pw_rd_q <= 1'b0;
      pw_v_q  <= 1'b0;
    end else begin
      pw_rd_q <= (state_q == MS_POWER);
      pw_v_q  <= pw_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == MS_POWER) pw_k_q <= pk_q;
    if (pw_rd_q) begin
      pw_k2_q   <= pw_k_q;
      acc_sum_q <= acc_new;
    end
  end

  // |X|**2 is below 2**PW (chapter bound, asserted), so its upper bits are 0.
  assign pwr_full = MW'(m0) + MW'(m1);
  assign pwr      = pwr_full[PW-1:0];
  assign acc_new  = (grp_first_q ? '0 : acc_rd_data) + AW'(pwr);
  assign p_new    = PW'(acc_sum_q >> avg_i);

  acg_ram_1r1w #(
      .WORDS(A_WORDS),
      .WIDTH(A_BITS)
  ) u_acc_ram (
      .clk_i    (clk_i),
      .wr_en_i  (pw_v_q && !grp_last_q),
      .wr_addr_i(A_AW'(pw_k2_q)),
      .wr_data_i(A_BITS'(acc_sum_q)),
      .rd_en_i  (state_q == MS_POWER),
      .rd_addr_i(A_AW'(pk_q)),
      .rd_data_o(acc_ram_rd_data)
  );

  assign acc_rd_data = acc_ram_rd_data[AW-1:0];

  assign pw_valid_o  = pw_v_q & grp_last_q;
  assign pw_k_o      = pw_k2_q;
  assign pw_p_o      = 29'(p_new);
  assign res_wr      = pw_v_q & grp_last_q & ~res_lock_i;
  assign res_wr_o    = res_wr;

  // Result RAM: a host read of the bin being written in the same cycle takes the write data.
  acg_ram_1r1w #(
      .WORDS(R_WORDS),
      .WIDTH(R_BITS)
  ) u_res_ram (
      .clk_i    (clk_i),
      .wr_en_i  (res_wr),
      .wr_addr_i(R_AW'(pw_k2_q)),
      .wr_data_i(R_BITS'(p_new)),
      .rd_en_i  (rd_en_i && !(res_wr && (rd_idx_i == pw_k2_q))),
      .rd_addr_i(R_AW'(rd_idx_i)),
      .rd_data_o(res_ram_rd_data)
  );

  assign res_rd_data = res_ram_rd_data[PW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_use_q <= 1'b0;
    end else begin
      fwd_use_q <= rd_en_i && res_wr && (rd_idx_i == pw_k2_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i && res_wr && (rd_idx_i == pw_k2_q)) fwd_q <= p_new;
  end

  assign rd_data_o = 29'(fwd_use_q ? fwd_q : res_rd_data);

  // The upper product bits of the power are range-checked only; cmp_q serves the assertions.
  logic unused_pwr_msb;
  assign unused_pwr_msb = ^{pwr_full[MW-1:PW], cmp_q};

  // Width padding of the RAMs (written 0, never read).
  if (X_BITS > 2 * XW) begin : g_x_pad
    logic unused_x_pad;
    assign unused_x_pad = ^x_ram_rd_data[X_BITS-1:2*XW];
  end
  if (A_BITS > AW) begin : g_acc_pad
    logic unused_acc_pad;
    assign unused_acc_pad = ^acc_ram_rd_data[A_BITS-1:AW];
  end
  if (R_BITS > PW) begin : g_res_pad
    logic unused_res_pad;
    assign unused_res_pad = ^res_ram_rd_data[R_BITS-1:PW];
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_capture_during_transform :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_wr |-> (state_q == MS_IDLE))
  else $error("acg_fe_mon: capture started while the previous transform runs");

  localparam longint XLIM = longint'(1) <<< (XW - 1);

  a_butterfly_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp2_q |-> (((longint'(sx_i) >>> 7) < XLIM) && ((longint'(sx_i) >>> 7) >= -XLIM) &&
                  ((longint'(sx_q) >>> 7) < XLIM) && ((longint'(sx_q) >>> 7) >= -XLIM) &&
                  ((longint'(sy_i) >>> 7) < XLIM) && ((longint'(sy_i) >>> 7) >= -XLIM) &&
                  ((longint'(sy_q) >>> 7) < XLIM) && ((longint'(sy_q) >>> 7) >= -XLIM)))
  else $error("acg_fe_mon: butterfly output beyond the component width");

  a_power_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pw_rd_q |-> (pwr_full[MW-1:PW] == '0))
  else $error("acg_fe_mon: |X|**2 beyond its bound");

  a_acc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pw_rd_q |-> (((AW + 1)'(grp_first_q ? '0 : acc_rd_data) + (AW + 1)'(pwr)) >> AW) == '0)
  else $error("acg_fe_mon: accumulated power beyond its width");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q))
  else $error("acg_fe_mon: unknown sequencer state");
`endif

endmodule
