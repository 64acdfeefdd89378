// acg_sbuf_tb: Verilator testbench wrapper of the sample buffer and snapshot capture.
// Function: instantiates acg_sbuf (registers at 0x20000) with CFG = `ACG_CFG and breaks its
//   struct-array ports into flat vectors for cocotb: element b (band) or r (read port) of a
//   field of width W sits in bits [W*b +: W] of the flat vector. acg_sbuf_snap (registers at
//   0x21000 on its own register port snap_reg_*) drives the snapshot read port instead of the
//   test while snap_en is 1 (the test changes snap_en only with the port idle); its ring-3
//   records go into one acg_dma_stage (record staging) whose output the test takes with
//   stage_ready; the staging's drop pulse goes back to the snapshot unit. The time-capture
//   value is driven by the test on clk_smp.
// Latency: none (wiring only).
// Handshakes: those of acg_sbuf, acg_sbuf_snap and acg_dma_stage; clocks and resets are driven
//   by the test.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_sbuf_tb #(
    parameter  acg_pkg::acg_cfg_t CFG    = `ACG_CFG,
    localparam int unsigned       NP     = CFG.num_ports,
    localparam int unsigned       NUM_RD = CFG.num_lanes + 2,
    localparam int unsigned       SMP_W  = acg_pkg::SMP_PER_WORD * acg_pkg::SMP_IQ_W
) (
    // Clock and reset
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Write ports, one per band
    input  logic [                        NP-1:0] wr_valid,
    output logic [                        NP-1:0] wr_ready,
    input  logic [                  NP*SMP_W-1:0] wr_smp,
    input  logic [        NP*acg_pkg::TIME_W-1:0] wr_ttag,
    input  logic [                        NP-1:0] wr_disc,
    // Writer status, one per band
    output logic [        NP*acg_pkg::SIDX_W-1:0] wstat_sidx,
    output logic [                        NP-1:0] wstat_active,
    // Read ports
    input  logic [                    NUM_RD-1:0] cmd_valid,
    output logic [                    NUM_RD-1:0] cmd_ready,
    input  logic [ NUM_RD*acg_pkg::PORT_ID_W-1:0] cmd_band,
    input  logic [    NUM_RD*acg_pkg::SIDX_W-1:0] cmd_start,
    input  logic [NUM_RD*acg_pkg::SBUF_LEN_W-1:0] cmd_words,
    input  logic [                    NUM_RD-1:0] cmd_cont,
    input  logic [                    NUM_RD-1:0] cmd_cancel,
    output logic [                    NUM_RD-1:0] data_valid,
    input  logic [                    NUM_RD-1:0] data_ready,
    output logic [              NUM_RD*SMP_W-1:0] data_smp,
    output logic [                    NUM_RD-1:0] data_overrun,
    output logic [                    NUM_RD-1:0] data_last,
    // Register port
    input  logic                                  reg_valid,
    input  logic                                  reg_write,
    input  logic [       acg_pkg::REG_ADDR_W-1:0] reg_addr,
    input  logic [       acg_pkg::REG_DATA_W-1:0] reg_wdata,
    input  logic [       acg_pkg::REG_STRB_W-1:0] reg_wstrb,
    output logic                                  reg_ready,
    output logic [       acg_pkg::REG_DATA_W-1:0] reg_rdata,
    output logic                                  reg_err,
    // Event
    output logic                                  overrun_evt,
    // Snapshot capture: port select, sample-domain clock and time-capture value
    input  logic                                  snap_en,
    input  logic                                  clk_smp,
    input  logic                                  rst_smp_n,
    input  logic                                  cap_valid,
    input  logic [           acg_pkg::TIME_W-1:0] cap_time,
    // Snapshot capture: its read commands (monitor)
    output logic                                  snap_cmd_valid,
    output logic [        acg_pkg::PORT_ID_W-1:0] snap_cmd_band,
    output logic [           acg_pkg::SIDX_W-1:0] snap_cmd_start,
    output logic [       acg_pkg::SBUF_LEN_W-1:0] snap_cmd_words,
    output logic                                  snap_cmd_cont,
    // Snapshot capture: record beats presented to the staging (monitor)
    output logic                                  rec_valid,
    output logic                                  rec_last,
    output logic [       acg_pkg::DMA_BEAT_W-1:0] rec_data,
    // Record staging output and drop pulse
    output logic                                  stage_valid,
    input  logic                                  stage_ready,
    output logic                                  stage_last,
    output logic [       acg_pkg::DMA_BEAT_W-1:0] stage_data,
    output logic                                  stage_drop,
    // Snapshot register port
    input  logic                                  snap_reg_valid,
    input  logic                                  snap_reg_write,
    input  logic [       acg_pkg::REG_ADDR_W-1:0] snap_reg_addr,
    input  logic [       acg_pkg::REG_DATA_W-1:0] snap_reg_wdata,
    input  logic [       acg_pkg::REG_STRB_W-1:0] snap_reg_wstrb,
    output logic                                  snap_reg_ready,
    output logic [       acg_pkg::REG_DATA_W-1:0] snap_reg_rdata,
    output logic                                  snap_reg_err
);

  localparam int unsigned SP = NUM_RD - 1;  // snapshot read port

  // Reset arm (acg_tb_clk_rst): the units' resets are held asserted until the test sets
  // rst_arm (with the resets low), so that no assertion samples the random initial state in
  // the first evaluation; the clocks pass straight.
  logic rst_arm = 1'b0;
  logic rst_dut_n;
  logic rst_smp_dut_n;

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b0),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_rst (
      .arm_i (rst_arm),
      .clk_i (clk),
      .rst_ni(rst_n),
      .clk_o (),
      .rst_no(rst_dut_n)
  );

  acg_tb_clk_rst #(
      .CLK_HOLD       (1'b0),
      .RST_EDGE_ON_ARM(1'b0)
  ) u_clk_smp_rst (
      .arm_i (rst_arm),
      .clk_i (clk_smp),
      .rst_ni(rst_smp_n),
      .clk_o (),
      .rst_no(rst_smp_dut_n)
  );

  acg_pkg::acg_sword_t      [                     NP-1:0] wr_word;
  acg_pkg::acg_sbuf_wstat_t [                     NP-1:0] wstat;
  acg_pkg::acg_sbuf_cmd_t   [                 NUM_RD-1:0] cmd;
  acg_pkg::acg_sbuf_data_t  [                 NUM_RD-1:0] data;
  acg_pkg::acg_reg_req_t                                  reg_req;
  acg_pkg::acg_reg_rsp_t                                  reg_rsp;
  acg_sbuf_pkg::sbuf_seg_t  [                     NP-1:0] seg;
  logic                     [                 NUM_RD-1:0] port_cmd_valid;
  logic                     [                 NUM_RD-1:0] port_cmd_cancel;
  acg_pkg::acg_sbuf_cmd_t   [                 NUM_RD-1:0] port_cmd;
  logic                     [                 NUM_RD-1:0] port_data_ready;
  logic                                                   snap_cmd_valid_int;
  acg_pkg::acg_sbuf_cmd_t                                 snap_cmd;
  logic                                                   snap_data_ready;
  acg_pkg::acg_rec_beat_t                                 rec;
  acg_pkg::acg_reg_req_t                                  snap_reg_req;
  acg_pkg::acg_reg_rsp_t                                  snap_reg_rsp;
  acg_dma_pkg::dma_beat_t                                 stage_beat;
  logic                     [acg_dma_pkg::DMA_DROP_W-1:0] stage_drop_gray;
  logic                                                   stage_busy;

  for (genvar b = 0; b < NP; b++) begin : g_band
    assign wr_word[b].smp = wr_smp[SMP_W*b+:SMP_W];
    assign wr_word[b].ttag = wr_ttag[acg_pkg::TIME_W*b+:acg_pkg::TIME_W];
    assign wr_word[b].disc = wr_disc[b];
    assign wstat_sidx[acg_pkg::SIDX_W*b+:acg_pkg::SIDX_W] = wstat[b].wr_sidx;
    assign wstat_active[b] = wstat[b].active;
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    assign cmd[r].band              = cmd_band[acg_pkg::PORT_ID_W*r+:acg_pkg::PORT_ID_W];
    assign cmd[r].start             = cmd_start[acg_pkg::SIDX_W*r+:acg_pkg::SIDX_W];
    assign cmd[r].words             = cmd_words[acg_pkg::SBUF_LEN_W*r+:acg_pkg::SBUF_LEN_W];
    assign cmd[r].cont              = cmd_cont[r];
    assign data_smp[SMP_W*r+:SMP_W] = data[r].smp;
    assign data_overrun[r]          = data[r].overrun;
    assign data_last[r]             = data[r].last;
  end

  acg_tb_reg_port u_reg_port (
      .valid_i(reg_valid),
      .write_i(reg_write),
      .addr_i (reg_addr),
      .wdata_i(reg_wdata),
      .wstrb_i(reg_wstrb),
      .ready_o(reg_ready),
      .rdata_o(reg_rdata),
      .err_o  (reg_err),
      .req_o  (reg_req),
      .rsp_i  (reg_rsp)
  );

  // Snapshot read port: from the snapshot unit while snap_en is 1, else from the test.
  always_comb begin
    port_cmd_valid      = cmd_valid;
    port_cmd_cancel     = cmd_cancel;
    port_cmd            = cmd;
    port_data_ready     = data_ready;
    port_cmd_valid[SP]  = snap_en ? snap_cmd_valid_int : cmd_valid[SP];
    port_cmd[SP]        = snap_en ? snap_cmd : cmd[SP];
    port_cmd_cancel[SP] = snap_en ? 1'b0 : cmd_cancel[SP];
    port_data_ready[SP] = snap_en ? snap_data_ready : data_ready[SP];
  end

  assign snap_cmd_valid = snap_cmd_valid_int;
  assign snap_cmd_band  = snap_cmd.band;
  assign snap_cmd_start = snap_cmd.start;
  assign snap_cmd_words = snap_cmd.words;
  assign snap_cmd_cont  = snap_cmd.cont;
  assign rec_valid      = rec.valid;
  assign rec_last       = rec.last;
  assign rec_data       = rec.data;
  assign stage_last     = stage_beat.last;
  assign stage_data     = stage_beat.data;

  acg_tb_reg_port u_snap_reg_port (
      .valid_i(snap_reg_valid),
      .write_i(snap_reg_write),
      .addr_i (snap_reg_addr),
      .wdata_i(snap_reg_wdata),
      .wstrb_i(snap_reg_wstrb),
      .ready_o(snap_reg_ready),
      .rdata_o(snap_reg_rdata),
      .err_o  (snap_reg_err),
      .req_o  (snap_reg_req),
      .rsp_i  (snap_reg_rsp)
  );

  acg_sbuf #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .BASE_ADDR(20'h2_0000)
  ) u_sbuf (
      .clk_i        (clk),
      .rst_ni       (rst_dut_n),
      .wr_valid_i   (wr_valid),
      .wr_ready_o   (wr_ready),
      .wr_word_i    (wr_word),
      .wstat_o      (wstat),
      .cmd_valid_i  (port_cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (port_cmd),
      .cmd_cancel_i (port_cmd_cancel),
      .data_valid_o (data_valid),
      .data_ready_i (port_data_ready),
      .data_o       (data),
      .reg_req_i    (reg_req),
      .reg_rsp_o    (reg_rsp),
      .seg_o        (seg),
      .overrun_evt_o(overrun_evt)
  );

  acg_sbuf_snap #(
      .CFG      (CFG),
      .req_t    (acg_pkg::acg_reg_req_t),
      .rsp_t    (acg_pkg::acg_reg_rsp_t),
      .cmd_t    (acg_pkg::acg_sbuf_cmd_t),
      .data_t   (acg_pkg::acg_sbuf_data_t),
      .BASE_ADDR(20'h2_1000)
  ) u_snap (
      .clk_i       (clk),
      .rst_ni      (rst_dut_n),
      .clk_smp_i   (clk_smp),
      .rst_smp_ni  (rst_smp_dut_n),
      .cap_valid_i (cap_valid),
      .cap_time_i  (cap_time),
      .wstat_i     (wstat),
      .seg_i       (seg),
      .cmd_valid_o (snap_cmd_valid_int),
      .cmd_ready_i (snap_en & cmd_ready[SP]),
      .cmd_o       (snap_cmd),
      .data_valid_i(snap_en & data_valid[SP]),
      .data_ready_o(snap_data_ready),
      .data_i      (data[SP]),
      .rec_o       (rec),
      .rec_drop_i  (stage_drop),
      .quiet_o     (),
      .reg_req_i   (snap_reg_req),
      .reg_rsp_o   (snap_reg_rsp)
  );

  acg_dma_stage #(
      .CFG(CFG)
  ) u_stage (
      .clk_i      (clk),
      .rst_ni     (rst_dut_n),
      .rec_i      (rec),
      .out_valid_o(stage_valid),
      .out_ready_i(stage_ready),
      .out_beat_o (stage_beat),
      .drop_evt_o (stage_drop),
      .drop_gray_o(stage_drop_gray),
      .busy_o     (stage_busy)
  );

  // Staging drop count and busy level are not used here (the drop pulse is).
  logic unused_stage;
  assign unused_stage = ^{stage_drop_gray, stage_busy};

endmodule
