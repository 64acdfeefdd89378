// acg_syn_sbuf: synthesis harness of the sample buffer as acg_top builds it (not in the design
//   file lists; used only by make synth for the sbuf unit).
// Function: the sample buffer acg_sbuf on the core clock gated by its acg_clock_gate (the
//   ASAP7 ICG cell with ACG_ASAP7), and snapshot capture acg_sbuf_snap on the free-running
//   core clock on read port NL + 1, connected as in acg_top; every other port of the two
//   units is a port of the harness, so that the flow times the read priorities, snapshot
//   capture, the gate's enable and the gated clock together.
// Latency: that of acg_sbuf and acg_sbuf_snap; cg_en_i acts one cycle after it rises.
// Handshakes: those of acg_sbuf (write, read ports 0 .. NL) and acg_sbuf_snap (ring 3).
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif

module acg_syn_sbuf #(
    parameter  acg_pkg::acg_cfg_t CFG = `ACG_CFG,
    localparam int unsigned       NP  = CFG.num_ports,
    localparam int unsigned       NL  = CFG.num_lanes,
    localparam int unsigned       NR  = NL + 1
) (
    // Core clock, reset, unit clock-gate enable (core-domain register) and test mode
    input  logic                              clk_core_i,
    input  logic                              rst_core_ni,
    input  logic                              cg_en_i,
    input  logic                              test_mode_i,
    // Sample domain: clock, reset and the time base's capture value
    input  logic                              clk_smp_i,
    input  logic                              rst_smp_ni,
    input  logic                              cap_valid_i,
    input  logic                     [  63:0] cap_time_i,
    // Write ports, one per band
    input  logic                     [NP-1:0] wr_valid_i,
    output logic                     [NP-1:0] wr_ready_o,
    input  acg_pkg::acg_sword_t      [NP-1:0] wr_word_i,
    // Writer status, segment base and time mapping of every band
    output acg_pkg::acg_sbuf_wstat_t [NP-1:0] wstat_o,
    output acg_sbuf_pkg::sbuf_seg_t  [NP-1:0] seg_o,
    // Read ports of the lanes and the acquisition reader
    input  logic                     [NR-1:0] cmd_valid_i,
    output logic                     [NR-1:0] cmd_ready_o,
    input  acg_pkg::acg_sbuf_cmd_t   [NR-1:0] cmd_i,
    output logic                     [NR-1:0] data_valid_o,
    input  logic                     [NR-1:0] data_ready_i,
    output acg_pkg::acg_sbuf_data_t  [NR-1:0] data_o,
    // Register ports of the sample buffer and of snapshot capture
    input  acg_pkg::acg_reg_req_t             sbuf_reg_req_i,
    output acg_pkg::acg_reg_rsp_t             sbuf_reg_rsp_o,
    input  acg_pkg::acg_reg_req_t             snap_reg_req_i,
    output acg_pkg::acg_reg_rsp_t             snap_reg_rsp_o,
    // Ring-3 record port and its staging drop pulse; overrun event
    output acg_pkg::acg_rec_beat_t            rec_o,
    input  logic                              rec_drop_i,
    output logic                              overrun_evt_o
);

  import acg_pkg::*;

  localparam logic [REG_ADDR_W-1:0] SBUF_BASE = 20'h2_0000;
  localparam logic [REG_ADDR_W-1:0] SNAP_BASE =
      SBUF_BASE + REG_ADDR_W'(acg_sbuf_pkg::SNAP_REG_OFFSET);
  localparam int unsigned SNAP_PORT = NL + 1;  // snapshot reader: the last read port

  logic                             clk_sbuf_g;
  logic                    [NL+1:0] all_cmd_valid;
  logic                    [NL+1:0] all_cmd_ready;
  acg_sbuf_cmd_t           [NL+1:0] all_cmd;
  logic                    [NL+1:0] all_data_valid;
  logic                    [NL+1:0] all_data_ready;
  acg_sbuf_data_t          [NL+1:0] all_data;
  acg_sbuf_wstat_t         [NP-1:0] wstat;
  acg_sbuf_pkg::sbuf_seg_t [NP-1:0] seg;

  acg_clock_gate u_cg_sbuf (
      .clk_i    (clk_core_i),
      .en_i     (cg_en_i),
      .test_en_i(test_mode_i),
      .clk_o    (clk_sbuf_g)
  );

  assign all_cmd_valid[NR-1:0]  = cmd_valid_i;
  assign all_cmd[NR-1:0]        = cmd_i;
  assign all_data_ready[NR-1:0] = data_ready_i;
  assign cmd_ready_o            = all_cmd_ready[NR-1:0];
  assign data_valid_o           = all_data_valid[NR-1:0];
  assign data_o                 = all_data[NR-1:0];

  acg_sbuf #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .BASE_ADDR(SBUF_BASE)
  ) u_sbuf (
      .clk_i        (clk_sbuf_g),
      .rst_ni       (rst_core_ni),
      .wr_valid_i   (wr_valid_i),
      .wr_ready_o   (wr_ready_o),
      .wr_word_i    (wr_word_i),
      .wstat_o      (wstat),
      .cmd_valid_i  (all_cmd_valid),
      .cmd_ready_o  (all_cmd_ready),
      .cmd_i        (all_cmd),
      .data_valid_o (all_data_valid),
      .data_ready_i (all_data_ready),
      .data_o       (all_data),
      .reg_req_i    (sbuf_reg_req_i),
      .reg_rsp_o    (sbuf_reg_rsp_o),
      .seg_o        (seg),
      .overrun_evt_o(overrun_evt_o)
  );

  acg_sbuf_snap #(
      .CFG      (CFG),
      .req_t    (acg_reg_req_t),
      .rsp_t    (acg_reg_rsp_t),
      .cmd_t    (acg_sbuf_cmd_t),
      .data_t   (acg_sbuf_data_t),
      .BASE_ADDR(SNAP_BASE)
  ) u_snap (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_ni),
      .clk_smp_i   (clk_smp_i),
      .rst_smp_ni  (rst_smp_ni),
      .cap_valid_i (cap_valid_i),
      .cap_time_i  (cap_time_i),
      .wstat_i     (wstat),
      .seg_i       (seg),
      .cmd_valid_o (all_cmd_valid[SNAP_PORT]),
      .cmd_ready_i (all_cmd_ready[SNAP_PORT]),
      .cmd_o       (all_cmd[SNAP_PORT]),
      .data_valid_i(all_data_valid[SNAP_PORT]),
      .data_ready_o(all_data_ready[SNAP_PORT]),
      .data_i      (all_data[SNAP_PORT]),
      .rec_o       (rec_o),
      .rec_drop_i  (rec_drop_i),
      .reg_req_i   (snap_reg_req_i),
      .reg_rsp_o   (snap_reg_rsp_o)
  );

  assign wstat_o = wstat;
  assign seg_o   = seg;

endmodule
