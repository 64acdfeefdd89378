// acg_trk_prof: loop profiles of the tracking-loop engine, staging and active sets.
// Function: NPROF profiles, each two coefficient banks of seven (M, S) pairs, ORDER3 and
//   the lock, C/N0, synchronization and false-lock parameters. Register writes go to the
//   staging set and reads return it; a COMMIT write copies the profile's whole staging set
//   into its active set at one edge, so the engine, which reads a profile at issue, sees
//   either all old or all new values. The active set is a RAM (acg_ram_1r1w, one word per
//   profile, written at COMMIT); a profile never committed reads its reset values. Register offsets
//   (relative to the profile's 0x100 block): COEF b j at 0x40 b + 4 j, PCTRL 0x80, LOCK_K 0x84,
//   LOCK_L 0x88, CN0_CFG 0x8C, BS_CFG 0x90, SC_CFG 0x94, SYM_CFG 0x98, FL_CFG 0x9C, FL_THR 0xA0,
//   COMMIT 0xFC (WO).
// Latency: reg_hit_o and reg_rdata_o are combinational from the access; a write or commit
//   takes effect at the edge that ends the access cycle. act_o is the active profile
//   act_sel_i of the previous cycle, as it stands after that cycle's edge (a COMMIT of it in
//   that cycle is forwarded): the value a combinational read of act_sel_i would give now.
// Handshakes: reg_access_i is high for one cycle per register access.
module acg_trk_prof #(
    parameter  int unsigned NPROF  = 8,
    localparam int unsigned PIDX_W = $clog2(NPROF)
) (
    // Clock and reset
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Decoded register access to the profile block
    input  logic                                    reg_access_i,
    input  logic                                    reg_write_i,
    input  logic                       [PIDX_W-1:0] reg_prof_i,
    input  logic                       [       7:0] reg_offset_i,
    input  logic                       [      31:0] reg_wdata_i,
    input  logic                       [      31:0] reg_wmask_i,
    output logic                                    reg_hit_o,
    output logic                       [      31:0] reg_rdata_o,
    // Active profile read by the issue stage
    input  logic                       [PIDX_W-1:0] act_sel_i,
    output acg_trk_pkg::acg_trk_prof_t              act_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  // Register offsets inside a profile block.
  localparam logic [7:0] OFS_COEF1 = 8'h40;
  localparam logic [7:0] OFS_PCTRL = 8'h80;
  localparam logic [7:0] OFS_LOCK_K = 8'h84;
  localparam logic [7:0] OFS_LOCK_L = 8'h88;
  localparam logic [7:0] OFS_CN0_CFG = 8'h8C;
  localparam logic [7:0] OFS_BS_CFG = 8'h90;
  localparam logic [7:0] OFS_SC_CFG = 8'h94;
  localparam logic [7:0] OFS_SYM_CFG = 8'h98;
  localparam logic [7:0] OFS_FL_CFG = 8'h9C;
  localparam logic [7:0] OFS_FL_THR = 8'hA0;
  localparam logic [7:0] OFS_COMMIT = 8'hFC;

  if ((NPROF < 2) || (NPROF > 16) || !acg_pkg::is_pow2(NPROF)) begin : g_param_check
    $error("acg_trk_prof: NPROF must be a power of two from 2 to 16");
  end

  // Reset values of the register images (profile chapter of the loop engine).
  localparam logic [31:0] RST_PCTRL = 32'h0000_0001;
  localparam logic [31:0] RST_LOCK_K = 32'hAA7F_0653;
  localparam logic [31:0] RST_LOCK_L = 32'h0000_F032;
  localparam logic [31:0] RST_CN0_CFG = 32'h1E00_00B4;
  localparam logic [31:0] RST_BS_CFG = 32'h0004_2654;
  localparam logic [31:0] RST_SC_CFG = 32'h0000_0020;
  localparam logic [31:0] RST_SYM_CFG = 32'h0000_0101;
  localparam logic [31:0] RST_FL_CFG = 32'h0000_604A;
  localparam logic [31:0] RST_FL_THR = 32'h0000_6680;

  // Register image of one offset of a profile (0 for offsets that map to nothing).
  function automatic logic [31:0] image(acg_trk_prof_t p, logic [7:0] ofs);
    logic [31:0] r;
    r = '0;
    if ((ofs < 8'h1C) || ((ofs >= OFS_COEF1) && (ofs < OFS_COEF1 + 8'h1C))) begin
      r[20:0] = p.bank[ofs[6]][ofs[4:2]];
    end
    unique case (ofs)
      OFS_PCTRL:   r[0] = p.order3;
      OFS_LOCK_K:  r = {p.lock.k2, p.lock.k1};
      OFS_LOCK_L:  r[15:0] = {p.lock.lp, p.lock.lo};
      OFS_CN0_CFG: r = {p.lock.cn0_ofs, 8'd0, p.lock.cn0_log2k, p.lock.cn0_m};
      OFS_BS_CFG:  r[18:0] = {p.lock.bs_max, p.lock.bs_confirm, p.lock.bs_win, p.lock.bs_epochs};
      OFS_SC_CFG:  r[6:0] = {p.lock.sc_confirm, p.lock.sc_err};
      OFS_SYM_CFG: r[9:0] = {p.lock.sym_shift, p.lock.sym_epochs};
      OFS_FL_CFG:  r[14:0] = {p.lock.fl_ratio, p.lock.fl_log2n};
      OFS_FL_THR:  r[30:0] = p.lock.fl_thr;
      default:     ;
    endcase
    return r;
  endfunction

  // Profile with the register image r written at offset ofs.
  function automatic acg_trk_prof_t update(acg_trk_prof_t p, logic [7:0] ofs, logic [31:0] r);
    acg_trk_prof_t n;
    n = p;
    if ((ofs < 8'h1C) || ((ofs >= OFS_COEF1) && (ofs < OFS_COEF1 + 8'h1C))) begin
      n.bank[ofs[6]][ofs[4:2]] = r[20:0];
    end
    unique case (ofs)
      OFS_PCTRL:   n.order3 = r[0];
      OFS_LOCK_K:  {n.lock.k2, n.lock.k1} = r;
      OFS_LOCK_L:  {n.lock.lp, n.lock.lo} = r[15:0];
      OFS_CN0_CFG: begin
        n.lock.cn0_ofs   = r[31:16];
        n.lock.cn0_log2k = r[7:5];
        n.lock.cn0_m     = r[4:0];
      end
      OFS_BS_CFG:  {n.lock.bs_max, n.lock.bs_confirm, n.lock.bs_win, n.lock.bs_epochs} = r[18:0];
      OFS_SC_CFG:  {n.lock.sc_confirm, n.lock.sc_err} = r[6:0];
      OFS_SYM_CFG: {n.lock.sym_shift, n.lock.sym_epochs} = r[9:0];
      OFS_FL_CFG:  {n.lock.fl_ratio, n.lock.fl_log2n} = r[14:0];
      OFS_FL_THR:  n.lock.fl_thr = r[30:0];
      default:     ;
    endcase
    return n;
  endfunction

  function automatic acg_trk_prof_t reset_prof();
    acg_trk_prof_t p;
    p = '0;
    p = update(p, OFS_PCTRL, RST_PCTRL);
    p = update(p, OFS_LOCK_K, RST_LOCK_K);
    p = update(p, OFS_LOCK_L, RST_LOCK_L);
    p = update(p, OFS_CN0_CFG, RST_CN0_CFG);
    p = update(p, OFS_BS_CFG, RST_BS_CFG);
    p = update(p, OFS_SC_CFG, RST_SC_CFG);
    p = update(p, OFS_SYM_CFG, RST_SYM_CFG);
    p = update(p, OFS_FL_CFG, RST_FL_CFG);
    p = update(p, OFS_FL_THR, RST_FL_THR);
    return p;
  endfunction

  localparam acg_trk_prof_t PROF_RESET = reset_prof();

  localparam int unsigned PROF_W = $bits(acg_trk_prof_t);
  // Active set RAM: NPROF words used, padded in depth to a RAM macro (ram_words).
  localparam int unsigned ACT_WORDS = ram_words(NPROF, PROF_W);

  acg_trk_prof_t             stage_q            [NPROF];
  logic          [NPROF-1:0] committed_q;
  logic                      act_conflict;
  logic                      act_rd_committed_q;
  logic                      act_fwd_q;
  acg_trk_prof_t             act_fwd_data_q;
  acg_trk_prof_t             act_rd;
  acg_trk_prof_t             sel_stage;
  logic                      ofs_coef;
  logic                      ofs_mapped;
  logic                      is_commit;
  logic                      do_write;
  logic                      do_commit;
  logic          [     31:0] new_image;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign sel_stage = stage_q[reg_prof_i];
  assign ofs_coef = (reg_offset_i[1:0] == 2'b00) && (reg_offset_i[7] == 1'b0) &&
      (reg_offset_i[5] == 1'b0) && (reg_offset_i[4:2] != 3'd7);
  assign ofs_mapped = ofs_coef || (reg_offset_i == OFS_PCTRL) || (reg_offset_i == OFS_LOCK_K) ||
      (reg_offset_i == OFS_LOCK_L) || (reg_offset_i == OFS_CN0_CFG) ||
      (reg_offset_i == OFS_BS_CFG) || (reg_offset_i == OFS_SC_CFG) ||
      (reg_offset_i == OFS_SYM_CFG) || (reg_offset_i == OFS_FL_CFG) ||
      (reg_offset_i == OFS_FL_THR);
  assign is_commit = (reg_offset_i == OFS_COMMIT);

  assign reg_hit_o = ofs_mapped | is_commit;
  // COMMIT is write-only: a read returns 0.
  assign reg_rdata_o = ofs_mapped ? image(sel_stage, reg_offset_i) : '0;

  assign do_write = reg_access_i & reg_write_i & ofs_mapped;
  assign do_commit = reg_access_i & reg_write_i & is_commit & reg_wmask_i[0] & reg_wdata_i[0];
  assign new_image = (image(sel_stage, reg_offset_i) & ~reg_wmask_i) | (reg_wdata_i & reg_wmask_i);

  // ------------------------------------------------------------------------------------------
  // Staging and active registers
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NPROF; p++) begin : g_prof
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[p] <= PROF_RESET;
      end else if (do_write && (reg_prof_i == PIDX_W'(p))) begin
        stage_q[p] <= update(stage_q[p], reg_offset_i, new_image);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        committed_q[p] <= 1'b0;
      end else if (do_commit && (reg_prof_i == PIDX_W'(p))) begin
        committed_q[p] <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Active set: read every cycle at act_sel_i. A COMMIT of the profile being read writes the
  // RAM at the address being read (not allowed by the RAM wrapper): the read is skipped and
  // the committed word forwarded for one cycle. Until its first COMMIT a profile reads its
  // reset values (the RAM has no reset).
  // ------------------------------------------------------------------------------------------
  assign act_conflict = do_commit && (reg_prof_i == act_sel_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_fwd_q          <= 1'b0;
      act_rd_committed_q <= 1'b0;
    end else begin
      act_fwd_q          <= act_conflict;
      act_rd_committed_q <= committed_q[act_sel_i] || act_conflict;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_conflict) begin
      act_fwd_data_q <= sel_stage;
    end
  end

  acg_ram_1r1w #(
      .WORDS(ACT_WORDS),
      .WIDTH(PROF_W)
  ) u_active (
      .clk_i    (clk_i),
      .wr_en_i  (do_commit),
      .wr_addr_i($clog2(ACT_WORDS)'(reg_prof_i)),
      .wr_data_i(sel_stage),
      .rd_en_i  (!act_conflict),
      .rd_addr_i($clog2(ACT_WORDS)'(act_sel_i)),
      .rd_data_o(act_rd)
  );

  always_comb begin
    if (!act_rd_committed_q) begin
      act_o = PROF_RESET;
    end else if (act_fwd_q) begin
      act_o = act_fwd_data_q;
    end else begin
      act_o = act_rd;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_write_xor_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(do_write && do_commit))
  else $error("acg_trk_prof: a write and a commit in one access");

  a_access_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(reg_access_i))
  else $error("acg_trk_prof: unknown access strobe");
`endif

endmodule
