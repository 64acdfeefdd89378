// acg_acq_rd_nco: code-rate NCO of the acquisition input reader (acg_acq_rd), stages 0 to 2.
// Function: per word of 8 input samples (formats chapter, section Acquisition engine): the
//   integrate-and-dump NCO (RES + DS, one dump at most per sample, up to 8 per word), the
//   rank of each dump within the word, the count of blocks of N decimated samples and the
//   pass end at the MP-th dump (MP = COH NONCOH N): that word's later dumps are dropped, the
//   pass's end state (next input sample and residue) is kept, and flush_o ends the pass. With
//   every block end it gives the next block's theta1 = nk DOP_STEP (nk its first input
//   sample). A word with overrun that the pass needs ends the pass with ovr_o; abort_i drops
//   it. Counts for the stream length bound: the dumps still needed and the words counted.
// Latency: a word taken in cycle T is in stage 0 from T + 1; tag_o comes from stage 2 (its
//   word in stage 2 from T + 3 when the pipeline moves); end_o with the last dump's word
//   leaving stage 2. start_i loads the pass constants (fields stable during the pass).
// Handshakes: none; adv_i (the pipeline moves) enables every stage. v0_o and v1_o: stage 0
//   and 1 valid (for acg_acq_rd_car's registers); tag_valid_o: stage 2 valid.
module acg_acq_rd_nco #(
    parameter  acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       N     = CFG.acq_taps,
    localparam int unsigned       REM_W = 32,
    localparam int unsigned       WC_W  = 10
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Pass start and fields (stable from start_i to the end of the pass)
    input logic start_i,
    input logic [acg_pkg::SIDX_W-1:0] sidx_i,
    input logic [acg_pkg::NCO_W-1:0] res0_i,
    input logic [acg_pkg::NCO_W-1:0] ds_i,
    input logic [acg_pkg::NCO_W-1:0] dop_i,
    input logic [7:0] coh_i,
    input logic [15:0] noncoh_i,
    // Drop the pass
    input logic abort_i,
    // Word taken from the read port (acg_acq_rd_cmd)
    input logic word_valid_i,
    input logic word_ovr_i,
    // Pipeline
    input logic adv_i,
    output logic v0_o,
    output logic v1_o,
    output logic tag_valid_o,
    output acg_acq_pkg::acg_acq_rd_tag_t tag_o,
    // Pass progress and end
    output logic flush_o,  // pass end, overrun or abort
    output logic ovr_o,  // a needed word has overrun
    output logic [REM_W-1:0] rem_o,  // dumps still needed
    output logic [WC_W-1:0] wcnt_o,  // words counted by stage 1
    output acg_acq_pkg::acg_acq_rd_end_t end_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  if (!acg_pkg::cfg_ok(CFG) || (N < 32) || ((N % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_rd_nco: invalid configuration (taps even, at least 32)");
  end

  localparam int unsigned W = SMP_PER_WORD;
  localparam int unsigned CNT_W = $clog2(W + 1);
  localparam int unsigned T_W = NCO_W + 3;  // RES + up to 8 DS
  localparam int unsigned WIDX_W = SIDX_W - 3;  // word index within the pass
  localparam int unsigned RK_W = RD_RK_W;  // rank of a dump within the word
  localparam int unsigned MB_W = $clog2(N) + 1;  // dumps in the current block, plus a word
  localparam int unsigned NB_W = 24;  // blocks of the pass

  // ------------------------------------------------------------------------------------------
  // Pass constants: multiples of the step and the bin step
  // ------------------------------------------------------------------------------------------
  logic [   W-1:0][  T_W-1:0] ds_mul_q;  // (i + 1) DS, i = 0 .. 7
  logic [     W:0][NCO_W-1:0] dop_mul_q;  // i DOP_STEP, i = 0 .. 8
  logic [NB_W-1:0]            nb_last_q;  // blocks of the pass less one

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int i = 0; i < W; i++) begin
        ds_mul_q[i] <= rd_mul_small(T_W'(ds_i), i + 1);
      end
      for (int i = 0; i <= W; i++) begin
        dop_mul_q[i] <= NCO_W'(rd_mul_small(T_W'(dop_i), i));
      end
      nb_last_q <= NB_W'(coh_i * noncoh_i) - NB_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage 0: dumps from the word's base residue
  // ------------------------------------------------------------------------------------------
  logic                   v0_q;
  logic                   ovr0_q;
  logic [ NCO_W-1:0]      res_q;  // residue before the word's first sample
  logic [ NCO_W-1:0]      th_q;  // n DOP_STEP at the word's first sample
  logic [WIDX_W-1:0]      widx_q;  // word index within the pass
  logic [     W-1:0]      dump0;
  logic [     W-1:0][2:0] carry0;
  logic                   flush;
  logic                   ovr_evt;  // a word the pass needs has overrun
  logic                   done_evt;  // the pass's last dump leaves stage 1

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q <= 1'b0;
    end else if (flush || start_i) begin
      v0_q <= 1'b0;
    end else if (adv_i) begin
      v0_q <= word_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      ovr0_q <= word_ovr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      res_q  <= res0_i;
      th_q   <= '0;
      widx_q <= '0;
    end else if (adv_i && v0_q) begin
      res_q  <= res_q + ds_mul_q[W-1][NCO_W-1:0];
      th_q   <= th_q + dop_mul_q[W];
      widx_q <= widx_q + 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      carry0[i] = 3'((T_W'(res_q) + ds_mul_q[i]) >> NCO_W);
      dump0[i]  = (carry0[i] != ((i == 0) ? 3'd0 : carry0[(i==0)?0 : i-1]));
    end
  end

  assign v0_o = v0_q;

  // ------------------------------------------------------------------------------------------
  // Stage 1: dump ranks, block ends and the pass end
  // ------------------------------------------------------------------------------------------
  logic                        v1_q;
  logic [     W-1:0]           dump1_q;
  logic                        ovr1_q;
  logic [ NCO_W-1:0]           res1_q;
  logic [ NCO_W-1:0]           th1_q;
  logic [WIDX_W-1:0]           widx1_q;
  logic [  MB_W-1:0]           mb_q;  // dumps of the current block so far
  logic [  NB_W-1:0]           bc_q;  // blocks completed
  logic [ REM_W-1:0]           rem_q;  // dumps the pass still needs (counted in stage 1)
  logic [  WC_W-1:0]           w_cnt_q;  // words counted by stage 1 (low bits)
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
    end else if (adv_i) begin
      v1_q <= v0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && v0_q) begin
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
  assign done_evt = adv_i && last1 && !ovr1_q;
  assign flush    = abort_i || ovr_evt || done_evt;
  assign flush_o  = flush;
  assign ovr_o    = ovr_evt;
  assign v1_o     = v1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q <= '0;
    end else if (start_i) begin
      rem_q <= REM_W'(coh_i * noncoh_i) * REM_W'(N);
    end else if (adv_i && v1_q) begin
      rem_q <= rem_q - REM_W'(cnt1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_cnt_q <= '0;
    end else if (start_i) begin
      w_cnt_q <= '0;
    end else if (adv_i && v1_q) begin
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
    end else if (adv_i && v1_q) begin
      mb_q <= bnd1 ? MB_W'(mb_sum - (MB_W + 1)'(N)) : MB_W'(mb_sum);
      bc_q <= bc_q + NB_W'(bnd1);
    end
  end

  assign rem_o  = rem_q;
  assign wcnt_o = w_cnt_q;

  // ------------------------------------------------------------------------------------------
  // Stage 2: next block's theta1; the pass's end state
  // ------------------------------------------------------------------------------------------
  logic                                   v2_q;
  logic            [     W-1:0]           dm2_q;
  logic            [     W-1:0][RK_W-1:0] rk2_q;
  logic                                   bnd2_q;
  logic                                   last2_q;
  logic            [  RK_W-1:0]           ib2_q;
  logic            [ NCO_W-1:0]           res2_q;
  logic            [ NCO_W-1:0]           th2_q;
  logic            [WIDX_W-1:0]           widx2_q;
  acg_acq_rd_end_t                        end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else if (abort_i || ovr_evt || start_i) begin
      v2_q <= 1'b0;
    end else if (adv_i) begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv_i && v1_q) begin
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

  always_ff @(posedge clk_i) begin
    if (adv_i && v2_q && last2_q) begin
      end_q.res       <= res2_q + ds_mul_q[ib2_q][NCO_W-1:0];
      end_q.next_sidx <= sidx_i + {widx2_q, 3'b000} + SIDX_W'(ib2_q) + SIDX_W'(1);
    end
  end

  assign end_o = end_q;

  always_comb begin
    tag_o.dump  = dm2_q;
    tag_o.rank  = rk2_q;
    tag_o.bnd   = bnd2_q;
    tag_o.theta = th2_q + dop_mul_q[{1'b0, ib2_q}+4'd1];
  end
  assign tag_valid_o = v2_q;

  // Assertions
`ifndef SYNTHESIS
  a_one_dump_per_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v0_q |-> (carry0[0] <= 3'd1) && (carry0[1] - carry0[0] <= 3'd1) &&
               (carry0[2] - carry0[1] <= 3'd1) && (carry0[3] - carry0[2] <= 3'd1) &&
               (carry0[4] - carry0[3] <= 3'd1) && (carry0[5] - carry0[4] <= 3'd1) &&
               (carry0[6] - carry0[5] <= 3'd1) && (carry0[7] - carry0[6] <= 3'd1))
  else $error("acg_acq_rd_nco: more than one dump for an input sample (DS >= 2^32)");

  a_one_block_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (v1_q && bnd1) |-> (mb_sum < (MB_W + 1)'(2 * N)))
  else $error("acg_acq_rd_nco: two block ends in one word");
`endif

endmodule
