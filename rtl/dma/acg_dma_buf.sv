// acg_dma_buf: beat data of the four rings' bus-side buffers in one RAM.
// Function: one acg_ram_1r1w of RINGS x BUF_BEATS words of beat data, partitioned by ring
//   (word address {ring, beat position}); each ring keeps its own pointers, count and last
//   flags (acg_dma_ring). The rings' pushes share the write port through a round-robin
//   arbiter; the W engine's pops (one ring at most a cycle) use the read port.
// Latency: a granted push is written at the edge that ends its cycle; read data one cycle
//   after the pop, held until the next pop.
// Handshakes: wr_req_i / wr_gnt_o per ring, grant in the same cycle, one-hot; a granted push
//   is always taken. rd_en_i is the W engine's one-hot pop.
module acg_dma_buf #(
    parameter  acg_pkg::acg_cfg_t CFG        = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       BUF_ADDR_W = $clog2(acg_dma_pkg::buf_beats(CFG.dma_stage_beats))
) (
    // Clock and reset (bus domain)
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Pushes from the ring entries
    input  logic [ acg_pkg::DMA_RINGS-1:0]                          wr_req_i,
    output logic [ acg_pkg::DMA_RINGS-1:0]                          wr_gnt_o,
    input  logic [ acg_pkg::DMA_RINGS-1:0][         BUF_ADDR_W-1:0] wr_ptr_i,
    input  logic [ acg_pkg::DMA_RINGS-1:0][acg_pkg::DMA_BEAT_W-1:0] wr_data_i,
    // Pops of the W engine and the rings' read positions
    input  logic [ acg_pkg::DMA_RINGS-1:0]                          rd_en_i,
    input  logic [ acg_pkg::DMA_RINGS-1:0][         BUF_ADDR_W-1:0] rd_ptr_i,
    output logic [acg_pkg::DMA_BEAT_W-1:0]                          rd_data_o
);

  localparam int unsigned RINGS = acg_pkg::DMA_RINGS;
  localparam int unsigned RING_W = acg_pkg::DMA_RING_W;
  localparam int unsigned BUF_BEATS = acg_dma_pkg::buf_beats(CFG.dma_stage_beats);
  localparam int unsigned WORDS = RINGS * BUF_BEATS;
  localparam int unsigned ADDR_W = RING_W + BUF_ADDR_W;

  if (!acg_pkg::cfg_ok(CFG) || !acg_pkg::is_pow2(BUF_BEATS)) begin : g_cfg_check
    $error("acg_dma_buf: invalid configuration or bus-side buffer size");
  end

  logic [RING_W-1:0] wr_ring;
  logic [RING_W-1:0] rd_ring;
  logic              wr_en;
  logic              rd_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;

  // Every request is a push that goes ahead when granted, so a grant is always taken.
  acg_arb_rr #(
      .N(RINGS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req_i),
      .ack_i    (wr_en),
      .gnt_o    (wr_gnt_o),
      .gnt_idx_o(wr_ring)
  );

  assign wr_en   = (wr_req_i != '0);
  assign wr_addr = {wr_ring, wr_ptr_i[wr_ring]};

  always_comb begin
    rd_ring = '0;
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (rd_en_i[r]) begin
        rd_ring = RING_W'(r);
      end
    end
  end

  assign rd_en   = (rd_en_i != '0);
  assign rd_addr = {rd_ring, rd_ptr_i[rd_ring]};

  // A ring reads only beats already counted (pushed in an earlier cycle) and is written only
  // below its count limit, so its read and write positions are equal only when it is empty
  // (no read) or full (no write); other rings' words have other addresses.
  acg_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(acg_pkg::DMA_BEAT_W)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data_i[wr_ring]),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_o)
  );

  // Assertions
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wr_gnt_o))
  else $error("acg_dma_buf: write grant not one-hot");

  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_gnt_o & ~wr_req_i) == '0)
  else $error("acg_dma_buf: write grant without request");

  a_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_en_i))
  else $error("acg_dma_buf: reads of two rings in one cycle");
`endif

endmodule
