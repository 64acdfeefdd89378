// acg_dma: results DMA, four record rings written through an AXI4 write manager.
// Function: core-domain staging (acg_dma_core) crosses to the bus domain through one
//   acg_fifo_async per ring; per-ring bus engines (acg_dma_ring) form bursts that the AW
//   arbiter (acg_dma_aw) issues, the W engine (acg_dma_w) sends in AW order and the B router
//   (acg_dma_b) returns for the commit; the beat data of the rings' bus-side buffers share
//   one RAM (acg_dma_buf). Registers in acg_dma_regs. Specified in
//   doc/units/dma.rst.
// Latency: see the specification; records are exposed only after OKAY responses.
// Handshakes: rec_i valid only (never back-pressured); register port (acg_pkg); AXI4 AW, W,
//   B with valid held until ready. Events are one-cycle pulses in their own domain.
// idle_o: registered; no record staged or in flight and no burst outstanding. full_drop_o:
//   registered pulse, a ring in RUN dropped a record because the ring lacked room. Clock
//   gate: rec_valid_o (any record beat, combinational), core_busy_o (core activity,
//   registered) and cg_idle_o (idle and no coalescing timer, registered), power chapter.
module acg_dma #(
    parameter acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter type                                         axi_req_t = acg_pkg::acg_axi_req_t,
    parameter type                                         axi_rsp_t = acg_pkg::acg_axi_rsp_t,
    parameter type                                         reg_req_t = acg_pkg::acg_reg_req_t,
    parameter type                                         reg_rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter type                                         rec_t     = acg_pkg::acg_rec_beat_t,
    parameter logic              [acg_pkg::REG_ADDR_W-1:0] BASE      = 20'h0_1000
) (
    // Core domain: clock, reset and record ports
    input  logic                              clk_core_i,
    input  logic                              rst_core_ni,
    input  rec_t     [acg_pkg::DMA_RINGS-1:0] rec_i,
    output logic                              rec_drop_evt_o,
    output logic     [acg_pkg::DMA_RINGS-1:0] stage_drop_o,
    // Core domain: clock-gate terms (record beat presented, core-side activity)
    output logic                              rec_valid_o,
    output logic                              core_busy_o,
    // Bus domain: clock and reset
    input  logic                              clk_bus_i,
    input  logic                              rst_bus_ni,
    // Bus domain: register port (base BASE)
    input  reg_req_t                          reg_req_i,
    output reg_rsp_t                          reg_rsp_o,
    // Bus domain: AXI4 write manager
    output axi_req_t                          axi_req_o,
    input  axi_rsp_t                          axi_rsp_i,
    // Bus domain: events (one-cycle pulses)
    output logic     [acg_pkg::DMA_RINGS-1:0] ring_thresh_evt_o,
    output logic     [acg_pkg::DMA_RINGS-1:0] ring_err_evt_o,
    // Bus domain: quiesce and idle
    input  logic                              quiesce_i,
    output logic                              idle_o,
    // Bus domain: a ring in RUN dropped a record by the ring-full rule (one-cycle pulse)
    output logic                              full_drop_o,
    // Bus domain: idle for the clock gate (idle and no interrupt-coalescing timer running)
    output logic                              cg_idle_o
);

  import acg_dma_pkg::*;

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;
  localparam logic [3:0] AWCACHE_NORMAL_NONBUF = 4'b0010;
  localparam logic [2:0] AWSIZE_16B = 3'b100;
  localparam int unsigned BUF_ADDR_W = $clog2(buf_beats(CFG.dma_stage_beats));

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_dma: invalid configuration");
  end

  // Core domain
  logic           [              RINGS-1:0]                          stage_valid;
  logic           [              RINGS-1:0]                          stage_ready;
  dma_beat_t      [              RINGS-1:0]                          stage_beat;
  logic           [              RINGS-1:0][         DMA_DROP_W-1:0] drop_gray_core;
  logic                                                              core_busy;
  logic                                                              core_cg_busy;

  // Bus domain
  logic           [              RINGS-1:0]                          xing_valid;
  logic           [              RINGS-1:0]                          xing_ready;
  dma_beat_t      [              RINGS-1:0]                          xing_beat;
  logic           [              RINGS-1:0][         DMA_DROP_W-1:0] drop_gray_bus;
  logic                                                              core_busy_bus;
  dma_ring_cfg_t  [              RINGS-1:0]                          ring_cfg;
  dma_ring_stat_t [              RINGS-1:0]                          ring_stat;
  logic           [              RINGS-1:0]                          req_valid;
  logic           [              RINGS-1:0][acg_pkg::AXI_ADDR_W-1:0] req_addr;
  dma_len_t       [              RINGS-1:0]                          req_len;
  logic           [              RINGS-1:0]                          req_gnt;
  logic           [              RINGS-1:0]                          buf_wr_req;
  logic           [              RINGS-1:0]                          buf_wr_gnt;
  logic           [              RINGS-1:0][         BUF_ADDR_W-1:0] buf_wr_ptr;
  logic           [              RINGS-1:0][acg_pkg::DMA_BEAT_W-1:0] buf_wr_data;
  logic           [              RINGS-1:0]                          buf_valid;
  logic           [              RINGS-1:0]                          buf_last;
  logic           [              RINGS-1:0][         BUF_ADDR_W-1:0] buf_rd_ptr;
  logic           [              RINGS-1:0]                          buf_pop;
  logic           [acg_pkg::DMA_BEAT_W-1:0]                          buf_rdata;
  logic           [              RINGS-1:0]                          meta_push;
  dma_bmeta_t                                                        meta;
  logic           [              RINGS-1:0]                          b_valid;
  logic           [                    1:0]                          b_resp;
  logic                                                              order_valid;
  logic                                                              order_ready;
  dma_order_t                                                        order;
  logic                                                              w_pending;
  logic                                                              aw_valid;
  logic           [  acg_pkg::AXI_ID_W-1:0]                          aw_id;
  logic           [acg_pkg::AXI_ADDR_W-1:0]                          aw_addr;
  logic           [ acg_pkg::AXI_LEN_W-1:0]                          aw_len;
  logic                                                              w_valid;
  logic           [acg_pkg::AXI_DATA_W-1:0]                          w_data;
  logic                                                              w_last;
  logic                                                              b_ready;
  logic                                                              idle_q;
  logic                                                              drained_q;
  logic                                                              full_drop_q;
  logic           [              RINGS-1:0]                          ring_full_drop;
  logic                                                              idle_now;
  logic           [              RINGS-1:0]                          ring_quiet;
  logic           [              RINGS-1:0]                          ring_irq_wait;
  logic                                                              cg_idle_q;

  // ------------------------------------------------------------------------------------------
  // Core domain staging
  // ------------------------------------------------------------------------------------------
  acg_dma_core #(
      .CFG  (CFG),
      .rec_t(rec_t)
  ) u_core (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_ni),
      .rec_i         (rec_i),
      .stage_valid_o (stage_valid),
      .stage_ready_i (stage_ready),
      .stage_beat_o  (stage_beat),
      .drop_gray_o   (drop_gray_core),
      .rec_drop_evt_o(rec_drop_evt_o),
      .stage_drop_o  (stage_drop_o),
      .busy_o        (core_busy),
      .cg_busy_o     (core_cg_busy)
  );

  // Clock-gate terms of the core side (power chapter, DMA gate)
  always_comb begin
    rec_valid_o = 1'b0;
    for (int unsigned r = 0; r < RINGS; r++) begin
      rec_valid_o = rec_valid_o || rec_i[r].valid;
    end
  end

  assign core_busy_o = core_cg_busy;

  // ------------------------------------------------------------------------------------------
  // Clock crossing: one asynchronous FIFO per ring, so a stalled ring holds up no other;
  // gray-coded drop counts and the busy level through two-flop synchronizers.
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < RINGS; r++) begin : g_xing
    acg_fifo_async #(
        .data_t(dma_beat_t),
        .DEPTH (DMA_ASYNC_DEPTH)
    ) u_fifo (
        .wr_clk_i  (clk_core_i),
        .wr_rst_ni (rst_core_ni),
        .wr_valid_i(stage_valid[r]),
        .wr_ready_o(stage_ready[r]),
        .wr_data_i (stage_beat[r]),
        .rd_clk_i  (clk_bus_i),
        .rd_rst_ni (rst_bus_ni),
        .rd_valid_o(xing_valid[r]),
        .rd_ready_i(xing_ready[r]),
        .rd_data_o (xing_beat[r])
    );

    acg_sync_2ff #(
        .WIDTH    (DMA_DROP_W),
        .RESET_VAL('0)
    ) u_sync_drop (
        .clk_i (clk_bus_i),
        .rst_ni(rst_bus_ni),
        .d_i   (drop_gray_core[r]),
        .q_o   (drop_gray_bus[r])
    );
  end

  acg_sync_2ff #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_sync_busy (
      .clk_i (clk_bus_i),
      .rst_ni(rst_bus_ni),
      .d_i   (core_busy),
      .q_o   (core_busy_bus)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  acg_dma_regs #(
      .CFG  (CFG),
      .req_t(reg_req_t),
      .rsp_t(reg_rsp_t),
      .BASE (BASE)
  ) u_regs (
      .clk_i      (clk_bus_i),
      .rst_ni     (rst_bus_ni),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o),
      .ring_cfg_o (ring_cfg),
      .ring_stat_i(ring_stat),
      .idle_i     (idle_q),
      .quiesce_i  (quiesce_i),
      .drained_i  (drained_q)
  );

  // ------------------------------------------------------------------------------------------
  // Ring engines
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    acg_dma_ring #(
        .CFG(CFG)
    ) u_ring (
        .clk_i            (clk_bus_i),
        .rst_ni           (rst_bus_ni),
        .cfg_i            (ring_cfg[r]),
        .stat_o           (ring_stat[r]),
        .stage_drop_gray_i(drop_gray_bus[r]),
        .flush_all_i      (quiesce_i && !drained_q),
        .hold_i           (drained_q),
        .in_valid_i       (xing_valid[r]),
        .in_ready_o       (xing_ready[r]),
        .in_beat_i        (xing_beat[r]),
        .req_valid_o      (req_valid[r]),
        .req_addr_o       (req_addr[r]),
        .req_len_o        (req_len[r]),
        .req_gnt_i        (req_gnt[r]),
        .buf_wr_req_o     (buf_wr_req[r]),
        .buf_wr_gnt_i     (buf_wr_gnt[r]),
        .buf_wr_ptr_o     (buf_wr_ptr[r]),
        .buf_wr_data_o    (buf_wr_data[r]),
        .buf_valid_o      (buf_valid[r]),
        .buf_last_o       (buf_last[r]),
        .buf_rd_ptr_o     (buf_rd_ptr[r]),
        .buf_pop_i        (buf_pop[r]),
        .meta_push_i      (meta_push[r]),
        .meta_i           (meta),
        .b_valid_i        (b_valid[r]),
        .b_resp_i         (b_resp),
        .thresh_evt_o     (ring_thresh_evt_o[r]),
        .err_evt_o        (ring_err_evt_o[r]),
        .full_drop_o      (ring_full_drop[r])
    );

    assign ring_quiet[r]    = !ring_stat[r].busy && !xing_valid[r];
    assign ring_irq_wait[r] = ring_stat[r].irq_wait;
  end

  // ------------------------------------------------------------------------------------------
  // Bus-side buffer data of the four rings (one RAM), AW arbiter, W engine, B router
  // ------------------------------------------------------------------------------------------
  acg_dma_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk_i    (clk_bus_i),
      .rst_ni   (rst_bus_ni),
      .wr_req_i (buf_wr_req),
      .wr_gnt_o (buf_wr_gnt),
      .wr_ptr_i (buf_wr_ptr),
      .wr_data_i(buf_wr_data),
      .rd_en_i  (buf_pop),
      .rd_ptr_i (buf_rd_ptr),
      .rd_data_o(buf_rdata)
  );

  acg_dma_aw u_aw (
      .clk_i        (clk_bus_i),
      .rst_ni       (rst_bus_ni),
      .req_valid_i  (req_valid),
      .req_addr_i   (req_addr),
      .req_len_i    (req_len),
      .gnt_o        (req_gnt),
      .order_valid_o(order_valid),
      .order_ready_i(order_ready),
      .order_o      (order),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (axi_rsp_i.awready),
      .aw_id_o      (aw_id),
      .aw_addr_o    (aw_addr),
      .aw_len_o     (aw_len)
  );

  acg_dma_w u_w (
      .clk_i        (clk_bus_i),
      .rst_ni       (rst_bus_ni),
      .order_valid_i(order_valid),
      .order_ready_o(order_ready),
      .order_i      (order),
      .buf_valid_i  (buf_valid),
      .buf_last_i   (buf_last),
      .buf_pop_o    (buf_pop),
      .buf_data_i   (buf_rdata),
      .meta_push_o  (meta_push),
      .meta_o       (meta),
      .pending_o    (w_pending),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.wready),
      .w_data_o     (w_data),
      .w_last_o     (w_last)
  );

  acg_dma_b u_b (
      .clk_i    (clk_bus_i),
      .rst_ni   (rst_bus_ni),
      .b_valid_i(axi_rsp_i.bvalid),
      .b_ready_o(b_ready),
      .b_id_i   (axi_rsp_i.bid),
      .b_resp_i (axi_rsp_i.bresp),
      .b_valid_o(b_valid),
      .b_resp_o (b_resp)
  );

  always_comb begin
    axi_req_o         = '0;
    axi_req_o.awid    = aw_id;
    axi_req_o.awaddr  = aw_addr;
    axi_req_o.awlen   = aw_len;
    axi_req_o.awsize  = AWSIZE_16B;
    axi_req_o.awburst = acg_pkg::AXI_BURST_INCR;
    axi_req_o.awlock  = 1'b0;
    axi_req_o.awcache = AWCACHE_NORMAL_NONBUF;
    axi_req_o.awprot  = 3'b000;
    axi_req_o.awqos   = 4'h0;
    axi_req_o.awvalid = aw_valid;
    axi_req_o.wdata   = w_data;
    axi_req_o.wstrb   = '1;
    // WLAST from the W queue's storage (not reset) is forced to 0 while no beat is offered,
    // so that the output is known from reset (the gate-level reset check).
    axi_req_o.wlast   = w_valid & w_last;
    axi_req_o.wvalid  = w_valid;
    axi_req_o.bready  = b_ready;
  end

  // ------------------------------------------------------------------------------------------
  // Idle and quiesce: drained once idle is seen under quiesce, until quiesce falls
  // ------------------------------------------------------------------------------------------
  assign idle_now = (ring_quiet == '1) && !core_busy_bus && !w_pending;

  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      idle_q    <= 1'b1;
      drained_q <= 1'b0;
    end else begin
      idle_q    <= idle_now;
      drained_q <= quiesce_i && (drained_q || idle_q);
    end
  end

  assign idle_o = idle_q;

  // Idle for the clock gate: also no ring waiting on its interrupt-coalescing timer, whose
  // event must not be held up by a stopped clock.
  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      cg_idle_q <= 1'b1;
    end else begin
      cg_idle_q <= idle_now && (ring_irq_wait == '0);
    end
  end

  assign cg_idle_o = cg_idle_q;

  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      full_drop_q <= 1'b0;
    end else begin
      full_drop_q <= (ring_full_drop != '0);
    end
  end

  assign full_drop_o = full_drop_q;

  // Assertions
`ifndef SYNTHESIS
  // Previous-cycle copies, so that the W hold check is a same-cycle implication.
  logic                           w_stall_q;
  logic [acg_pkg::AXI_DATA_W-1:0] w_data_prev_q;
  logic                           w_last_prev_q;
  logic [                    4:0] w_beats_q;
  logic                           aw_seen_q;

  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      w_stall_q <= 1'b0;
    end else begin
      w_stall_q <= w_valid && !axi_rsp_i.wready;
    end
  end

  always_ff @(posedge clk_bus_i) begin
    w_data_prev_q <= w_data;
    w_last_prev_q <= w_last;
  end

  a_w_hold :
  assert property (@(posedge clk_bus_i) disable iff (!rst_bus_ni)
      w_stall_q |-> (w_valid && (w_data == w_data_prev_q) && (w_last == w_last_prev_q)))
  else $error("acg_dma: W withdrawn or changed before WREADY");

  // At most 16 W beats between two WLASTs (the per-burst length is checked in acg_dma_w).
  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      w_beats_q <= '0;
    end else if (w_valid && axi_rsp_i.wready) begin
      w_beats_q <= w_last ? '0 : w_beats_q + 5'd1;
    end
  end

  a_w_burst_len :
  assert property (@(posedge clk_bus_i) disable iff (!rst_bus_ni)
      (w_valid && axi_rsp_i.wready) |-> (w_beats_q < 5'd16))
  else $error("acg_dma: W burst longer than 16 beats");

  // The first AW must be presented before or with the first W beat.
  always_ff @(posedge clk_bus_i or negedge rst_bus_ni) begin
    if (!rst_bus_ni) begin
      aw_seen_q <= 1'b0;
    end else if (aw_valid) begin
      aw_seen_q <= 1'b1;
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_bus_i) disable iff (!rst_bus_ni) w_valid |-> aw_seen_q)
  else $error("acg_dma: W presented before any AW");

  // Idle implies no AW or W presented (every presented burst is outstanding).
  a_idle_quiet :
  assert property (@(posedge clk_bus_i) disable iff (!rst_bus_ni) idle_q |-> !(aw_valid || w_valid))
  else $error("acg_dma: idle with an AW or W presented");
`endif

endmodule
