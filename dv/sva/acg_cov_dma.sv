// acg_cov_dma: cover points of the results DMA (test plan, chapter Results DMA), bound into
//   acg_dma by the bind statement below; coverage builds only (make coverage).
// Function: cp_axi_slverr and cp_axi_decerr count a SLVERR / DECERR write response routed to
//   each ring (one bin a ring: the point is hit when every ring has had one, the response
//   that stops the ring); cp_dma_stage_full a record dropped at core-side staging on any
//   ring; cp_jobq_rec_drop one dropped on ring 1 (acquisition result records);
//   cp_dma_ring_full a record dropped in RUN for want of ring space; cp_quiesce_errored_burst
//   a quiesce request while a ring is stopped by an error and still holds beats or bursts.
// Latency: none (observer).
// Handshakes: none; b_valid_i is one-hot (the B router answers one ring at a time).
module acg_cov_dma (
    // Bus clock and reset
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    // Core clock and reset
    input logic                                                 clk_core_i,
    input logic                                                 rst_core_ni,
    // Write responses routed to the rings
    input logic                        [acg_pkg::DMA_RINGS-1:0] b_valid_i,
    input logic                        [                   1:0] b_resp_i,
    // Ring state, drops and quiesce
    input acg_dma_pkg::dma_ring_stat_t [acg_pkg::DMA_RINGS-1:0] ring_stat_i,
    input logic                                                 full_drop_i,
    input logic                        [acg_pkg::DMA_RINGS-1:0] stage_drop_i,
    input logic                                                 quiesce_i
);

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic [1:0] b_ring;
  logic       stopped_busy;
  logic       b_slverr;
  logic       b_decerr;

  assign b_slverr = rst_ni && (b_valid_i != '0) && (b_resp_i == RESP_SLVERR);
  assign b_decerr = rst_ni && (b_valid_i != '0) && (b_resp_i == RESP_DECERR);

  always_comb begin
    b_ring       = '0;
    stopped_busy = 1'b0;
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (b_valid_i[r]) b_ring = 2'(r);
      if ((ring_stat_i[r].state == acg_dma_pkg::RING_STOP) && ring_stat_i[r].busy) begin
        stopped_busy = 1'b1;
      end
    end
  end

  covergroup cg_dma_b_err @(posedge clk_i);
    option.per_instance = 0;
    cp_axi_slverr: coverpoint b_ring iff (b_slverr) {
      bins e0 = {0}; bins e1 = {1}; bins e2 = {2}; bins e3 = {3};
    }
    cp_axi_decerr: coverpoint b_ring iff (b_decerr) {
      bins e0 = {0}; bins e1 = {1}; bins e2 = {2}; bins e3 = {3};
    }
  endgroup

  cg_dma_b_err cg_dma_b_err_i = new();

  cp_dma_ring_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_drop_i);

  cp_quiesce_errored_burst :
  cover property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i && stopped_busy);

  cp_dma_stage_full :
  cover property (@(posedge clk_core_i) disable iff (!rst_core_ni) stage_drop_i != '0);

  cp_jobq_rec_drop :
  cover property (@(posedge clk_core_i) disable iff (!rst_core_ni) stage_drop_i[1]);

  if (RINGS != 4) begin : g_param_check
    $error("acg_cov_dma: the bins assume four rings");
  end

endmodule

bind acg_dma acg_cov_dma u_cov_dma (
    .clk_i       (clk_bus_i),
    .rst_ni      (rst_bus_ni),
    .clk_core_i  (clk_core_i),
    .rst_core_ni (rst_core_ni),
    .b_valid_i   (b_valid),
    .b_resp_i    (b_resp),
    .ring_stat_i (ring_stat),
    .full_drop_i (|ring_full_drop),
    .stage_drop_i(stage_drop_o),
    .quiesce_i   (quiesce_i)
);
