// acg_cov_dma_ring: cover points of one DMA ring engine (test plan, chapter Results DMA),
//   bound into acg_dma_ring by the bind statement below; coverage builds only.
// Function: cp_dma_restart counts a ring restarted after an error (STOP -> RUN by
//   RING_CTRL.RESTART); cp_dma_4k_split a burst request that the 4 KiB boundary (or the ring
//   end) shortens below the configured burst length, issued with all its beats buffered. The
//   instances of the four rings count into the same points.
// Latency: none (observer).
// Handshakes: none.
module acg_cov_dma_ring (
    // Bus clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Events
    input logic restart_i,
    input logic split_i
);

  cp_dma_restart :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_i);

  cp_dma_4k_split :
  cover property (@(posedge clk_i) disable iff (!rst_ni) split_i);

endmodule

bind acg_dma_ring acg_cov_dma_ring u_cov_dma_ring (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .restart_i((state_q == acg_dma_pkg::RING_STOP) && (state_d == acg_dma_pkg::RING_RUN)),
    .split_i  (can_req && !issuing && full_burst && (n_max != cfg_i.burst_len))
);
