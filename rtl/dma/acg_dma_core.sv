// acg_dma_core: core-domain side of the results DMA.
// Function: one acg_dma_stage per ring; merges the rings' drop events into rec_drop_evt_o
//   (one-cycle pulses at least DMA_EVT_GAP cycles apart, drops inside the gap merged into
//   the next pulse); gives each ring's drop pulses to its producer (stage_drop_o); registers
//   the OR of the rings' busy flags for the crossing, and the activity for the DMA's clock
//   gate (cg_busy_o: a beat presented in the previous cycle, a ring busy, a drop event
//   pending or in its gap).
// Latency: a drop pulses rec_drop_evt_o two cycles after the record's first beat when no
//   pulse was given in the previous DMA_EVT_GAP - 1 cycles.
// Handshakes: rec_i valid only; stage_* valid/ready towards the asynchronous FIFOs.
module acg_dma_core #(
    parameter acg_pkg::acg_cfg_t CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter type               rec_t = acg_pkg::acg_rec_beat_t
) (
    // Clock and reset (core domain)
    input logic clk_i,
    input logic rst_ni,
    // Record ports, one per ring
    input rec_t [acg_pkg::DMA_RINGS-1:0] rec_i,
    // Staged beats towards the asynchronous FIFOs
    output logic [acg_pkg::DMA_RINGS-1:0] stage_valid_o,
    input logic [acg_pkg::DMA_RINGS-1:0] stage_ready_i,
    output acg_dma_pkg::dma_beat_t [acg_pkg::DMA_RINGS-1:0] stage_beat_o,
    // Drop counts (gray) and events
    output logic [acg_pkg::DMA_RINGS-1:0][acg_dma_pkg::DMA_DROP_W-1:0] drop_gray_o,
    output logic rec_drop_evt_o,
    // Per-ring drop pulse, one per dropped record, one cycle after its first beat
    output logic [acg_pkg::DMA_RINGS-1:0] stage_drop_o,
    // Any ring busy (registered, for the synchronizer)
    output logic busy_o,
    // Activity for the clock gate (registered): see the header
    output logic cg_busy_o
);

  import acg_dma_pkg::*;

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;
  localparam logic [DMA_EVT_GAP_W-1:0] GAP_LOAD = DMA_EVT_GAP_W'(DMA_EVT_GAP - 1);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_dma_core: invalid configuration");
  end

  logic [        RINGS-1:0] drop_evt;
  logic [        RINGS-1:0] stage_busy;
  logic [DMA_EVT_GAP_W-1:0] gap_q;
  logic                     pend_q;
  logic                     evt_q;
  logic                     busy_q;
  logic                     fire;
  logic                     rec_any;
  logic                     cg_busy_q;

  for (genvar r = 0; r < RINGS; r++) begin : g_stage
    acg_dma_stage #(
        .CFG  (CFG),
        .rec_t(rec_t)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rec_i      (rec_i[r]),
        .out_valid_o(stage_valid_o[r]),
        .out_ready_i(stage_ready_i[r]),
        .out_beat_o (stage_beat_o[r]),
        .drop_evt_o (drop_evt[r]),
        .drop_gray_o(drop_gray_o[r]),
        .busy_o     (stage_busy[r])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Drop event: pulse, then a gap of DMA_EVT_GAP - 1 cycles during which drops are remembered
  // ------------------------------------------------------------------------------------------
  assign fire = (gap_q == '0) && ((drop_evt != '0) || pend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q  <= '0;
      pend_q <= 1'b0;
      evt_q  <= 1'b0;
    end else begin
      evt_q <= fire;
      if (fire) begin
        gap_q  <= GAP_LOAD;
        pend_q <= 1'b0;
      end else if (gap_q != '0) begin
        gap_q  <= gap_q - DMA_EVT_GAP_W'(1);
        pend_q <= pend_q || (drop_evt != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= (stage_busy != '0);
    end
  end

  // Clock-gate activity: the beat presented in this cycle (taken at the edge that ends it,
  // the gate having been opened by its valid bit) keeps the gate open in the next cycle, by
  // which the staging's busy condition or its drop event holds it. A drop event holds it
  // through its pulse and gap, so the drop count's crossing settles with the clock running.
  always_comb begin
    rec_any = 1'b0;
    for (int unsigned r = 0; r < RINGS; r++) begin
      rec_any = rec_any || rec_i[r].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_busy_q <= 1'b0;
    end else begin
      cg_busy_q <= rec_any || (stage_busy != '0) || (drop_evt != '0) || pend_q || evt_q ||
          (gap_q != '0);
    end
  end

  assign cg_busy_o      = cg_busy_q;
  assign rec_drop_evt_o = evt_q;
  assign stage_drop_o   = drop_evt;
  assign busy_o         = busy_q;

  // Assertions
`ifndef SYNTHESIS
  // Cycles since the last pulse, saturating at DMA_EVT_GAP (independent of gap_q).
  logic [DMA_EVT_GAP_W:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= (DMA_EVT_GAP_W + 1)'(DMA_EVT_GAP);
    end else if (evt_q) begin
      since_q <= (DMA_EVT_GAP_W + 1)'(1);
    end else if (32'(since_q) < DMA_EVT_GAP) begin
      since_q <= since_q + (DMA_EVT_GAP_W + 1)'(1);
    end
  end

  a_evt_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_q |-> (32'(since_q) >= DMA_EVT_GAP))
  else $error("acg_dma_core: drop event pulses closer than DMA_EVT_GAP");
`endif

endmodule
