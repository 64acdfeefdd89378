// acg_sched_regs: registers and counters of the channel scheduler (core domain).
// Function: decodes BASE_ADDR .. BASE_ADDR + 0xFFFF: SCHED_INFO, SLOT_MIN, SLOT_MAX,
//   OVR_MARGIN, BND_MARGIN, per band DECIM and T0, the cycle, lane-busy and lane-word counters
//   (48 bits; a CYCLE_LO read copies all of them at once), CNT_CLR, OVR_MASK (W1C), GRANTS,
//   OVERRUNS and the per-channel readback CHAN_ST and CHAN_PTR (START and BEST from the grant
//   store, as of the channel's last clean refresh; 0 for a channel never started). Unmapped
//   offsets answer err = 1 and change nothing. Raises overrun_evt_o (pulses at least 8 cycles
//   apart, events in between merged).
// Latency: the response is registered, one cycle after valid; a write acts at that edge. A
//   CHAN_PTR read first reads the grant store (acknowledged in its first cycle, or in the
//   next when the issue stage reads in the first), so it answers two or three cycles after
//   valid.
// Handshakes: acg_pkg register port; the requester holds the request until ready.
module acg_sched_regs #(
    parameter acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    parameter type req_t = acg_pkg::acg_reg_req_t,
    parameter type rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic [acg_pkg::REG_ADDR_W-1:0] BASE_ADDR = 20'h6_0000,
    parameter int unsigned TREE_LAT = 9,
    parameter int unsigned REFRESH_LOG2 = 2,
    localparam int unsigned NCH = CFG.num_chan,
    localparam int unsigned NL = CFG.num_lanes,
    localparam int unsigned NP = CFG.num_ports,
    localparam int unsigned SW = acg_pkg::SIDX_W,
    localparam int unsigned PW = acg_pkg::PORT_ID_W,
    localparam int unsigned GW = acg_pkg::GEN_W,
    localparam int unsigned IDXW = (NCH > 1) ? $clog2(NCH) : 1
) (
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Register port
    input  req_t                    reg_req_i,
    output rsp_t                    reg_rsp_o,
    // Settings
    output logic [    15:0]         slot_min_o,
    output logic [    15:0]         slot_max_o,
    output logic [    15:0]         ovr_margin_o,
    output logic [     3:0]         bnd_margin_o,
    output logic [  NP-1:0][   5:0] decim_o,
    output logic [  NP-1:0][  31:0] t0_o,
    // Events and status from the scheduler
    input  logic                    grant_evt_i,
    input  logic                    ovr_grant_evt_i,
    input  logic [ NCH-1:0]         ovr_stop_i,
    input  logic [  NL-1:0]         lane_busy_i,
    input  logic [  NL-1:0]         lane_word_i,
    input  logic [ NCH-1:0][   2:0] st_i,
    input  logic [ NCH-1:0][GW-1:0] gen_i,
    input  logic [ NCH-1:0][PW-1:0] band_i,
    input  logic [ NCH-1:0]         elig_i,
    input  logic [ NCH-1:0]         ovr_i,
    input  logic [ NCH-1:0]         init_i,
    // Grant store read for CHAN_PTR (data one cycle after the acknowledged read)
    output logic                    gs_rd_o,
    output logic [IDXW-1:0]         gs_chan_o,
    input  logic                    gs_ack_i,
    input  logic [  SW-1:0]         gs_start_i,
    input  logic [  SW-1:0]         gs_best_i,
    // Interrupt event IRQB_CHAN_OVERRUN
    output logic                    overrun_evt_o
);

  import acg_pkg::*;

  localparam int unsigned AW = 16;  // offset bits of the 64 KiB range
  localparam int unsigned CW = 48;  // counter width
  localparam int unsigned MASKW = (NCH + 31) / 32;
  localparam logic [31:0] INFO_VAL = {
    8'd0, 8'(TREE_LAT), 4'(REFRESH_LOG2), 2'd0, 2'(NL - 1), 8'(NCH - 1)
  };
  localparam logic [AW-1:0] R_INFO = 16'h0000;
  localparam logic [AW-1:0] R_SLOT_MIN = 16'h0004;
  localparam logic [AW-1:0] R_SLOT_MAX = 16'h0008;
  localparam logic [AW-1:0] R_OVR_MARGIN = 16'h000C;
  localparam logic [AW-1:0] R_BND_MARGIN = 16'h0010;
  localparam logic [AW-1:0] R_CYCLE_LO = 16'h0040;
  localparam logic [AW-1:0] R_CYCLE_HI = 16'h0044;
  localparam logic [AW-1:0] R_CNT_CLR = 16'h0080;
  localparam logic [AW-1:0] R_OVR_MASK = 16'h0090;
  localparam logic [AW-1:0] R_GRANTS = 16'h00A0;
  localparam logic [AW-1:0] R_OVERRUNS = 16'h00A4;
  localparam logic [AW-1:0] R_CHAN_ST = 16'h0100;
  localparam logic [AW-1:0] R_CHAN_PTR = 16'h0400;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_sched_regs: invalid configuration");
  end
  if (BASE_ADDR[AW-1:0] != '0) begin : g_base_check
    $error("acg_sched_regs: BASE_ADDR must be aligned to the 64 KiB range");
  end

  logic                        access;
  logic                        in_range;
  logic [      AW-1:0]         offset;
  logic [        31:0]         wmask;
  logic                        hit;
  logic [        31:0]         rdata;
  logic                        wr_slot_min;
  logic                        wr_slot_max;
  logic                        wr_ovr_margin;
  logic                        wr_bnd_margin;
  logic [      NP-1:0]         wr_decim;
  logic [      NP-1:0]         wr_t0;
  logic                        wr_clr;
  logic [   MASKW-1:0]         wr_ovr_mask;
  logic                        rd_cycle_lo;
  logic [    IDXW-1:0]         st_sel;
  logic [    IDXW-1:0]         ptr_sel;
  logic                        ptr_rd;
  logic                        ptr_have_q;
  logic                        resp_valid;

  logic [        15:0]         slot_min_q;
  logic [        15:0]         slot_max_q;
  logic [        15:0]         ovr_margin_q;
  logic [         3:0]         bnd_margin_q;
  logic [      NP-1:0][   5:0] decim_q;
  logic [      NP-1:0][  31:0] t0_q;
  logic [      CW-1:0]         cycle_q;
  logic [      NL-1:0][CW-1:0] busy_q;
  logic [      NL-1:0][CW-1:0] words_q;
  logic [        15:0]         cycle_hi_q;
  logic [      NL-1:0][CW-1:0] busy_cp_q;
  logic [      NL-1:0][CW-1:0] words_cp_q;
  logic [MASKW*32-1:0]         ovr_mask_q;
  logic [        31:0]         grants_q;
  logic [        31:0]         overruns_q;
  logic                        evt_pend_q;
  logic [         2:0]         evt_hold_q;
  logic                        overrun_evt_q;

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  assign in_range = (reg_req_i.addr[REG_ADDR_W-1:AW] == BASE_ADDR[REG_ADDR_W-1:AW]);
  assign offset   = {reg_req_i.addr[AW-1:2], 2'b00};
  assign st_sel   = IDXW'(offset[AW-1:2] - R_CHAN_ST[AW-1:2]);
  assign ptr_sel  = IDXW'(offset[AW-1:4] - R_CHAN_PTR[AW-1:4]);

  for (genvar i = 0; i < 4; i++) begin : g_wmask
    assign wmask[8*i+:8] = {8{reg_req_i.wstrb[i]}};
  end

  // Settings and counters
  always_comb begin
    hit           = 1'b0;
    rdata         = '0;
    wr_slot_min   = 1'b0;
    wr_slot_max   = 1'b0;
    wr_ovr_margin = 1'b0;
    wr_bnd_margin = 1'b0;
    wr_decim      = '0;
    wr_t0         = '0;
    wr_clr        = 1'b0;
    wr_ovr_mask   = '0;
    rd_cycle_lo   = 1'b0;
    if (in_range) begin
      case (offset)
        R_INFO: begin
          hit   = 1'b1;
          rdata = INFO_VAL;
        end
        R_SLOT_MIN: begin
          hit         = 1'b1;
          rdata       = 32'(slot_min_q);
          wr_slot_min = reg_req_i.write;
        end
        R_SLOT_MAX: begin
          hit         = 1'b1;
          rdata       = 32'(slot_max_q);
          wr_slot_max = reg_req_i.write;
        end
        R_OVR_MARGIN: begin
          hit           = 1'b1;
          rdata         = 32'(ovr_margin_q);
          wr_ovr_margin = reg_req_i.write;
        end
        R_BND_MARGIN: begin
          hit           = 1'b1;
          rdata         = 32'(bnd_margin_q);
          wr_bnd_margin = reg_req_i.write;
        end
        R_CYCLE_LO: begin
          hit         = 1'b1;
          rdata       = cycle_q[31:0];
          rd_cycle_lo = !reg_req_i.write;
        end
        R_CYCLE_HI: begin
          hit   = 1'b1;
          rdata = 32'(cycle_hi_q);
        end
        R_CNT_CLR: begin
          hit    = 1'b1;
          wr_clr = reg_req_i.write && reg_req_i.wstrb[0] && reg_req_i.wdata[0];
        end
        R_GRANTS: begin
          hit   = 1'b1;
          rdata = grants_q;
        end
        R_OVERRUNS: begin
          hit   = 1'b1;
          rdata = overruns_q;
        end
        default: ;
      endcase
      for (int unsigned b = 0; b < NP; b++) begin
        if (offset == AW'(16'h0020 + 8 * b)) begin
          hit         = 1'b1;
          rdata       = 32'(decim_q[b]);
          wr_decim[b] = reg_req_i.write;
        end
        if (offset == AW'(16'h0024 + 8 * b)) begin
          hit      = 1'b1;
          rdata    = t0_q[b];
          wr_t0[b] = reg_req_i.write;
        end
      end
      for (int unsigned l = 0; l < NL; l++) begin
        if (offset == AW'(16'h0048 + 16 * l)) begin
          hit   = 1'b1;
          rdata = busy_cp_q[l][31:0];
        end
        if (offset == AW'(16'h004C + 16 * l)) begin
          hit   = 1'b1;
          rdata = 32'(busy_cp_q[l][CW-1:32]);
        end
        if (offset == AW'(16'h0050 + 16 * l)) begin
          hit   = 1'b1;
          rdata = words_cp_q[l][31:0];
        end
        if (offset == AW'(16'h0054 + 16 * l)) begin
          hit   = 1'b1;
          rdata = 32'(words_cp_q[l][CW-1:32]);
        end
      end
      for (int unsigned j = 0; j < MASKW; j++) begin
        if (offset == AW'(R_OVR_MASK + AW'(4 * j))) begin
          hit            = 1'b1;
          rdata          = ovr_mask_q[32*j+:32];
          wr_ovr_mask[j] = reg_req_i.write;
        end
      end
      // Per-channel readback (read only)
      if ((offset >= R_CHAN_ST) && (offset < AW'(32'(R_CHAN_ST) + 4 * NCH))) begin
        hit = 1'b1;
        rdata = {21'd0, ovr_i[st_sel], elig_i[st_sel], band_i[st_sel], gen_i[st_sel], st_i[st_sel]};
      end
      if ((offset >= R_CHAN_PTR) && (offset < AW'(32'(R_CHAN_PTR) + 16 * NCH))) begin
        hit = 1'b1;
        if (init_i[ptr_sel]) begin
          case (offset[3:2])
            2'd0:    rdata = gs_start_i[31:0];
            2'd1:    rdata = 32'(gs_start_i[SW-1:32]);
            2'd2:    rdata = gs_best_i[31:0];
            default: rdata = 32'(gs_best_i[SW-1:32]);
          endcase
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  // The registered answer (ready one cycle after valid, err for an unmapped offset, read
  // data 0 for a write or an error) and the access cycle come from the common responder.
  // CHAN_PTR read: the grant-store entry is read first (acknowledged when the issue stage
  // does not read in that cycle); the access follows in the next cycle with its data.
  assign ptr_rd = reg_req_i.valid && !reg_req_i.write && in_range &&
      (offset >= R_CHAN_PTR) && (offset < AW'(32'(R_CHAN_PTR) + 16 * NCH));
  assign gs_rd_o = ptr_rd && !ptr_have_q && !reg_rsp_o.ready;
  assign gs_chan_o = ptr_sel;
  assign resp_valid = reg_req_i.valid && (!ptr_rd || ptr_have_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_have_q <= 1'b0;
    end else begin
      ptr_have_q <= gs_rd_o && gs_ack_i;
    end
  end

  acg_reg_resp #(
      .rsp_t(rsp_t)
  ) u_resp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(resp_valid),
      .req_write_i(reg_req_i.write),
      .reg_rsp_o  (reg_rsp_o),
      .mapped_i   (hit),
      .rd_value_i (rdata),
      .access_o   (access)
  );

  // ------------------------------------------------------------------------------------------
  // Settings (per byte as the strobes give)
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_min_q   <= 16'h0100;
      slot_max_q   <= 16'h0400;
      ovr_margin_q <= 16'h0040;
      bnd_margin_q <= 4'h1;
    end else if (access && hit) begin
      if (wr_slot_min) begin
        slot_min_q <= (slot_min_q & ~wmask[15:0]) | (reg_req_i.wdata[15:0] & wmask[15:0]);
      end
      if (wr_slot_max) begin
        slot_max_q <= (slot_max_q & ~wmask[15:0]) | (reg_req_i.wdata[15:0] & wmask[15:0]);
      end
      if (wr_ovr_margin) begin
        ovr_margin_q <= (ovr_margin_q & ~wmask[15:0]) | (reg_req_i.wdata[15:0] & wmask[15:0]);
      end
      if (wr_bnd_margin && reg_req_i.wstrb[0]) begin
        bnd_margin_q <= reg_req_i.wdata[3:0];
      end
    end
  end

  for (genvar b = 0; b < NP; b++) begin : g_band
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        decim_q[b] <= 6'd1;
        t0_q[b]    <= '0;
      end else if (access && hit) begin
        if (wr_decim[b] && reg_req_i.wstrb[0]) begin
          decim_q[b] <= reg_req_i.wdata[5:0];
        end
        if (wr_t0[b]) begin
          t0_q[b] <= (t0_q[b] & ~wmask) | (reg_req_i.wdata & wmask);
        end
      end
    end
  end

  assign slot_min_o   = slot_min_q;
  assign slot_max_o   = slot_max_q;
  assign ovr_margin_o = ovr_margin_q;
  assign bnd_margin_o = bnd_margin_q;
  assign decim_o      = decim_q;
  assign t0_o         = t0_q;

  // ------------------------------------------------------------------------------------------
  // Counters. A CYCLE_LO read copies CYCLE[47:32] and the lane counters in one cycle, so the
  // busy fraction LANE_BUSY / CYCLE is consistent; CNT_CLR clears them all in one cycle.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q    <= '0;
      busy_q     <= '0;
      words_q    <= '0;
      cycle_hi_q <= '0;
      busy_cp_q  <= '0;
      words_cp_q <= '0;
    end else begin
      if (access && hit && wr_clr) begin
        cycle_q <= '0;
        busy_q  <= '0;
        words_q <= '0;
      end else begin
        cycle_q <= cycle_q + CW'(1);
        for (int unsigned l = 0; l < NL; l++) begin
          busy_q[l]  <= busy_q[l] + CW'(lane_busy_i[l]);
          words_q[l] <= words_q[l] + CW'(lane_word_i[l]);
        end
      end
      if (access && rd_cycle_lo) begin
        cycle_hi_q <= cycle_q[CW-1:32];
        busy_cp_q  <= busy_q;
        words_cp_q <= words_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q   <= '0;
      overruns_q <= '0;
    end else begin
      grants_q   <= grants_q + 32'(grant_evt_i);
      overruns_q <= overruns_q + 32'(ovr_grant_evt_i);
    end
  end

  // Overrun mask: a stop in the cycle of the clearing write keeps the bit set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_mask_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MASKW * 32; c++) begin
        logic clr;
        clr = access && hit && wr_ovr_mask[c/32] && wmask[c%32] && reg_req_i.wdata[c%32];
        if (c < NCH) begin
          ovr_mask_q[c] <= ovr_stop_i[c%NCH] || (ovr_mask_q[c] && !clr);
        end else begin
          ovr_mask_q[c] <= 1'b0;
        end
      end
    end
  end

  // Overrun event: one pulse, then at least 7 quiet cycles; events in between are merged
  // into the next pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pend_q    <= 1'b0;
      evt_hold_q    <= '0;
      overrun_evt_q <= 1'b0;
    end else begin
      overrun_evt_q <= 1'b0;
      if (evt_hold_q != '0) begin
        evt_hold_q <= evt_hold_q - 3'd1;
      end
      if ((evt_pend_q || (ovr_stop_i != '0)) && (evt_hold_q == '0) && !overrun_evt_q) begin
        overrun_evt_q <= 1'b1;
        evt_pend_q    <= 1'b0;
        evt_hold_q    <= 3'd7;
      end else if (ovr_stop_i != '0) begin
        evt_pend_q <= 1'b1;
      end
    end
  end

  assign overrun_evt_o = overrun_evt_q;

  // Assertions
`ifndef SYNTHESIS
  // CHAN_PTR bound: ready at most PTR_LAT_MAX cycles after valid (the request is held).
  localparam int unsigned PTR_LAT_MAX = 3;
  logic [2:0] ptr_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_wait_q <= '0;
    end else if (!ptr_rd || reg_rsp_o.ready) begin
      ptr_wait_q <= '0;
    end else if (ptr_wait_q != '1) begin
      ptr_wait_q <= ptr_wait_q + 3'd1;
    end
  end

  a_ptr_rd_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ptr_rd && (32'(ptr_wait_q) >= PTR_LAT_MAX)) |-> reg_rsp_o.ready)
  else $error("acg_sched_regs: CHAN_PTR read not answered within three cycles");

  a_evt_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_evt_q |=> (!overrun_evt_q [* 7]))
  else $error("acg_sched_regs: overrun events closer than 8 cycles");

  a_cycle_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(access && hit && wr_clr) |=> (cycle_q > $past(
      cycle_q
  )))
  else $error("acg_sched_regs: cycle counter decreased without a clear");

  for (genvar l = 0; l < NL; l++) begin : g_cnt_chk
    a_busy_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(access && hit && wr_clr) |=> (busy_q[l] >= $past(
        busy_q[l]
    )))
    else $error("acg_sched_regs: busy counter decreased without a clear");
  end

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
`endif

endmodule
