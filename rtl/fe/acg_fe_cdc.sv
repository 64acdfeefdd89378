// acg_fe_cdc: crossing of one front-end port's streams into the core domain.
// Function: the sample-to-core asynchronous FIFO of packed words (the write side never
//   waits: acg_fe_pack drops a word on a full FIFO), the asynchronous FIFO of spectrum-dump
//   record beats, and the core-side output registers of both streams; the drop event leaves
//   from a flop in the sample domain.
// Latency: a word or beat reaches its output one core cycle after its FIFO presents it (the
//   FIFO's own crossing latency before); drop_evt_o one sample cycle after drop_evt_i.
// Handshakes: write sides valid/ready (sample domain), read sides valid/ready (core domain,
//   one entry a core cycle, no bubble); word_ready_i is high whenever a word is presented
//   (asserted: the sample buffer never back-pressures the conditioner).
// Reset: rst_ni (sample) and core_rst_ni (core) must overlap (each FIFO is reset from both).
module acg_fe_cdc #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN
) (
    // Sample clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Packed words and the drop event (sample domain)
    input  logic                   wr_valid_i,
    output logic                   wr_ready_o,
    input  acg_pkg::acg_sword_t    wr_data_i,
    input  logic                   drop_evt_i,
    output logic                   drop_evt_o,
    // Spectrum-dump record beats (sample domain)
    input  logic                   dwr_valid_i,
    output logic                   dwr_ready_o,
    input  acg_pkg::acg_rec_beat_t dwr_beat_i,
    // Core clock and reset
    input  logic                   core_clk_i,
    input  logic                   core_rst_ni,
    // Words to the sample buffer (core domain)
    output logic                   word_valid_o,
    output acg_pkg::acg_sword_t    word_o,
    input  logic                   word_ready_i,
    // Spectrum-dump beats to the record merger (core domain)
    output logic                   spec_valid_o,
    output acg_pkg::acg_rec_beat_t spec_o,
    input  logic                   spec_ready_i
);

  import acg_fe_pkg::*;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_fe_cdc: invalid configuration");
  end

  logic                   drop_evt_q;
  logic                   word_fifo_valid;
  logic                   word_fifo_ready;
  acg_pkg::acg_sword_t    word_fifo_data;
  logic                   word_out_valid_q;
  acg_pkg::acg_sword_t    word_out_q;
  logic                   spec_fifo_valid;
  logic                   spec_fifo_ready;
  acg_pkg::acg_rec_beat_t spec_fifo_beat;
  logic                   spec_out_valid_q;
  acg_pkg::acg_rec_beat_t spec_out_q;

  // ------------------------------------------------------------------------------------------
  // Asynchronous FIFOs
  // ------------------------------------------------------------------------------------------
  acg_fifo_async #(
      .data_t(acg_pkg::acg_rec_beat_t),
      .DEPTH (FIFO_DEPTH)
  ) u_spec_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(dwr_valid_i),
      .wr_ready_o(dwr_ready_o),
      .wr_data_i (dwr_beat_i),
      .rd_clk_i  (core_clk_i),
      .rd_rst_ni (core_rst_ni),
      .rd_valid_o(spec_fifo_valid),
      .rd_ready_i(spec_fifo_ready),
      .rd_data_o (spec_fifo_beat)
  );

  acg_fifo_async #(
      .data_t(acg_pkg::acg_sword_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .wr_clk_i  (clk_i),
      .wr_rst_ni (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready_o),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (core_clk_i),
      .rd_rst_ni (core_rst_ni),
      .rd_valid_o(word_fifo_valid),
      .rd_ready_i(word_fifo_ready),
      .rd_data_o (word_fifo_data)
  );

  // ------------------------------------------------------------------------------------------
  // Core-side output registers: word_o, spec_o and their valids come from flops, not from the
  // FIFOs' read multiplexers (whose select is the read pointer), so that the consumer's logic
  // starts a new core cycle. Each register takes the FIFO's oldest entry when it is empty or
  // its entry is taken in this cycle (one entry a cycle, no bubble); ready passes through to
  // the FIFO's read side. A word or beat reaches the output one core cycle after the FIFO
  // presents it.
  // ------------------------------------------------------------------------------------------
  assign word_fifo_ready = ~word_out_valid_q | word_ready_i;
  assign spec_fifo_ready = ~spec_out_valid_q | spec_ready_i;

  always_ff @(posedge core_clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      word_out_valid_q <= 1'b0;
      spec_out_valid_q <= 1'b0;
    end else begin
      if (word_fifo_ready) word_out_valid_q <= word_fifo_valid;
      if (spec_fifo_ready) spec_out_valid_q <= spec_fifo_valid;
    end
  end

  always_ff @(posedge core_clk_i) begin
    if (word_fifo_ready && word_fifo_valid) word_out_q <= word_fifo_data;
    if (spec_fifo_ready && spec_fifo_valid) spec_out_q <= spec_fifo_beat;
  end

  assign word_valid_o = word_out_valid_q;
  assign word_o       = word_out_q;
  assign spec_valid_o = spec_out_valid_q;
  assign spec_o       = spec_out_q;

  // The drop event leaves from a flop one sample cycle after the drop (CNT_DROP counts the
  // unregistered event in the cycle of the drop).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_evt_q <= 1'b0;
    end else begin
      drop_evt_q <= drop_evt_i;
    end
  end

  assign drop_evt_o = drop_evt_q;

  // Assertions
`ifndef SYNTHESIS
  // The sample buffer never back-pressures the conditioner.
  a_word_ready :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni) word_valid_o |-> word_ready_i)
  else $error("acg_fe_cdc: word_ready_i low while a word is presented");

  // An output register holds its entry until it is taken.
  a_spec_out_held :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
      (spec_valid_o && !spec_ready_i) |=> (spec_valid_o && $stable(
      spec_o
  )))
  else $error("acg_fe_cdc: spectrum beat changed before the merger took it");

  a_word_out_held :
  assert property (@(posedge core_clk_i) disable iff (!core_rst_ni)
      (word_valid_o && !word_ready_i) |=> (word_valid_o && $stable(
      word_o
  )))
  else $error("acg_fe_cdc: word changed before the sample buffer took it");
`endif

endmodule
