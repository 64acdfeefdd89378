// acg_trk_slots: per-message slot RAMs of the tracking-loop engine.
// Function: each message in flight keeps its fields in six slot RAMs (acg_ram_1r1w): the
//   carrier filter, code filter, output and finger-sum words written at issue, the carrier
//   and code filter results written when ready. Each word is read once, at a fixed cycle of
//   the schedule. Every write and read point sees the messages in issue order, so a counter
//   per point (wrapping at SLOTS) gives the slot. A message holds its slot from issue to its
//   last slot read (k = K_ACC_RD); slot_free_o is low while all SLOTS are held.
// Latency: read data one cycle after the read strobe (k = K_FILT_RD + 1, K_CODE_RD + 1,
//   K_OUT_RD + 1, K_ACC_RD + 1).
// Handshakes: none (fixed schedule); issue_i only while slot_free_o.
module acg_trk_slots #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned NCH = CFG.num_chan,
    localparam int unsigned NF = CFG.num_fingers,
    // A channel is in flight at most once (not fetched again before its write-back), so NCH
    // slots suffice when there are fewer channels than SLOTS_MAX.
    localparam int unsigned SLOTS = (NCH < acg_trk_pkg::SLOTS_MAX) ? NCH : acg_trk_pkg::SLOTS_MAX
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Issue: slot allocation and the words written at issue
    input logic issue_i,
    output logic slot_free_o,
    input acg_trk_pkg::acg_trk_slot_filt_t filt_i,
    input acg_trk_pkg::acg_trk_slot_code_t code_i,
    input acg_trk_pkg::acg_trk_slot_out_t out_i,
    input logic [NF*2*acg_pkg::ACC_W-1:0] acc_i,  // the configuration's fingers
    // Filter results
    input logic cf_wr_i,
    input acg_trk_pkg::acg_trk_slot_cf_t cf_i,
    input logic cd_wr_i,
    input acg_trk_pkg::acg_trk_slot_cd_t cd_i,
    // Read strobes (k = K_FILT_RD, K_CODE_RD, K_OUT_RD, K_ACC_RD) and read data
    input logic filt_rd_i,
    input logic code_rd_i,
    input logic out_rd_i,
    input logic acc_rd_i,
    output acg_trk_pkg::acg_trk_slot_filt_t filt_o,
    output acg_trk_pkg::acg_trk_slot_code_t code_o,
    output acg_trk_pkg::acg_trk_slot_out_t out_o,
    output acg_trk_pkg::acg_trk_slot_acc_t acc_o,
    output acg_trk_pkg::acg_trk_slot_cf_t cf_o,
    output acg_trk_pkg::acg_trk_slot_cd_t cd_o
);

  import acg_pkg::*;
  import acg_trk_pkg::*;

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned HELD_W = $clog2(SLOTS + 1);
  localparam int unsigned ACC_SLOT_W = NF * 2 * acg_pkg::ACC_W;
  // RAM depths: SLOTS slot words are used; an array smaller than a RAM macro is padded in
  // depth so that it maps onto one (acg_trk_pkg::ram_words).
  localparam int unsigned SLOT_FILT_WORDS = ram_words(SLOTS, $bits(acg_trk_slot_filt_t));
  localparam int unsigned SLOT_FILT_AW = $clog2(SLOT_FILT_WORDS);
  localparam int unsigned SLOT_CODE_WORDS = ram_words(SLOTS, $bits(acg_trk_slot_code_t));
  localparam int unsigned SLOT_CODE_AW = $clog2(SLOT_CODE_WORDS);
  localparam int unsigned SLOT_OUT_WORDS = ram_words(SLOTS, $bits(acg_trk_slot_out_t));
  localparam int unsigned SLOT_OUT_AW = $clog2(SLOT_OUT_WORDS);
  localparam int unsigned SLOT_ACC_WORDS = ram_words(SLOTS, ACC_SLOT_W);
  localparam int unsigned SLOT_ACC_AW = $clog2(SLOT_ACC_WORDS);
  localparam int unsigned SLOT_CF_WORDS = ram_words(SLOTS, $bits(acg_trk_slot_cf_t));
  localparam int unsigned SLOT_CF_AW = $clog2(SLOT_CF_WORDS);
  localparam int unsigned SLOT_CD_WORDS = ram_words(SLOTS, $bits(acg_trk_slot_cd_t));
  localparam int unsigned SLOT_CD_AW = $clog2(SLOT_CD_WORDS);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_trk_slots: invalid configuration");
  end
  if (SLOTS < 2) begin : g_slot_check
    $error("acg_trk_slots: at least two message slots are needed");
  end

  typedef logic [SLOT_W-1:0] slot_t;

  slot_t                  issue_slot_q;
  slot_t                  filt_slot_q;
  slot_t                  code_slot_q;
  slot_t                  cf_slot_q;
  slot_t                  cd_slot_q;
  slot_t                  out_slot_q;
  slot_t                  acc_slot_q;
  logic  [    HELD_W-1:0] slots_held_q;
  logic  [ACC_SLOT_W-1:0] acc_rd_nf;

  // ------------------------------------------------------------------------------------------
  // Slot RAMs and their counters. Each write and read point sees the messages in issue
  // order, so a counter per point (wrapping at SLOTS) gives the slot. A message holds its
  // slot from issue to its last slot read (k = K_ACC_RD); the issue waits while all SLOTS
  // are held, so a slot is never rewritten before its last read, and a read and a write in
  // one cycle are always for different slots. SLOTS_MAX * TRK_II > K_ACC_RD: at the
  // initiation interval the issue never waits for a slot.
  // ------------------------------------------------------------------------------------------
  function automatic slot_t slot_next(slot_t s, logic step);
    if (!step) begin
      return s;
    end
    return (s == slot_t'(SLOTS - 1)) ? '0 : s + slot_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_slot_q <= '0;
      filt_slot_q  <= '0;
      code_slot_q  <= '0;
      cf_slot_q    <= '0;
      cd_slot_q    <= '0;
      out_slot_q   <= '0;
      acc_slot_q   <= '0;
    end else begin
      issue_slot_q <= slot_next(issue_slot_q, issue_i);
      filt_slot_q  <= slot_next(filt_slot_q, filt_rd_i);
      code_slot_q  <= slot_next(code_slot_q, code_rd_i);
      cf_slot_q    <= slot_next(cf_slot_q, cf_wr_i);
      cd_slot_q    <= slot_next(cd_slot_q, cd_wr_i);
      out_slot_q   <= slot_next(out_slot_q, out_rd_i);
      acc_slot_q   <= slot_next(acc_slot_q, acc_rd_i);
    end
  end

  // Slots held: +1 at issue, -1 after the last slot read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_held_q <= '0;
    end else begin
      slots_held_q <= slots_held_q + HELD_W'(issue_i) - HELD_W'(acc_rd_i);
    end
  end

  assign slot_free_o = (slots_held_q < HELD_W'(SLOTS));

  acg_ram_1r1w #(
      .WORDS(SLOT_FILT_WORDS),
      .WIDTH($bits(acg_trk_slot_filt_t))
  ) u_slot_filt (
      .clk_i    (clk_i),
      .wr_en_i  (issue_i),
      .wr_addr_i(SLOT_FILT_AW'(issue_slot_q)),
      .wr_data_i(filt_i),
      .rd_en_i  (filt_rd_i),
      .rd_addr_i(SLOT_FILT_AW'(filt_slot_q)),
      .rd_data_o(filt_o)
  );

  acg_ram_1r1w #(
      .WORDS(SLOT_CODE_WORDS),
      .WIDTH($bits(acg_trk_slot_code_t))
  ) u_slot_code (
      .clk_i    (clk_i),
      .wr_en_i  (issue_i),
      .wr_addr_i(SLOT_CODE_AW'(issue_slot_q)),
      .wr_data_i(code_i),
      .rd_en_i  (code_rd_i),
      .rd_addr_i(SLOT_CODE_AW'(code_slot_q)),
      .rd_data_o(code_o)
  );

  acg_ram_1r1w #(
      .WORDS(SLOT_OUT_WORDS),
      .WIDTH($bits(acg_trk_slot_out_t))
  ) u_slot_out (
      .clk_i    (clk_i),
      .wr_en_i  (issue_i),
      .wr_addr_i(SLOT_OUT_AW'(issue_slot_q)),
      .wr_data_i(out_i),
      .rd_en_i  (out_rd_i),
      .rd_addr_i(SLOT_OUT_AW'(out_slot_q)),
      .rd_data_o(out_o)
  );

  // Finger sums: only the configuration's fingers are stored; the others read 0.
  always_comb begin
    acc_o         = '0;
    acc_o[NF-1:0] = acc_rd_nf;
  end

  acg_ram_1r1w #(
      .WORDS(SLOT_ACC_WORDS),
      .WIDTH(ACC_SLOT_W)
  ) u_slot_acc (
      .clk_i    (clk_i),
      .wr_en_i  (issue_i),
      .wr_addr_i(SLOT_ACC_AW'(issue_slot_q)),
      .wr_data_i(acc_i),
      .rd_en_i  (acc_rd_i),
      .rd_addr_i(SLOT_ACC_AW'(acc_slot_q)),
      .rd_data_o(acc_rd_nf)
  );

  acg_ram_1r1w #(
      .WORDS(SLOT_CF_WORDS),
      .WIDTH($bits(acg_trk_slot_cf_t))
  ) u_slot_cf (
      .clk_i    (clk_i),
      .wr_en_i  (cf_wr_i),
      .wr_addr_i(SLOT_CF_AW'(cf_slot_q)),
      .wr_data_i(cf_i),
      .rd_en_i  (out_rd_i),
      .rd_addr_i(SLOT_CF_AW'(out_slot_q)),
      .rd_data_o(cf_o)
  );

  acg_ram_1r1w #(
      .WORDS(SLOT_CD_WORDS),
      .WIDTH($bits(acg_trk_slot_cd_t))
  ) u_slot_cd (
      .clk_i    (clk_i),
      .wr_en_i  (cd_wr_i),
      .wr_addr_i(SLOT_CD_AW'(cd_slot_q)),
      .wr_data_i(cd_i),
      .rd_en_i  (out_rd_i),
      .rd_addr_i(SLOT_CD_AW'(out_slot_q)),
      .rd_data_o(cd_o)
  );

  // Assertions
`ifndef SYNTHESIS
  a_slots_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (slots_held_q <= HELD_W'(SLOTS)) && !(acc_rd_i && (slots_held_q == '0)))
  else $error("acg_trk_slots: slot count out of range");

  a_issue_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> slot_free_o)
  else $error("acg_trk_slots: issue without a free slot");
`endif

endmodule
