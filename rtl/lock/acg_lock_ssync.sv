// acg_lock_ssync: secondary-code synchronization of one request (E1-C, L5, E5a).
// Function: formats chapter, Secondary-code synchronization: SH = (SH << 1) | (I_P < 0);
//   once SEC_LEN epochs are in the history, mis = sum over i < SEC_LEN of SH[i] XOR
//   SEC_CODE[SEC_LEN - 1 - i] (a pipelined 128-bit population count), candidates of either
//   polarity, the confirmation count and age, SEC_SYNC at SC_CONFIRM with SEC_NEG. Runs with
//   SC_EN and update_i; after SEC_SYNC the state is kept (SEC_NEG = pol). SEC_LEN 0 is 128.
// Pipeline (r = cycles after valid_i): r0 history shift, code reversal, coarse alignment
//   shift, mask; r1 fine alignment shift; r2 XOR, mask, 16-bit group counts; r3 sum of the
//   groups; r4 candidate, count, age, synchronization.
// Latency: SS_LAT = 5: valid_o and the results 5 cycles after valid_i, held 8 cycles.
// Handshakes: valid only, at most one start per 8 cycles; inputs are held r0 .. r4.
module acg_lock_ssync (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Start and inputs (held r0 .. r4)
    input  logic                                  valid_i,
    input  logic                                  update_i,
    input  logic                                  sc_en_i,
    input  acg_lock_pkg::acg_lock_ss_st_t         st_i,
    input  logic                                  sec_sync_i,
    input  logic                                  neg_i,         // I_P < 0
    input  logic                          [  6:0] sec_len_i,
    input  logic                          [127:0] sec_code_i,
    input  logic                          [  3:0] sc_err_i,
    input  logic                          [  2:0] sc_confirm_i,
    // Results (held for 8 cycles from valid_o)
    output logic                                  valid_o,
    output acg_lock_pkg::acg_lock_ss_st_t         st_o,
    output logic                                  sec_sync_o,
    output logic                                  sec_new_o,     // synchronized this epoch
    output logic                                  sec_neg_o
);

  import acg_lock_pkg::*;

  localparam int unsigned STAGES = SS_LAT;
  // Stages that a start 7 or fewer cycles after the previous one would find busy.
  localparam int unsigned SPACE_CHK = (STAGES < LOCK_II - 1) ? STAGES : LOCK_II - 1;
  localparam int unsigned GROUPS = SH_W / 16;

  logic [STAGES:1] vq;
  logic [STAGES:0] v;

  logic [     7:0] len;
  logic [     6:0] shift;
  logic [SH_W-1:0] sh_new;
  logic [SH_W-1:0] code_rev;
  logic [SH_W-1:0] mask;
  logic [SH_W-1:0] sh_new_q;
  logic [SH_W-1:0] mask_q;
  logic [SH_W-1:0] code_c_q;
  logic [     3:0] shift_lo_q;
  logic [     7:0] len_q;
  logic [SH_W-1:0] code_al_q;
  logic [SH_W-1:0] diff;
  logic [     4:0] grp_q      [GROUPS];
  logic [     7:0] mis_q;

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
  // r0, r1: code alignment. With R the bit reversal of SEC_CODE (R[i] = SEC_CODE[127 - i]),
  // (R >> (128 - L))[i] = SEC_CODE[L - 1 - i] for i < L and 0 above; the shift is split into
  // its multiples of 16 (r0) and the rest (r1).
  // ------------------------------------------------------------------------------------------
  assign len    = (sec_len_i == '0) ? 8'd128 : {1'b0, sec_len_i};
  assign shift  = 7'(8'd128 - len);
  assign sh_new = {st_i.sh[SH_W-2:0], neg_i};

  always_comb begin
    for (int i = 0; i < SH_W; i++) begin
      code_rev[i] = sec_code_i[SH_W-1-i];
      mask[i]     = (i < 32'(len));
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[0]) begin
      sh_new_q   <= sh_new;
      mask_q     <= mask;
      code_c_q   <= code_rev >> {shift[6:4], 4'd0};
      shift_lo_q <= shift[3:0];
      len_q      <= len;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[1]) begin
      code_al_q <= code_c_q >> shift_lo_q;
    end
  end

  // ------------------------------------------------------------------------------------------
  // r2, r3: mismatch count.
  // ------------------------------------------------------------------------------------------
  assign diff = (sh_new_q ^ code_al_q) & mask_q;

  for (genvar g = 0; g < GROUPS; g++) begin : g_grp
    logic [4:0] cnt;

    always_comb begin
      cnt = '0;
      for (int b = 0; b < 16; b++) begin
        cnt = cnt + 5'(diff[16*g+b]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (v[2]) begin
        grp_q[g] <= cnt;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (v[3]) begin
      mis_q <= 8'(grp_q[0]) + 8'(grp_q[1]) + 8'(grp_q[2]) + 8'(grp_q[3]) + 8'(grp_q[4]) +
          8'(grp_q[5]) + 8'(grp_q[6]) + 8'(grp_q[7]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // r4: candidate, confirmation count, age, synchronization.
  // ------------------------------------------------------------------------------------------
  logic            [7:0] age_new;
  logic                  fill_ok;
  logic                  cand_pos;
  logic                  cand_neg;
  logic signed     [9:0] neg_thr;
  logic                  cand;
  logic                  p_neg;
  logic                  run;
  acg_lock_ss_st_t       st_next;
  logic                  sync_now;

  assign run      = update_i && sc_en_i && !sec_sync_i;
  assign age_new  = {1'b0, st_i.age} + 8'd1;
  assign fill_ok  = (st_i.cnt != '0) || (age_new >= len_q);
  assign cand_pos = fill_ok && (mis_q <= 8'(sc_err_i));
  assign neg_thr  = $signed({2'b00, len_q}) - $signed({6'd0, sc_err_i});
  assign cand_neg = fill_ok && ($signed({2'b00, mis_q}) >= neg_thr);
  assign cand     = cand_pos || cand_neg;
  assign p_neg    = !cand_pos;

  always_comb begin
    st_next    = st_i;
    st_next.sh = sh_new_q;
    if (cand) begin
      if ((st_i.cnt != '0) && (age_new == len_q) && (p_neg == st_i.pol)) begin
        st_next.cnt = (st_i.cnt == '1) ? st_i.cnt : st_i.cnt + 3'd1;
      end else begin
        st_next.cnt = 3'd1;
        st_next.pol = p_neg;
      end
      st_next.age = '0;
    end else begin
      if (age_new >= len_q) begin
        st_next.cnt = '0;
      end
      st_next.age = (age_new > 8'd127) ? 7'd127 : age_new[6:0];
    end
  end

  assign sync_now = run && (st_next.cnt == sc_confirm_i);

  always_ff @(posedge clk_i) begin
    if (v[4]) begin
      st_o       <= run ? st_next : st_i;
      sec_sync_o <= sec_sync_i | sync_now;
      sec_new_o  <= sync_now;
      sec_neg_o  <= run ? (sync_now && st_next.pol) : (sec_sync_i && st_i.pol);
    end
  end

  assign valid_o = v[STAGES];

  // Assertions
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> (vq[SPACE_CHK:1] == '0))
  else $error("acg_lock_ssync: starts closer than 8 cycles");

  a_mis_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v[4] |-> (mis_q <= len_q))
  else $error("acg_lock_ssync: mismatch count above SEC_LEN");

  a_new_implies_sync :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && sec_new_o |-> sec_sync_o)
  else $error("acg_lock_ssync: new synchronization without SEC_SYNC");

  // Cover points
  cp_ssync_pos :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && !st_next.pol);

  cp_ssync_neg :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && st_next.pol);

  cp_ssync_len_25 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && (len_q == 8'd25));

  cp_ssync_len_20 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && (len_q == 8'd20));

  cp_ssync_len_10 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && (len_q == 8'd10));

  cp_ssync_len_100 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) v[4] && sync_now && (len_q == 8'd100));
`endif

endmodule
