// acg_sbuf_regs: register block of the sample buffer (core domain).
// Function: decodes BASE_ADDR .. BASE_ADDR + 0x1FFFF: SBUF_CONFIG, reader busy and sticky
//   overrun bits, per-reader overrun counters, and per band the write index, segment base
//   index and time, discontinuity count, time-mapping register (DECIM, GDELAY) and status.
//   Unmapped offsets answer err = 1 and change nothing. Also counts overrun words and
//   raises overrun_evt_o.
// Latency: the response (ready with rdata and err) is registered: one cycle after valid.
//   A write is applied at the same edge. overrun_evt_o follows ovr_evt_i by one cycle.
// Handshakes: acg_pkg register port; the requester holds the request until ready.
module acg_sbuf_regs #(
    parameter  acg_pkg::acg_cfg_t                           CFG       = acg_pkg::ACG_CFG_MAIN,
    parameter  type                                         req_t     = acg_pkg::acg_reg_req_t,
    parameter  type                                         rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter  logic              [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h2_0000,
    localparam int unsigned                                 NP        = CFG.num_ports,
    localparam int unsigned                                 NUM_RD    = CFG.num_lanes + 2
) (
    // Clock and reset
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Register port
    input  req_t                                                       reg_req_i,
    output rsp_t                                                       reg_rsp_o,
    // Band status from the writers
    input  acg_pkg::acg_sbuf_wstat_t [    NP-1:0]                      wstat_i,
    input  logic                     [    NP-1:0][acg_pkg::SIDX_W-1:0] seg_sidx_i,
    input  logic                     [    NP-1:0][acg_pkg::TIME_W-1:0] seg_time_i,
    input  logic                     [    NP-1:0][               31:0] disc_count_i,
    input  logic                     [    NP-1:0]                      disc_evt_i,
    // Read port status
    input  logic                     [NUM_RD-1:0]                      rd_busy_i,
    input  logic                     [NUM_RD-1:0]                      ovr_evt_i,
    // Time-mapping registers (TMAP) of every band
    output logic                     [    NP-1:0][               31:0] tmap_o,
    // Event to the interrupt controller
    output logic                                                       overrun_evt_o
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned SW = SBUF_SPAN_W;
  localparam logic [31:0] CONFIG_VAL = {
    12'd0,
    4'(SBUF_PREFETCH),
    3'($clog2(CFG.sbuf_banks)),
    5'($clog2(CFG.sbuf_words)),
    4'(NUM_RD),
    (CFG.smp_bits == 4),
    3'(NP)
  };

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sbuf_regs: invalid configuration");
  end
  if (BASE_ADDR[SW-1:0] != '0) begin : g_base_check
    $error("acg_sbuf_regs: BASE_ADDR must be aligned to the 128 KiB range");
  end
  if (NUM_RD > 8) begin : g_rd_check
    $error("acg_sbuf_regs: at most 8 read ports fit the status registers");
  end

  logic                              access;
  logic                              in_range;
  logic           [    SW-1:0]       offset;
  logic                              hit;
  logic           [      31:0]       rdata;
  logic                              wr_ovr_clr;
  logic           [    NP-1:0]       wr_tmap;
  logic           [    NP-1:0]       wr_status;
  sbuf_band_reg_e                    breg;
  logic           [      31:0]       wmask;


  logic           [NUM_RD-1:0]       ovr_sticky_q;
  logic           [NUM_RD-1:0][31:0] ovr_count_q;
  logic           [    NP-1:0][31:0] tmap_q;
  logic           [    NP-1:0]       disc_sticky_q;
  logic                              overrun_evt_q;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:SW] == BASE_ADDR[REG_ADDR_W-1:SW]);
  assign offset   = {reg_req_i.addr[SW-1:2], 2'b00};

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  // Global block (0x000 - 0x0FF): configuration, busy, sticky overrun, overrun counters.
  // Band blocks (0x100 - 0x1FF): 0x40 bytes each, nine registers.
  assign breg = sbuf_band_reg_e'(offset[5:2]);

  always_comb begin
    hit        = 1'b0;
    rdata      = '0;
    wr_ovr_clr = 1'b0;
    wr_tmap    = '0;
    wr_status  = '0;
    if (in_range) begin
      if (offset == SBUF_REG_CONFIG) begin
        hit   = 1'b1;
        rdata = CONFIG_VAL;
      end
      if (offset == SBUF_REG_RD_BUSY) begin
        hit   = 1'b1;
        rdata = 32'(rd_busy_i);
      end
      if (offset == SBUF_REG_RD_OVERRUN) begin
        hit        = 1'b1;
        rdata      = 32'(ovr_sticky_q);
        wr_ovr_clr = reg_req_i.write;
      end
      for (int unsigned r = 0; r < NUM_RD; r++) begin
        if (offset == SBUF_REG_RD_OVR_COUNT + SW'(4 * r)) begin
          hit   = 1'b1;
          rdata = ovr_count_q[r];
        end
      end
      for (int unsigned b = 0; b < NP; b++) begin
        if (32'(offset[SW-1:SBUF_BAND_STRIDE_W]) == 32'(SBUF_REG_BAND >> SBUF_BAND_STRIDE_W) + b)
        begin
          hit = 1'b1;
          case (breg)
            BREG_WIDX_LO:     rdata = wstat_i[b].wr_sidx[31:0];
            BREG_WIDX_HI:     rdata = 32'(wstat_i[b].wr_sidx[SIDX_W-1:32]);
            BREG_SEG_SIDX_LO: rdata = seg_sidx_i[b][31:0];
            BREG_SEG_SIDX_HI: rdata = 32'(seg_sidx_i[b][SIDX_W-1:32]);
            BREG_SEG_TIME_LO: rdata = seg_time_i[b][31:0];
            BREG_SEG_TIME_HI: rdata = seg_time_i[b][TIME_W-1:32];
            BREG_DISC_COUNT:  rdata = disc_count_i[b];
            BREG_TMAP: begin
              rdata      = tmap_q[b];
              wr_tmap[b] = reg_req_i.write;
            end
            BREG_STATUS: begin
              rdata[SBUF_STATUS_ACTIVE] = wstat_i[b].active;
              rdata[SBUF_STATUS_DISC]   = disc_sticky_q[b];
              wr_status[b]              = reg_req_i.write;
            end
            default:          hit = 1'b0;
          endcase
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  // Registered: ready one cycle after valid, err for an unmapped offset, read data of a
  // mapped read (0 otherwise). access is the request's first cycle, in which a write is
  // applied.
  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(reg_req_i.valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (hit),
      .rd_value_i (rdata),
      .access_o   (access)
  );

  // ------------------------------------------------------------------------------------------
  // Registers and counters
  // ------------------------------------------------------------------------------------------
  for (genvar b = 0; b < NP; b++) begin : g_band
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tmap_q[b] <= SBUF_TMAP_RESET;
      end else if (access && hit && wr_tmap[b]) begin
        tmap_q[b] <= (tmap_q[b] & ~wmask) | (reg_req_i.wdata & wmask);
      end
    end

    // A discontinuity in the cycle of the clearing write keeps the bit set.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        disc_sticky_q[b] <= 1'b0;
      end else begin
        disc_sticky_q[b] <= disc_evt_i[b] | (disc_sticky_q[b] & ~(access && wr_status[b] &&
            reg_req_i.wstrb[0] && reg_req_i.wdata[SBUF_STATUS_DISC]));
      end
    end
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ovr_sticky_q[r] <= 1'b0;
      end else begin
        ovr_sticky_q[r] <= ovr_evt_i[r] | (ovr_sticky_q[r] & ~(access && wr_ovr_clr &&
            reg_req_i.wstrb[0] && reg_req_i.wdata[r]));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ovr_count_q[r] <= '0;
      end else if (ovr_evt_i[r]) begin
        ovr_count_q[r] <= ovr_count_q[r] + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_evt_q <= 1'b0;
    end else begin
      overrun_evt_q <= |ovr_evt_i;
    end
  end

  assign overrun_evt_o = overrun_evt_q;
  assign tmap_o        = tmap_q;

  // Assertions
`ifndef SYNTHESIS
  // Register port protocol (request held until ready, ready a one-cycle pulse)
  acg_reg_port_chk #(
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_reg_port_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (reg_req_i),
      .rsp_i (reg_rsp_o)
  );

  a_one_write_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_ovr_clr, wr_tmap, wr_status}
  ))
  else $error("acg_sbuf_regs: one access decoded to several registers");
`endif

endmodule
