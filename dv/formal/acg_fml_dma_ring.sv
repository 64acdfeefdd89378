// acg_fml_dma_ring: formal harness of acg_dma_ring (dv/formal/dma_ring.sby), smallest
//   configuration (16-beat bus-side buffer).
// Function: the ring configuration is a free constant (4 KiB ring, any burst length,
//   coalescing timeout 0 to 3, threshold events off) except EN and RESTART, which are free;
//   software writes WR_IDX (with RD_IDX) only in OFF, if WR_IDX_WRITE, and else moves RD_IDX
//   only forward up to WR_IDX; the staging drop count is tied off. Records arrive as
//   valid/ready beats held until taken, 1 to 16 beats each, data tied to zero (data only
//   pass through). A model of the W engine takes
//   the granted bursts in grant order, pops their beats when it chooses and pushes each
//   burst's record-end information (length, record ends, last end position, from the popped
//   beats' last flags) with its last beat; B responses (free OKAY, SLVERR or DECERR) come
//   for those bursts in order, from the cycle after. Quiesce inputs and the RAM write grant
//   are free. Reset in the first step, free after. The properties are the assertions of
//   acg_dma_ring: the write index moves only on an OKAY and never in STOP, a stopped ring
//   requests no burst, a tracked record end is not exposed before its burst's OKAY, and the
//   buffer, request and outstanding accounting rules.
// Latency: none (harness).
// Handshakes: as acg_dma_ring's ports, above.
module acg_fml_dma_ring
  import acg_pkg::*;
  import acg_dma_pkg::*;
#(
    parameter  acg_cfg_t    CFG          = ACG_CFG_SMALL,
    // 1: software may write WR_IDX (with RD_IDX) in OFF, so the ring starts anywhere
    parameter  bit          WR_IDX_WRITE = 1'b0,
    localparam int unsigned BUF_ADDR_W   = $clog2(buf_beats(CFG.dma_stage_beats))
) (
    // Clock and reset
    input logic            clk_i,
    input logic            rst_ni,
    // Free ring controls and host read index
    input logic            en_i,
    input logic            restart_i,
    input dma_bidx_t       rd_idx_i,
    input logic            wr_idx_we_i,
    input dma_bidx_t       wr_idx_wdata_i,
    input logic            flush_all_i,
    input logic            hold_i,
    // Free record beats
    input logic            in_valid_i,
    input logic            in_last_i,
    // Free arbitration, W progress and responses
    input logic            req_gnt_free_i,
    input logic            buf_wr_gnt_i,
    input logic            w_go_i,
    input logic            b_go_i,
    input logic      [1:0] b_resp_i
);

  // The first step is in reset.
  acg_fml_reset_first u_reset_first (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  dma_ring_stat_t                  stat;
  logic                            in_ready;
  dma_beat_t                       in_beat;
  logic                            req_valid;
  dma_len_t                        req_len;
  logic                            req_gnt;
  logic                            buf_valid;
  logic                            buf_last;
  logic                            buf_pop;
  logic                            meta_push;
  dma_bmeta_t                      meta;
  logic                            b_valid;

  // Configuration: constant (solver's choice) but EN, RESTART, RD_IDX and the WR_IDX write;
  // bursts of 1 to 16 beats.
  // Formal only: registers that hold their value and have no reset, so that the solver's
  // initial value is a free constant.
  logic           [DMA_BASE_W-1:0] cfg_base;
  dma_bidx_t                       cfg_mask;
  dma_len_t                        cfg_burst_len;
  logic           [DMA_BTMO_W-1:0] cfg_burst_tmo;
  logic           [DMA_ICNT_W-1:0] cfg_irq_count;
  logic           [DMA_ITMO_W-1:0] cfg_irq_tmo;
  dma_ring_cfg_t                   cfg;
  dma_bidx_t                       rd_idx_q;

  always_ff @(posedge clk_i) begin
    cfg_base      <= cfg_base;
    cfg_mask      <= cfg_mask;
    cfg_burst_len <= cfg_burst_len;
    cfg_burst_tmo <= cfg_burst_tmo;
    cfg_irq_count <= cfg_irq_count;
    cfg_irq_tmo   <= cfg_irq_tmo;
  end

  always_comb begin
    cfg              = '0;
    cfg.en           = en_i;
    cfg.restart      = restart_i;
    cfg.base         = cfg_base;
    cfg.mask         = cfg_mask;
    cfg.rd_idx       = rd_idx_i;
    cfg.burst_len    = cfg_burst_len;
    cfg.burst_tmo    = cfg_burst_tmo;
    cfg.irq_count    = cfg_irq_count;
    cfg.irq_tmo      = cfg_irq_tmo;
    cfg.wr_idx_we    = wr_idx_we_i;
    cfg.wr_idx_wdata = wr_idx_wdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
    end else begin
      rd_idx_q <= rd_idx_i;
    end
  end

  always_comb begin
    // The smallest ring (4 KiB, one page): the ordering logic does not depend on the size,
    // and a short coalescing timeout lets flushes happen within the bound. Threshold events
    // are off (they follow commits and feed no property here).
    m_cfg_size : assume (cfg_mask == dma_bidx_t'(DMA_PAGE_BEATS - 1));
    m_cfg_tmo : assume (cfg_burst_tmo <= DMA_BTMO_W'(3));
    m_cfg_irq : assume ((cfg_irq_count == '0) && (cfg_irq_tmo == '0));
    m_cfg_len : assume ((cfg_burst_len != '0) && (cfg_burst_len <= dma_len_t'(DMA_MAX_BURST)));
    m_cfg_rd_masked : assume ((rd_idx_i & ~cfg_mask) == '0);
    // Software writes WR_IDX only in OFF, and RD_IDX to the same value with it (the ring
    // then starts anywhere, up to its end and page boundaries).
    m_wr_idx_en : assume (WR_IDX_WRITE || !wr_idx_we_i);
    m_wr_idx_off :
    assume (!wr_idx_we_i || ((stat.state == RING_OFF) &&
        ((wr_idx_wdata_i & ~cfg_mask) == '0) && (rd_idx_i == wr_idx_wdata_i)));
    // The host reads only committed records: RD_IDX moves forward, at most to WR_IDX.
    if (rst_ni && !wr_idx_we_i) begin
      m_rd_forward :
      assume (((rd_idx_i - rd_idx_q) & cfg_mask) <= ((stat.wr_idx - rd_idx_q) & cfg_mask));
    end else if (!rst_ni) begin
      m_rd_reset : assume (rd_idx_i == '0);
    end
  end

  // Record beats: held until taken, at most DMA_REC_MAX_BEATS a record.
  logic       in_wait_q;
  logic       in_last_q;
  logic [4:0] rec_beats_q;

  assign in_beat.last = in_last_i;
  assign in_beat.data = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q   <= 1'b0;
      in_last_q   <= 1'b0;
      rec_beats_q <= '0;
    end else begin
      in_wait_q <= in_valid_i & ~in_ready;
      in_last_q <= in_last_i;
      if (in_valid_i && in_ready) begin
        rec_beats_q <= in_last_i ? '0 : rec_beats_q + 5'd1;
      end
    end
  end

  always_comb begin
    if (rst_ni && in_wait_q) begin
      m_in_hold : assume (in_valid_i && (in_last_i == in_last_q));
    end
    if (rst_ni && in_valid_i && (rec_beats_q == 5'(DMA_REC_MAX_BEATS - 1))) begin
      m_rec_len : assume (in_last_i);
    end
  end

  // AW arbiter: a grant only to a request.
  assign req_gnt = req_gnt_free_i & req_valid;

  // W engine model: granted bursts in order, beats popped in order, record ends counted.
  localparam int unsigned WQ_W = $clog2(DMA_OUT_MAX);
  dma_len_t                 wq_len_q [DMA_OUT_MAX];
  logic     [     WQ_W-1:0] wq_wr_q;
  logic     [     WQ_W-1:0] wq_rd_q;
  logic     [       WQ_W:0] wq_cnt_q;
  dma_len_t                 w_beat_q;
  dma_len_t                 w_rec_q;
  logic     [DMA_POS_W-1:0] w_end_q;
  logic                     w_last;
  logic     [       WQ_W:0] b_pend_q;

  assign buf_pop   = w_go_i && (wq_cnt_q != '0);
  assign w_last    = buf_pop && (w_beat_q == wq_len_q[wq_rd_q] - dma_len_t'(1));
  assign meta_push = w_last;

  always_comb begin
    meta         = '0;
    meta.len     = wq_len_q[wq_rd_q];
    meta.rec_cnt = w_rec_q + dma_len_t'(buf_last);
    meta.has_end = (meta.rec_cnt != '0);
    meta.end_pos = buf_last ? DMA_POS_W'(w_beat_q) : w_end_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_q  <= '0;
      wq_rd_q  <= '0;
      wq_cnt_q <= '0;
      w_beat_q <= '0;
      w_rec_q  <= '0;
      w_end_q  <= '0;
    end else begin
      if (req_gnt) begin
        wq_wr_q <= wq_wr_q + WQ_W'(1);
      end
      if (w_last) begin
        wq_rd_q <= wq_rd_q + WQ_W'(1);
      end
      wq_cnt_q <= wq_cnt_q + (WQ_W + 1)'(req_gnt) - (WQ_W + 1)'(w_last);
      if (w_last) begin
        w_beat_q <= '0;
        w_rec_q  <= '0;
        w_end_q  <= '0;
      end else if (buf_pop) begin
        w_beat_q <= w_beat_q + dma_len_t'(1);
        w_rec_q  <= meta.rec_cnt;
        w_end_q  <= meta.end_pos;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_gnt) begin
      wq_len_q[wq_wr_q] <= req_len;
    end
  end

  // B responses: one per burst whose W has completed, in order, from the next cycle.
  assign b_valid = b_go_i && (b_pend_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_pend_q <= '0;
    end else begin
      b_pend_q <= b_pend_q + (WQ_W + 1)'(meta_push) - (WQ_W + 1)'(b_valid);
    end
  end

  acg_dma_ring #(
      .CFG(CFG)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .stat_o           (stat),
      .stage_drop_gray_i('0),
      .flush_all_i      (flush_all_i),
      .hold_i           (hold_i),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready),
      .in_beat_i        (in_beat),
      .req_valid_o      (req_valid),
      .req_addr_o       (),
      .req_len_o        (req_len),
      .req_gnt_i        (req_gnt),
      .buf_wr_req_o     (),
      .buf_wr_gnt_i     (buf_wr_gnt_i),
      .buf_wr_ptr_o     (),
      .buf_wr_data_o    (),
      .buf_valid_o      (buf_valid),
      .buf_last_o       (buf_last),
      .buf_rd_ptr_o     (),
      .buf_pop_i        (buf_pop),
      .meta_push_i      (meta_push),
      .meta_i           (meta),
      .b_valid_i        (b_valid),
      .b_resp_i         (b_resp_i),
      .thresh_evt_o     (),
      .err_evt_o        (),
      .full_drop_o      ()
  );

endmodule
