// acg_syn_dma: synthesis harness of the results DMA as acg_top builds it (not in the design
//   file lists; used only by make synth for the dma unit).
// Function: acg_dma with its core and bus clocks each gated by an acg_clock_gate (the ASAP7
//   ICG cell with ACG_ASAP7), as in acg_top; every port of acg_dma is a port of the
//   harness, so that the flow times the DMA, the gates' enables and the gated clocks together.
// Latency: that of acg_dma; a clock-gate enable acts one cycle after it rises.
// Handshakes: those of acg_dma.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_syn_dma #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG
) (
    // Core domain: clock, reset, clock-gate enable and record ports
    input  logic                                            clk_core_i,
    input  logic                                            rst_core_ni,
    input  logic                                            cg_core_en_i,
    input  acg_pkg::acg_rec_beat_t [acg_pkg::DMA_RINGS-1:0] rec_i,
    output logic                                            rec_drop_evt_o,
    output logic                   [acg_pkg::DMA_RINGS-1:0] stage_drop_o,
    // Core domain: clock-gate terms (acg_regs builds the enables from them in acg_top)
    output logic                                            rec_valid_o,
    output logic                                            core_busy_o,
    // Bus domain: clock, reset, clock-gate enable and test mode
    input  logic                                            clk_bus_i,
    input  logic                                            rst_bus_ni,
    input  logic                                            cg_bus_en_i,
    input  logic                                            test_mode_i,
    // Bus domain: register port
    input  acg_pkg::acg_reg_req_t                           reg_req_i,
    output acg_pkg::acg_reg_rsp_t                           reg_rsp_o,
    // Bus domain: AXI4 write manager
    output acg_pkg::acg_axi_req_t                           axi_req_o,
    input  acg_pkg::acg_axi_rsp_t                           axi_rsp_i,
    // Bus domain: events, quiesce and idle
    output logic                   [acg_pkg::DMA_RINGS-1:0] ring_thresh_evt_o,
    output logic                   [acg_pkg::DMA_RINGS-1:0] ring_err_evt_o,
    input  logic                                            quiesce_i,
    output logic                                            idle_o,
    output logic                                            full_drop_o,
    output logic                                            cg_idle_o
);

  import acg_pkg::*;

  logic clk_dma_core_g;
  logic clk_dma_bus_g;

  acg_clock_gate u_cg_dma_core (
      .clk_i    (clk_core_i),
      .en_i     (cg_core_en_i),
      .test_en_i(test_mode_i),
      .clk_o    (clk_dma_core_g)
  );

  acg_clock_gate u_cg_dma_bus (
      .clk_i    (clk_bus_i),
      .en_i     (cg_bus_en_i),
      .test_en_i(test_mode_i),
      .clk_o    (clk_dma_bus_g)
  );

  acg_dma #(
      .CFG      (CFG),
      .axi_req_t(acg_axi_req_t),
      .axi_rsp_t(acg_axi_rsp_t),
      .reg_req_t(acg_reg_req_t),
      .reg_rsp_t(acg_reg_rsp_t),
      .BASE     (acg_regs_pkg::RA_DMA_BASE)
  ) u_dma (
      .clk_core_i       (clk_dma_core_g),
      .rst_core_ni      (rst_core_ni),
      .rec_i            (rec_i),
      .rec_drop_evt_o   (rec_drop_evt_o),
      .stage_drop_o     (stage_drop_o),
      .rec_valid_o      (rec_valid_o),
      .core_busy_o      (core_busy_o),
      .clk_bus_i        (clk_dma_bus_g),
      .rst_bus_ni       (rst_bus_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .ring_thresh_evt_o(ring_thresh_evt_o),
      .ring_err_evt_o   (ring_err_evt_o),
      .quiesce_i        (quiesce_i),
      .idle_o           (idle_o),
      .full_drop_o      (full_drop_o),
      .cg_idle_o        (cg_idle_o)
  );

endmodule
