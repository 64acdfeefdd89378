// acg_dma_cg_ctrl: DMA clock-gate controller, bus domain (free-running bus clock).
// Function: a clear of CG_EN.DMA (en_i) stops the DMA's clocks only once the DMA is idle. The
//   gate state ON (on_q, reset 1) is set in every cycle with en_i high or the DMA's core-side
//   activity high (core_busy_i, a core-domain flop synchronized here), and cleared after
//   QUIET consecutive cycles with en_i low, idle_i high (the DMA's cg_idle_o) and the
//   synchronized activity low. bus_en_o, the enable of the DMA's bus-side gate, is
//   en_i | on_q | the synchronized activity, so a record presented while the gates are closed
//   opens the bus side as soon as its activity crosses. on_o (on_q) is synchronized into the
//   core domain by the caller for the core-side gate.
// Latency: bus_en_o rises in the cycle after a synchronizer output or en_i rises at an edge
//   (same cycle: combinational OR of flops); falls QUIET + 1 cycles after the last non-quiet
//   cycle.
// Handshakes: none (levels).
module acg_dma_cg_ctrl #(
    // Consecutive quiet cycles before the gate closes
    parameter int unsigned QUIET = 4
) (
    // Clock and reset (bus domain, free-running clock)
    input  logic clk_i,
    input  logic rst_ni,
    // CG_EN.DMA (bus-domain register value, reset hold included)
    input  logic en_i,
    // DMA idle for the gate (cg_idle_o, bus domain, from the DMA's gated bus clock)
    input  logic idle_i,
    // DMA core-side activity (core-domain flop, asynchronous here)
    input  logic core_busy_i,
    // Enable of the DMA's bus-side clock gate
    output logic bus_en_o,
    // Gate state ON (to be synchronized into the core domain for the core-side gate)
    output logic on_o
);

  localparam int unsigned QUIET_W = $clog2(QUIET + 1);
  localparam logic [QUIET_W-1:0] QUIET_LAST = QUIET_W'(QUIET - 1);

  if (QUIET < 2) begin : g_param_check
    $error("acg_dma_cg_ctrl: QUIET must be at least 2");
  end

  logic               core_busy_bus;
  logic               quiet;
  logic [QUIET_W-1:0] quiet_cnt_q;
  logic               on_q;

  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_busy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (core_busy_i),
      .q_o   (core_busy_bus)
  );

  // ------------------------------------------------------------------------------------------
  // Gate state: the clocks stop only after QUIET quiet cycles in a row. The margin covers the
  // DMA's registered idle, its own synchronizer of the same activity level (which may resolve
  // one cycle apart from the one above) and its ring events registered one cycle after the
  // state they follow.
  // ------------------------------------------------------------------------------------------
  assign quiet = !en_i && idle_i && !core_busy_bus;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_cnt_q <= '0;
    end else if (!quiet) begin
      quiet_cnt_q <= '0;
    end else if (quiet_cnt_q != QUIET_LAST) begin
      quiet_cnt_q <= quiet_cnt_q + QUIET_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= 1'b1;
    end else if (!quiet) begin
      on_q <= 1'b1;
    end else if (quiet_cnt_q == QUIET_LAST) begin
      on_q <= 1'b0;
    end
  end

  assign bus_en_o = en_i || on_q || core_busy_bus;
  assign on_o     = on_q;

  // Assertions
`ifndef SYNTHESIS
  // The bus-side gate is never closed while the DMA is not idle, its core side is active or
  // CG_EN.DMA is 1.
  a_closed_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bus_en_o |-> (idle_i && !core_busy_bus && !en_i))
  else $error("acg_dma_cg_ctrl: DMA clock gate closed while the DMA is not idle");

  // ON falls only after QUIET quiet cycles in a row, and rises after any other cycle.
  a_close_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (on_q && quiet && (quiet_cnt_q == QUIET_LAST)) |=> !on_q)
  else $error("acg_dma_cg_ctrl: gate state not cleared after the quiet cycles");

  a_open_on_activity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quiet |=> on_q)
  else $error("acg_dma_cg_ctrl: gate state not set after a non-quiet cycle");

  a_fall_only_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (on_q && !(quiet && (quiet_cnt_q == QUIET_LAST))) |=> on_q)
  else $error("acg_dma_cg_ctrl: gate state cleared before the quiet cycles");
`endif

endmodule
