// acg_dma_regs: register block of the results DMA (bus domain).
// Function: decodes the register port relative to BASE (4 KiB range): global DMA_INFO and
//   DMA_STATUS at 0x000 and 0x004, and per ring r a block at 0x100 + 0x40 * r (CTRL, STATUS,
//   BASE_LO/HI, SIZE, WR_IDX, RD_IDX, BURST, IRQ_COUNT, IRQ_TMO, ERR_LO/HI, DROP, COMMIT).
//   Byte strobes are honoured; SIZE_LOG2 and BURST.LEN are clamped to their legal ranges;
//   BASE, SIZE and WR_IDX are written only while the ring is OFF. Unmapped offsets answer err.
// Latency: ready (with rdata and err) one cycle after valid rises; a write takes effect at
//   the edge that raises ready; CTRL.RESTART and WR_IDX writes reach the ring as one-cycle
//   pulses in the cycle ready is high.
// Handshakes: register port (acg_pkg), valid held until ready.
module acg_dma_regs #(
    parameter acg_pkg::acg_cfg_t                           CFG   = acg_pkg::ACG_CFG_MAIN,
    parameter type                                         req_t = acg_pkg::acg_reg_req_t,
    parameter type                                         rsp_t = acg_pkg::acg_reg_rsp_t,
    parameter logic              [acg_pkg::REG_ADDR_W-1:0] BASE  = 20'h0_1000
) (
    // Clock and reset (bus domain)
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // Register port
    input  req_t                                                 reg_req_i,
    output rsp_t                                                 reg_rsp_o,
    // Ring configuration and status
    output acg_dma_pkg::dma_ring_cfg_t  [acg_pkg::DMA_RINGS-1:0] ring_cfg_o,
    input  acg_dma_pkg::dma_ring_stat_t [acg_pkg::DMA_RINGS-1:0] ring_stat_i,
    // Global status
    input  logic                                                 idle_i,
    input  logic                                                 quiesce_i,
    input  logic                                                 drained_i
);

  import acg_dma_pkg::*;

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;
  localparam int unsigned DATA_W = acg_pkg::REG_DATA_W;
  localparam int unsigned ADDR_W = acg_pkg::REG_ADDR_W;
  localparam logic [DATA_W-1:0] INFO = {
    8'(DMA_OUT_MAX), 8'(buf_beats(CFG.dma_stage_beats)), 16'(CFG.dma_stage_beats)
  };

  if (!acg_pkg::cfg_ok(CFG) || (BASE[DMA_REG_SPAN_W-1:0] != '0)) begin : g_cfg_check
    $error("acg_dma_regs: invalid configuration or BASE not 4 KiB aligned");
  end

  // Per-ring configuration registers
  logic      [              RINGS-1:0]                 en_q;
  logic      [              RINGS-1:0]                 restart_q;
  logic      [              RINGS-1:0][DMA_BASE_W-1:0] base_q;
  logic      [              RINGS-1:0][DMA_SIZE_W-1:0] size_q;
  dma_bidx_t [              RINGS-1:0]                 mask_q;
  dma_bidx_t [              RINGS-1:0]                 rd_idx_q;
  dma_len_t  [              RINGS-1:0]                 burst_len_q;
  logic      [              RINGS-1:0][DMA_BTMO_W-1:0] burst_tmo_q;
  logic      [              RINGS-1:0][DMA_ICNT_W-1:0] irq_count_q;
  logic      [              RINGS-1:0][DMA_ITMO_W-1:0] irq_tmo_q;
  logic      [              RINGS-1:0]                 wr_idx_we_q;
  dma_bidx_t [              RINGS-1:0]                 wr_idx_wdata_q;

  // Decode
  logic      [     DMA_REG_SPAN_W-1:0]                 off;
  logic                                                unused_byte_off;
  logic                                                access;
  logic                                                wr;
  logic                                                in_range;
  logic                                                glob_sel;
  logic                                                ring_sel;
  logic      [acg_pkg::DMA_RING_W-1:0]                 ring_idx;
  logic      [                    3:0]                 rreg;
  logic                                                hit;
  logic      [             DATA_W-1:0]                 wmask;
  logic      [             DATA_W-1:0]                 rdata;
  logic      [             DATA_W-1:0]                 ring_rdata;
  logic      [             DATA_W-1:0]                 glob_rdata;
  logic      [              RINGS-1:0][    DATA_W-1:0] cur;
  logic      [              RINGS-1:0][    DATA_W-1:0] nxt;
  logic      [              RINGS-1:0]                 ring_off;

  // ------------------------------------------------------------------------------------------
  // Functions
  // ------------------------------------------------------------------------------------------
  function automatic logic [DMA_SIZE_W-1:0] clamp_size(logic [DMA_SIZE_W-1:0] s);
    if (s < DMA_SIZE_W'(DMA_SIZE_LOG2_MIN)) begin
      return DMA_SIZE_W'(DMA_SIZE_LOG2_MIN);
    end else if (s > DMA_SIZE_W'(DMA_SIZE_LOG2_MAX)) begin
      return DMA_SIZE_W'(DMA_SIZE_LOG2_MAX);
    end
    return s;
  endfunction

  function automatic dma_len_t clamp_len(logic [4:0] l);
    if (l == '0) begin
      return dma_len_t'(1);
    end else if (l > 5'(DMA_MAX_BURST)) begin
      return dma_len_t'(DMA_MAX_BURST);
    end
    return dma_len_t'(l);
  endfunction

  // Beat-index mask of a ring of 2^s bytes: s - 4 low bits set.
  function automatic dma_bidx_t size_mask(logic [DMA_SIZE_W-1:0] s);
    dma_bidx_t m;
    for (int unsigned i = 0; i < DMA_BIDX_W; i++) begin
      m[i] = ((i + DMA_BEAT_BYTES_W) < 32'(s));
    end
    return m;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Decode
  // ------------------------------------------------------------------------------------------
  // access (from the response stage): the request's first cycle, in which a write is applied.
  assign wr = access && reg_req_i.write;
  // BASE is 4 KiB aligned, so the range check is a compare of the upper address bits.
  assign off = reg_req_i.addr[DMA_REG_SPAN_W-1:0];
  assign in_range = (reg_req_i.addr[ADDR_W-1:DMA_REG_SPAN_W] == BASE[ADDR_W-1:DMA_REG_SPAN_W]);
  // Address bits [1:0] are ignored (block-wide rule).
  assign unused_byte_off = ^off[1:0];
  assign glob_sel = in_range && (off[11:3] == DMA_REG_INFO[11:3]);
  assign ring_sel = in_range && (off[11:8] == DMA_REG_RING0[11:8]);
  assign ring_idx = off[7:6];
  assign rreg = off[5:2];
  assign hit = glob_sel || (ring_sel && (rreg <= DMA_RREG_COMMIT));

  always_comb begin
    for (int unsigned b = 0; b < acg_pkg::REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.wstrb[b]}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Current register images and merged write values, per ring
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_off[r] = (ring_stat_i[r].state == RING_OFF);
      cur[r]      = '0;
      unique case (rreg)
        DMA_RREG_CTRL:      cur[r][0] = en_q[r];
        DMA_RREG_STATUS: begin
          cur[r][1:0]  = ring_stat_i[r].state;
          cur[r][2]    = ring_stat_i[r].busy;
          cur[r][3]    = ring_stat_i[r].err_valid;
          cur[r][11:8] = ring_stat_i[r].outstanding;
        end
        DMA_RREG_BASE_LO:   cur[r][31:12] = base_q[r][19:0];
        DMA_RREG_BASE_HI:   cur[r][7:0] = base_q[r][DMA_BASE_W-1:20];
        DMA_RREG_SIZE:      cur[r][DMA_SIZE_W-1:0] = size_q[r];
        DMA_RREG_WR_IDX:    cur[r][DMA_IDX_W-1:4] = ring_stat_i[r].wr_idx & mask_q[r];
        DMA_RREG_RD_IDX:    cur[r][DMA_IDX_W-1:4] = rd_idx_q[r] & mask_q[r];
        DMA_RREG_BURST: begin
          cur[r][DMA_LEN_W-1:0] = burst_len_q[r];
          cur[r][31:16]         = burst_tmo_q[r];
        end
        DMA_RREG_IRQ_COUNT: cur[r][DMA_ICNT_W-1:0] = irq_count_q[r];
        DMA_RREG_IRQ_TMO:   cur[r][DMA_ITMO_W-1:0] = irq_tmo_q[r];
        DMA_RREG_ERR_LO:    cur[r] = ring_stat_i[r].err_addr[31:0];
        DMA_RREG_ERR_HI: begin
          cur[r][7:0]   = ring_stat_i[r].err_addr[acg_pkg::AXI_ADDR_W-1:32];
          cur[r][17:16] = ring_stat_i[r].err_resp;
          cur[r][31]    = ring_stat_i[r].err_valid;
        end
        DMA_RREG_DROP: begin
          cur[r][15:0]  = ring_stat_i[r].drop_stage;
          cur[r][31:16] = ring_stat_i[r].drop_ring;
        end
        DMA_RREG_COMMIT:    cur[r] = ring_stat_i[r].commit;
        default:            cur[r] = '0;
      endcase
      nxt[r] = (cur[r] & ~wmask) | (reg_req_i.wdata & wmask);
    end
  end

  always_comb begin
    glob_rdata = '0;
    if (off[2] == 1'b0) begin
      glob_rdata = INFO;
    end else begin
      glob_rdata[0] = idle_i;
      glob_rdata[1] = quiesce_i;
      glob_rdata[2] = drained_i;
      for (int unsigned r = 0; r < RINGS; r++) begin
        glob_rdata[4+r] = (ring_stat_i[r].state == RING_RUN);
        glob_rdata[8+r] = (ring_stat_i[r].state == RING_STOP);
      end
    end
  end

  assign ring_rdata = cur[ring_idx];
  assign rdata      = glob_sel ? glob_rdata : (hit ? ring_rdata : '0);

  // ------------------------------------------------------------------------------------------
  // Register writes
  // ------------------------------------------------------------------------------------------
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    logic sel;
    assign sel = wr && ring_sel && (ring_idx == r);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q[r]        <= 1'b0;
        restart_q[r]   <= 1'b0;
        base_q[r]      <= '0;
        size_q[r]      <= DMA_SIZE_RST;
        mask_q[r]      <= size_mask(DMA_SIZE_RST);
        rd_idx_q[r]    <= '0;
        burst_len_q[r] <= DMA_BURST_LEN_RST;
        burst_tmo_q[r] <= DMA_BURST_TMO_RST;
        irq_count_q[r] <= DMA_IRQ_COUNT_RST;
        irq_tmo_q[r]   <= '0;
        wr_idx_we_q[r] <= 1'b0;
      end else begin
        restart_q[r] <= sel && (rreg == DMA_RREG_CTRL) && reg_req_i.wstrb[0] && reg_req_i.wdata[1];
        wr_idx_we_q[r] <= sel && (rreg == DMA_RREG_WR_IDX) && ring_off[r];
        if (sel) begin
          unique case (rreg)
            DMA_RREG_CTRL:      en_q[r] <= nxt[r][0];
            DMA_RREG_BASE_LO: begin
              if (ring_off[r]) begin
                base_q[r][19:0] <= nxt[r][31:12];
              end
            end
            DMA_RREG_BASE_HI: begin
              if (ring_off[r]) begin
                base_q[r][DMA_BASE_W-1:20] <= nxt[r][7:0];
              end
            end
            DMA_RREG_SIZE: begin
              if (ring_off[r]) begin
                size_q[r] <= clamp_size(nxt[r][DMA_SIZE_W-1:0]);
                mask_q[r] <= size_mask(clamp_size(nxt[r][DMA_SIZE_W-1:0]));
              end
            end
            DMA_RREG_RD_IDX:    rd_idx_q[r] <= nxt[r][DMA_IDX_W-1:4];
            DMA_RREG_BURST: begin
              burst_len_q[r] <= clamp_len(nxt[r][4:0]);
              burst_tmo_q[r] <= nxt[r][31:16];
            end
            DMA_RREG_IRQ_COUNT: irq_count_q[r] <= nxt[r][DMA_ICNT_W-1:0];
            DMA_RREG_IRQ_TMO:   irq_tmo_q[r] <= nxt[r][DMA_ITMO_W-1:0];
            default:            ;
          endcase
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (sel && (rreg == DMA_RREG_WR_IDX)) begin
        wr_idx_wdata_q[r] <= nxt[r][DMA_IDX_W-1:4] & mask_q[r];
      end
    end

    always_comb begin
      ring_cfg_o[r]              = '0;
      ring_cfg_o[r].en           = en_q[r];
      ring_cfg_o[r].restart      = restart_q[r];
      ring_cfg_o[r].base         = base_q[r];
      ring_cfg_o[r].mask         = mask_q[r];
      ring_cfg_o[r].rd_idx       = rd_idx_q[r] & mask_q[r];
      ring_cfg_o[r].burst_len    = burst_len_q[r];
      ring_cfg_o[r].burst_tmo    = burst_tmo_q[r];
      ring_cfg_o[r].irq_count    = irq_count_q[r];
      ring_cfg_o[r].irq_tmo      = irq_tmo_q[r];
      ring_cfg_o[r].wr_idx_we    = wr_idx_we_q[r];
      ring_cfg_o[r].wr_idx_wdata = wr_idx_wdata_q[r];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response
  // ------------------------------------------------------------------------------------------
  // Registered response: ready one cycle after valid, err for an unmapped offset, read data
  // of a mapped read (0 otherwise).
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

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_check
    a_size_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (32'(size_q[r]) >= DMA_SIZE_LOG2_MIN) && (32'(size_q[r]) <= DMA_SIZE_LOG2_MAX))
    else $error("acg_dma_regs: SIZE_LOG2 out of range");

    a_len_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (burst_len_q[r] != '0) && (32'(burst_len_q[r]) <= DMA_MAX_BURST))
    else $error("acg_dma_regs: BURST.LEN out of range");
  end
`endif

endmodule
