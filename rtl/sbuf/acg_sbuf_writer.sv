// acg_sbuf_writer: write side of one band buffer.
// Function: registers each word from the conditioner, packs its samples to the stored width
//   (CFG.smp_bits per component) with the segment-start flag on top, and writes it to bank
//   (w mod banks), row ((w mod words) / banks) of the band, w being the word write index.
//   Keeps the write index, the segment base index and time, the discontinuity count and
//   the writer status.
// Latency: a word on wr_valid_i in cycle t is written to the RAM in cycle t + 1
//   (ram_we_o, absolute bank priority) and counted in widx_o and wstat_o from cycle t + 2.
// Handshakes: none; the writer accepts a word every cycle and never back-pressures.
module acg_sbuf_writer #(
    parameter  acg_pkg::acg_cfg_t CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type               word_t    = acg_pkg::acg_sword_t,
    localparam int unsigned       SB        = CFG.smp_bits,
    localparam int unsigned       RAM_W     = 16 * SB + 1,
    localparam int unsigned       BANK_BITS = $clog2(CFG.sbuf_banks),
    localparam int unsigned       BANK_W    = (BANK_BITS > 0) ? BANK_BITS : 1,
    localparam int unsigned       ROW_W     = $clog2(CFG.sbuf_words / CFG.sbuf_banks),
    localparam int unsigned       WIDX_W    = acg_sbuf_pkg::SBUF_WIDX_W
) (
    // Clock and reset
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Word from the conditioner's FIFO
    input  logic                                           wr_valid_i,
    input  word_t                                          wr_word_i,
    // RAM write (the bank arbiter gives it absolute priority)
    output logic                                           ram_we_o,
    output logic                     [         BANK_W-1:0] ram_bank_o,
    output logic                     [          ROW_W-1:0] ram_row_o,
    output logic                     [          RAM_W-1:0] ram_wdata_o,
    // Write index in words: words written to the RAM before this cycle
    output logic                     [         WIDX_W-1:0] widx_o,
    // Writer status
    output acg_pkg::acg_sbuf_wstat_t                       wstat_o,
    output logic                     [acg_pkg::SIDX_W-1:0] seg_sidx_o,
    output logic                     [acg_pkg::TIME_W-1:0] seg_time_o,
    output logic                     [               31:0] disc_count_o,
    output logic                                           disc_evt_o
);

  import acg_pkg::*;

  localparam int unsigned DATA_W = 16 * SB;
  localparam int unsigned ADDR_W = $clog2(CFG.sbuf_words);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sbuf_writer: invalid configuration");
  end

  // Input register: the conditioner's FIFO output is registered before it reaches the bank
  // arbiters, so the write request comes from a flop.
  logic              in_valid_q;
  logic [DATA_W-1:0] in_data_q;
  logic [TIME_W-1:0] in_ttag_q;
  logic              in_disc_q;
  logic [DATA_W-1:0] in_data_packed;

  logic [WIDX_W-1:0] widx_q;
  logic              active_q;
  logic [SIDX_W-1:0] seg_sidx_q;
  logic [TIME_W-1:0] seg_time_q;
  logic [      31:0] disc_count_q;
  logic              seg_start;
  logic [ADDR_W-1:0] wr_addr;

  // Packing: sample j at bits [2 SB j +: 2 SB], I code above Q code; a 2-bit code keeps
  // sign and mag[2].
  for (genvar j = 0; j < SMP_PER_WORD; j++) begin : g_pack
    if (SB == 4) begin : g_smp4
      assign in_data_packed[2*SB*j+SB+:SB] = wr_word_i.smp[j].i;
      assign in_data_packed[2*SB*j+:SB]    = wr_word_i.smp[j].q;
    end else begin : g_smp2
      assign in_data_packed[2*SB*j+SB+:SB] = {wr_word_i.smp[j].i.sign, wr_word_i.smp[j].i.mag[2]};
      assign in_data_packed[2*SB*j+:SB]    = {wr_word_i.smp[j].q.sign, wr_word_i.smp[j].q.mag[2]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      in_data_q <= in_data_packed;
      in_ttag_q <= wr_word_i.ttag;
      in_disc_q <= wr_word_i.disc;
    end
  end

  // A word starts a segment when it carries disc or is the first word after reset.
  assign seg_start   = in_disc_q | ~active_q;

  // RAM write in the cycle after the word arrived.
  assign wr_addr     = widx_q[ADDR_W-1:0];
  assign ram_we_o    = in_valid_q;
  assign ram_bank_o  = BANK_W'(wr_addr & ADDR_W'(CFG.sbuf_banks - 1));
  assign ram_row_o   = ROW_W'(wr_addr >> BANK_BITS);
  assign ram_wdata_o = {seg_start, in_data_q};

  // Write index and segment state advance at the edge that ends the RAM write cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      widx_q   <= '0;
      active_q <= 1'b0;
    end else if (in_valid_q) begin
      widx_q   <= widx_q + WIDX_W'(1);
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_sidx_q <= '0;
      seg_time_q <= '0;
    end else if (in_valid_q && seg_start) begin
      seg_sidx_q <= {widx_q, 3'b000};
      seg_time_q <= in_ttag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_count_q <= '0;
    end else if (in_valid_q && in_disc_q) begin
      disc_count_q <= disc_count_q + 32'd1;
    end
  end

  assign widx_o          = widx_q;
  assign wstat_o.wr_sidx = {widx_q, 3'b000};
  assign wstat_o.active  = active_q;
  assign seg_sidx_o      = seg_sidx_q;
  assign seg_time_o      = seg_time_q;
  assign disc_count_o    = disc_count_q;
  assign disc_evt_o      = in_valid_q & in_disc_q;

  // Assertions
`ifndef SYNTHESIS
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wr_valid_i))
  else $error("acg_sbuf_writer: unknown wr_valid_i");

  a_widx_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q |=> (widx_q == $past(
      widx_q
  ) + WIDX_W'(1)))
  else $error("acg_sbuf_writer: write index did not advance by one word");

  a_widx_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_q |=> (widx_q == $past(widx_q)))
  else $error("acg_sbuf_writer: write index moved without a write");

  a_active_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |=> active_q)
  else $error("acg_sbuf_writer: active dropped");
`endif

endmodule
