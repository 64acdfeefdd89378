// acg_lock_sym: symbol extraction of one request.
// Function: formats chapter, Symbol extraction: with SYM_EN, SYM_SUM = sum of I_P over
//   SYM_EPOCHS epochs (code 0 is 32); at a symbol's last epoch SYM_VALID with SYM_BIT =
//   (SYM_SUM < 0) and SYM_SOFT = ssat_16(SYM_SUM >>> SYM_SHIFT). Symbols start at the
//   channel's first epoch; a bit or secondary-code synchronization (bs_new_i, sec_new_i)
//   discards the current symbol, and the next one starts at the first epoch with bit position
//   0 (or, after SEC_SYNC, TAG_SEC_IDX 0), the synchronization epoch included.
// Pipeline (r = cycles after valid_i): r0 alignment and sum; r1 shift; r2 symmetric clamp.
// Latency: SYM_LAT = 3: valid_o and the results 3 cycles after valid_i, held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; inputs are held r0 .. r1 (r0 for
//   all but the shift).
module acg_lock_sym (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Start and inputs
    input  logic                                  valid_i,
    input  logic                                  update_i,
    input  logic                                  sym_en_i,
    input  acg_lock_pkg::acg_lock_sym_st_t        st_i,
    input  logic                           [31:0] i_p_i,
    input  logic                           [ 4:0] epochs_i,     // SYM_EPOCHS (0: 32)
    input  logic                           [ 4:0] shift_i,      // SYM_SHIFT
    // Alignment: synchronization results of this epoch
    input  logic                                  bs_new_i,
    input  logic                                  bit_sync_i,
    input  logic                           [ 4:0] bit_pos_i,
    input  logic                                  sec_new_i,
    input  logic                                  sec_sync_i,
    input  logic                           [ 6:0] sec_idx_i,
    // Results (held for 8 cycles from valid_o)
    output logic                                  valid_o,
    output acg_lock_pkg::acg_lock_sym_st_t        st_o,
    output logic                                  sym_valid_o,
    output logic                                  sym_bit_o,
    output logic                           [15:0] sym_soft_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = SYM_LAT;
  // Stages that a start 7 or fewer cycles after the previous one would find busy.
  localparam int unsigned SPACE_CHK = (STAGES < LOCK_II - 1) ? STAGES : LOCK_II - 1;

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
  // r0: alignment, sum, symbol end.
  // ------------------------------------------------------------------------------------------
  logic                             wait_now;
  logic                             aligned;
  logic                             run;
  logic             [          5:0] n_epochs;
  logic signed      [SYM_SUM_W-1:0] sum;
  logic             [          5:0] cnt1;
  logic                             done;
  acg_lock_sym_st_t                 st_next;

  assign wait_now = st_i.wait_align || bs_new_i || sec_new_i;
  assign aligned  = sec_sync_i ? (sec_idx_i == '0) : (bit_sync_i && (bit_pos_i == '0));
  assign run      = update_i && sym_en_i && (!wait_now || aligned);
  assign n_epochs = (epochs_i == '0) ? 6'd32 : {1'b0, epochs_i};
  assign sum      = (wait_now ? '0 : st_i.acc) + SYM_SUM_W'($signed(i_p_i));
  assign cnt1     = (wait_now ? 6'd0 : {1'b0, st_i.cnt}) + 6'd1;
  assign done     = run && (cnt1 >= n_epochs);

  always_comb begin
    st_next = st_i;
    if (update_i) begin
      if (run) begin
        st_next.acc        = done ? '0 : sum;
        st_next.cnt        = done ? '0 : cnt1[4:0];
        st_next.wait_align = 1'b0;
      end else if (wait_now) begin
        // Waiting for alignment (also without SYM_EN): the open symbol is discarded.
        st_next.acc        = '0;
        st_next.cnt        = '0;
        st_next.wait_align = 1'b1;
      end
    end
  end

  logic signed [SYM_SUM_W-1:0] sum_q;
  logic                        done_q;
  logic signed [SYM_SUM_W-1:0] sh_q;
  logic                        done2_q;

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      sum_q  <= sum;
      done_q <= done;
      st_o   <= st_next;
    end
  end

  // r1: SYM_SUM >>> SYM_SHIFT; r2: ssat_16.
  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      sh_q    <= sum_q >>> shift_i;
      done2_q <= done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[2]) begin
      sym_valid_o <= done2_q;
      sym_bit_o   <= done2_q && sh_q[SYM_SUM_W-1];
      if (!done2_q) begin
        sym_soft_o <= '0;
      end else if (sh_q > 37'sd32767) begin
        sym_soft_o <= 16'sd32767;
      end else if (sh_q < -37'sd32767) begin
        sym_soft_o <= -16'sd32767;
      end else begin
        sym_soft_o <= sh_q[15:0];
      end
    end
  end

  assign valid_o = v[STAGES];

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[SPACE_CHK:1] == '0))
  else $error("acg_lock_sym: starts closer than 8 cycles");

  // Cover points
  cp_sym_boundary_bsync :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      v[0] && wait_now && run && !sec_sync_i && bit_sync_i);
`endif

endmodule
