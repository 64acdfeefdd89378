// acg_sbuf_snap_regs: register block of snapshot capture (core domain).
// Function: decodes BASE_ADDR .. BASE_ADDR + 0xFFF: SNAP_CTRL, SNAP_BLOCKS, SNAP_SIDX and
//   SNAP_TIME (RW settings), SNAP_CMD (START and ABORT pulses to the capture control), and the
//   read-only status, start index, time tag, sample and drop counts. Unlisted offsets answer
//   err = 1 and change nothing.
// Latency: the response (ready with rdata and err) is registered: one cycle after valid. A
//   write is applied at the same edge; start_o and abort_o are high in the request cycle.
// Handshakes: acg_pkg register port; the requester holds the request until ready.
module acg_sbuf_snap_regs #(
    parameter type                            req_t     = acg_pkg::acg_reg_req_t,
    parameter type                            rsp_t     = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h2_1000
) (
    // Clock and reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Register port
    input  req_t                     reg_req_i,
    output rsp_t                     reg_rsp_o,
    // Settings and commands to the capture control
    output acg_sbuf_pkg::snap_cfg_t  cfg_o,
    output logic                     start_o,
    output logic                     abort_o,
    // Status from the capture control
    input  acg_sbuf_pkg::snap_stat_t stat_i
);

  import acg_pkg::*;
  import acg_sbuf_pkg::*;

  localparam int unsigned SW = SNAP_SPAN_W;
  localparam int unsigned DW = REG_DATA_W;

  if (BASE_ADDR[SW-1:0] != '0) begin : g_base_check
    $error("acg_sbuf_snap_regs: BASE_ADDR must be aligned to 4 KiB");
  end

  logic               access;
  logic               in_range;
  logic      [SW-1:2] offset;
  snap_reg_e          sreg;
  logic               hit;
  logic      [DW-1:0] rdata;
  logic      [DW-1:0] wmask;
  logic               wr_ctrl;
  logic               wr_cmd;
  logic               wr_blocks;
  logic               wr_sidx_lo;
  logic               wr_sidx_hi;
  logic               wr_time_lo;
  logic               wr_time_hi;

  logic      [DW-1:0] ctrl_q;
  logic      [DW-1:0] blocks_q;
  logic      [DW-1:0] sidx_lo_q;
  logic      [DW-1:0] sidx_hi_q;
  logic      [DW-1:0] time_lo_q;
  logic      [DW-1:0] time_hi_q;

  // Writable bits of the RW registers.
  localparam logic [DW-1:0] CTRL_MASK = 32'h0000_0033;
  localparam logic [DW-1:0] BLOCKS_MASK = 32'h00FF_FFFF;
  localparam logic [DW-1:0] SIDX_HI_MASK = 32'h0000_FFFF;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:SW] == BASE_ADDR[REG_ADDR_W-1:SW]);
  assign offset   = reg_req_i.addr[SW-1:2];
  assign sreg     = snap_reg_e'(offset[5:2]);

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  always_comb begin
    hit        = 1'b0;
    rdata      = '0;
    wr_ctrl    = 1'b0;
    wr_cmd     = 1'b0;
    wr_blocks  = 1'b0;
    wr_sidx_lo = 1'b0;
    wr_sidx_hi = 1'b0;
    wr_time_lo = 1'b0;
    wr_time_hi = 1'b0;
    if (in_range && (offset[SW-1:6] == '0)) begin
      hit = 1'b1;
      unique case (sreg)
        SREG_CTRL: begin
          rdata   = ctrl_q;
          wr_ctrl = reg_req_i.write;
        end
        SREG_CMD:      wr_cmd = reg_req_i.write;
        SREG_BLOCKS: begin
          rdata     = blocks_q;
          wr_blocks = reg_req_i.write;
        end
        SREG_SIDX_LO: begin
          rdata      = sidx_lo_q;
          wr_sidx_lo = reg_req_i.write;
        end
        SREG_SIDX_HI: begin
          rdata      = sidx_hi_q;
          wr_sidx_hi = reg_req_i.write;
        end
        SREG_TIME_LO: begin
          rdata      = time_lo_q;
          wr_time_lo = reg_req_i.write;
        end
        SREG_TIME_HI: begin
          rdata      = time_hi_q;
          wr_time_hi = reg_req_i.write;
        end
        SREG_STATUS: begin
          rdata[1:0]   = stat_i.state;
          rdata[8]     = stat_i.overrun;
          rdata[9]     = stat_i.aborted;
          rdata[10]    = stat_i.dropped;
          rdata[11]    = stat_i.ttag_valid;
          rdata[23:16] = stat_i.snap_id;
        end
        SREG_START_LO: rdata = stat_i.start[31:0];
        SREG_START_HI: rdata = 32'(stat_i.start[SIDX_W-1:32]);
        SREG_TTAG_LO:  rdata = stat_i.ttag[31:0];
        SREG_TTAG_HI:  rdata = stat_i.ttag[TIME_W-1:32];
        SREG_SAMPLES:  rdata = stat_i.samples;
        SREG_DROP:     rdata = stat_i.drops;
        default:       hit = 1'b0;
      endcase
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
  // Settings (control registers, reset to 0) and commands
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q    <= '0;
      blocks_q  <= '0;
      sidx_lo_q <= '0;
      sidx_hi_q <= '0;
      time_lo_q <= '0;
      time_hi_q <= '0;
    end else if (access) begin
      if (wr_ctrl) begin
        ctrl_q <= ((ctrl_q & ~wmask) | (reg_req_i.wdata & wmask)) & CTRL_MASK;
      end
      if (wr_blocks) begin
        blocks_q <= ((blocks_q & ~wmask) | (reg_req_i.wdata & wmask)) & BLOCKS_MASK;
      end
      if (wr_sidx_lo) begin
        sidx_lo_q <= (sidx_lo_q & ~wmask) | (reg_req_i.wdata & wmask);
      end
      if (wr_sidx_hi) begin
        sidx_hi_q <= ((sidx_hi_q & ~wmask) | (reg_req_i.wdata & wmask)) & SIDX_HI_MASK;
      end
      if (wr_time_lo) begin
        time_lo_q <= (time_lo_q & ~wmask) | (reg_req_i.wdata & wmask);
      end
      if (wr_time_hi) begin
        time_hi_q <= (time_hi_q & ~wmask) | (reg_req_i.wdata & wmask);
      end
    end
  end

  assign start_o      = access & wr_cmd & reg_req_i.wstrb[0] & reg_req_i.wdata[0];
  assign abort_o      = access & wr_cmd & reg_req_i.wstrb[0] & reg_req_i.wdata[1];

  assign cfg_o.mode   = snap_mode_e'(ctrl_q[1:0]);
  assign cfg_o.band   = ctrl_q[4+:PORT_ID_W];
  assign cfg_o.blocks = blocks_q[SNAP_BLOCKS_W-1:0];
  assign cfg_o.sidx   = {sidx_hi_q[SIDX_W-33:0], sidx_lo_q};
  assign cfg_o.stime  = {time_hi_q, time_lo_q};

  // Unused request bits: the byte offset; unused register bits are masked to 0.
  logic unused_bits;
  assign unused_bits = ^{reg_req_i.addr[1:0], ctrl_q[31:6], ctrl_q[3:2], blocks_q[31:24],
                         sidx_hi_q[31:16]};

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
      {wr_ctrl, wr_cmd, wr_blocks, wr_sidx_lo, wr_sidx_hi, wr_time_lo, wr_time_hi}
  ))
  else $error("acg_sbuf_snap_regs: one access decoded to several registers");
`endif

endmodule
