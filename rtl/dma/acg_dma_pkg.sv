// acg_dma_pkg: unit-local definitions of the results DMA.
// Function: fixed sizes, ring states, the beat, order and burst-metadata structs, the
//   configuration and status structs between the registers and the ring engines, and the
//   register offsets (relative to the DMA base).
// Latency: none (package).
// Handshakes: none.
package acg_dma_pkg;

  // ------------------------------------------------------------------------------------------
  // Fixed sizes
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DMA_MAX_BURST = 16;  // largest burst, beats
  localparam int unsigned DMA_LEN_W = 5;  // burst length 1 .. 16
  localparam int unsigned DMA_POS_W = 4;  // beat position inside a burst, 0 .. 15
  localparam int unsigned DMA_OUT_MAX = 8;  // bursts outstanding per ring
  localparam int unsigned DMA_OUT_W = 4;  // 0 .. DMA_OUT_MAX
  localparam int unsigned DMA_ORDER_DEPTH = 8;  // bursts with W pending, all rings
  localparam int unsigned DMA_ASYNC_DEPTH = 8;  // core-to-bus FIFO per ring, beats
  localparam int unsigned DMA_OUTQ_DEPTH = 4;  // staging read queue, beats
  localparam int unsigned DMA_BEAT_BYTES_W = 4;  // 16 bytes a beat
  localparam int unsigned DMA_IDX_W = 24;  // ring byte index
  localparam int unsigned DMA_BIDX_W = DMA_IDX_W - DMA_BEAT_BYTES_W;  // ring beat index
  localparam int unsigned DMA_PAGE_W = 8;  // beat index bits inside a 4 KiB page
  localparam int unsigned DMA_PAGE_BEATS = 256;  // beats in a 4 KiB page
  localparam int unsigned DMA_BASE_W = acg_pkg::AXI_ADDR_W - 12;  // 4 KiB aligned base
  localparam int unsigned DMA_SIZE_W = 5;  // SIZE_LOG2 field
  localparam int unsigned DMA_SIZE_LOG2_MIN = 12;
  localparam int unsigned DMA_SIZE_LOG2_MAX = DMA_IDX_W;
  localparam int unsigned DMA_BTMO_W = 16;  // coalescing timeout, bus cycles
  localparam int unsigned DMA_ICNT_W = 16;  // threshold count, records
  localparam int unsigned DMA_ITMO_W = 24;  // threshold timeout, bus cycles
  localparam int unsigned DMA_DROP_W = 16;  // drop counters
  localparam int unsigned DMA_COMMIT_W = 32;  // committed-record counter
  localparam int unsigned DMA_HOLD_CYC = 8;  // core busy hold after a crossing write
  localparam int unsigned DMA_HOLD_W = 4;
  localparam int unsigned DMA_EVT_GAP = 8;  // core cycles between drop-event pulses
  localparam int unsigned DMA_EVT_GAP_W = 3;

  // Bus-side buffer per ring: two largest bursts where the staging allows it.
  function automatic int unsigned buf_beats(int unsigned stage_beats);
    return (stage_beats < 2 * DMA_MAX_BURST) ? stage_beats : 2 * DMA_MAX_BURST;
  endfunction

  // RAM depth of a beat store of `words` words: the RAM wrapper keeps arrays of at most
  // RAM_FLOP_MAX_BITS bits in flops (acg_ram_1r1w), so a smaller store gets the smallest
  // power-of-two multiple of its depth above that size and is mapped onto a RAM macro; the
  // words past its own depth are never addressed.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  function automatic int unsigned ram_words(int unsigned words, int unsigned width);
    int unsigned n;
    n = words;
    while ((n * width) <= RAM_FLOP_MAX_BITS) begin
      n = 2 * n;
    end
    return n;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Types
  // ------------------------------------------------------------------------------------------
  typedef logic [DMA_BIDX_W-1:0] dma_bidx_t;
  typedef logic [DMA_LEN_W-1:0] dma_len_t;

  // One staged beat.
  typedef struct packed {
    logic                           last;
    logic [acg_pkg::DMA_BEAT_W-1:0] data;
  } dma_beat_t;

  typedef enum logic [1:0] {
    RING_OFF   = 2'd0,
    RING_RUN   = 2'd1,
    RING_DRAIN = 2'd2,
    RING_STOP  = 2'd3
  } dma_ring_state_e;

  // Order FIFO entry: a burst whose AW is loaded and whose W data is pending.
  typedef struct packed {
    logic [acg_pkg::DMA_RING_W-1:0] ring;
    dma_len_t                       len;
  } dma_order_t;

  // Per-burst record-end information, captured as the burst's beats leave the buffer.
  typedef struct packed {
    dma_len_t             len;      // beats in the burst
    dma_len_t             rec_cnt;  // beats with last (records ending in the burst)
    logic                 has_end;  // rec_cnt != 0
    logic [DMA_POS_W-1:0] end_pos;  // position of the last record end in the burst
  } dma_bmeta_t;

  // Ring configuration from the registers. Pulses last one cycle.
  typedef struct packed {
    logic                  en;
    logic                  restart;       // pulse: CTRL.RESTART written with 1
    logic [DMA_BASE_W-1:0] base;          // BASE[39:12]
    dma_bidx_t             mask;          // beat-index mask, SIZE / 16 - 1
    dma_bidx_t             rd_idx;        // host read index, beats, masked
    dma_len_t              burst_len;     // 1 .. 16
    logic [DMA_BTMO_W-1:0] burst_tmo;
    logic [DMA_ICNT_W-1:0] irq_count;
    logic [DMA_ITMO_W-1:0] irq_tmo;
    logic                  wr_idx_we;     // pulse: WR_IDX written in state OFF
    dma_bidx_t             wr_idx_wdata;  // masked
  } dma_ring_cfg_t;

  // Ring status to the registers.
  typedef struct packed {
    dma_ring_state_e                state;
    logic                           busy;
    logic                           err_valid;
    logic [DMA_OUT_W-1:0]           outstanding;
    dma_bidx_t                      wr_idx;
    logic [acg_pkg::AXI_ADDR_W-1:0] err_addr;
    logic [1:0]                     err_resp;
    logic [DMA_DROP_W-1:0]          drop_stage;
    logic [DMA_DROP_W-1:0]          drop_ring;
    logic [DMA_COMMIT_W-1:0]        commit;
    // Interrupt-coalescing timer running (PEND != 0 with IRQ_TMO != 0): a threshold event
    // may still come without a new commit, so the DMA's clock must keep running
    logic                           irq_wait;
  } dma_ring_stat_t;

  // ------------------------------------------------------------------------------------------
  // Register offsets (bytes, relative to the DMA base)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned DMA_REG_SPAN_W = 12;  // 4 KiB range
  localparam logic [11:0] DMA_REG_INFO = 12'h000;  // global block: INFO, then STATUS
  localparam logic [11:0] DMA_REG_RING0 = 12'h100;  // ring r at 0x100 + 0x40 * r
  // Word index inside a ring block (offset / 4)
  localparam logic [3:0] DMA_RREG_CTRL = 4'h0;
  localparam logic [3:0] DMA_RREG_STATUS = 4'h1;
  localparam logic [3:0] DMA_RREG_BASE_LO = 4'h2;
  localparam logic [3:0] DMA_RREG_BASE_HI = 4'h3;
  localparam logic [3:0] DMA_RREG_SIZE = 4'h4;
  localparam logic [3:0] DMA_RREG_WR_IDX = 4'h5;
  localparam logic [3:0] DMA_RREG_RD_IDX = 4'h6;
  localparam logic [3:0] DMA_RREG_BURST = 4'h7;
  localparam logic [3:0] DMA_RREG_IRQ_COUNT = 4'h8;
  localparam logic [3:0] DMA_RREG_IRQ_TMO = 4'h9;
  localparam logic [3:0] DMA_RREG_ERR_LO = 4'hA;
  localparam logic [3:0] DMA_RREG_ERR_HI = 4'hB;
  localparam logic [3:0] DMA_RREG_DROP = 4'hC;
  localparam logic [3:0] DMA_RREG_COMMIT = 4'hD;

  // Reset values
  localparam logic [DMA_SIZE_W-1:0] DMA_SIZE_RST = 5'd12;
  localparam dma_len_t DMA_BURST_LEN_RST = 5'd16;
  localparam logic [DMA_BTMO_W-1:0] DMA_BURST_TMO_RST = 16'd256;
  localparam logic [DMA_ICNT_W-1:0] DMA_IRQ_COUNT_RST = 16'd1;

  // ------------------------------------------------------------------------------------------
  // Gray code of the staging drop counters (crossed with two-flop synchronizers)
  // ------------------------------------------------------------------------------------------
  function automatic logic [DMA_DROP_W-1:0] bin2gray(logic [DMA_DROP_W-1:0] b);
    return b ^ (b >> 1);
  endfunction

  function automatic logic [DMA_DROP_W-1:0] gray2bin(logic [DMA_DROP_W-1:0] g);
    logic [DMA_DROP_W-1:0] b;
    b[DMA_DROP_W-1] = g[DMA_DROP_W-1];
    for (int i = int'(DMA_DROP_W) - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

endpackage
