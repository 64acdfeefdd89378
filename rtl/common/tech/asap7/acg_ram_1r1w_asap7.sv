// acg_ram_1r1w_asap7: WORDS x WIDTH one-read one-write RAM built from ASAP7 fakeregfile
//   macros.
// Function: the shape from acg_asap7_pkg::rf_choose is tiled as BANKS depth banks by SLICES
//   width slices (the last slice padded, its unused mask bits low). A write enables only the
//   bank of wr_addr_i, a read only the bank of rd_addr_i; both run in the same cycle.
//   acg_ram_asap7_rd selects the read bank's outputs in the next cycle and holds the last
//   read word for the cycles in which the macros drive undefined data (no read).
// Latency: read data one cycle after rd_en_i, held until the next read (as the behavioral
//   model in acg_ram_1r1w). Reading the address written in the same cycle is not allowed.
// Handshakes: none (always ready).
module acg_ram_1r1w_asap7 #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // Clock
    input  logic              clk_i,
    // Write port
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    // Read port, data one cycle after rd_en_i
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  localparam int unsigned SHAPE = acg_asap7_pkg::rf_choose(WORDS, WIDTH);
  localparam int unsigned M_WORDS = acg_asap7_pkg::RF[SHAPE].words;
  localparam int unsigned M_BITS = acg_asap7_pkg::RF[SHAPE].bits;
  localparam int unsigned M_ADDR_W = $clog2(M_WORDS);
  localparam int unsigned BANKS = acg_asap7_pkg::ceil_div(WORDS, M_WORDS);
  localparam int unsigned SLICES = acg_asap7_pkg::ceil_div(WIDTH, M_BITS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PAD_W = SLICES * M_BITS;

  typedef logic [PAD_W-1:0] word_t;

  logic  [  BANK_W-1:0] wr_bank;
  logic  [  BANK_W-1:0] rd_bank;
  logic  [M_ADDR_W-1:0] wr_m_addr;
  logic  [M_ADDR_W-1:0] rd_m_addr;
  word_t                wdata_pad;
  word_t                wmask_pad;
  word_t                bank_rdata[BANKS];

  if (BANKS > 1) begin : g_banked
    assign wr_bank   = wr_addr_i[ADDR_W-1:M_ADDR_W];
    assign rd_bank   = rd_addr_i[ADDR_W-1:M_ADDR_W];
    assign wr_m_addr = wr_addr_i[M_ADDR_W-1:0];
    assign rd_m_addr = rd_addr_i[M_ADDR_W-1:0];
  end else begin : g_single
    assign wr_bank   = '0;
    assign rd_bank   = '0;
    assign wr_m_addr = M_ADDR_W'(wr_addr_i);
    assign rd_m_addr = M_ADDR_W'(rd_addr_i);
  end

  assign wdata_pad = word_t'(wr_data_i);
  assign wmask_pad = word_t'({WIDTH{1'b1}});

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_wen;
    logic bank_ren;

    assign bank_wen = wr_en_i & (wr_bank == BANK_W'(b));
    assign bank_ren = rd_en_i & (rd_bank == BANK_W'(b));

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      acg_ram_1r1w_asap7_tile #(
          .SHAPE(SHAPE)
      ) u_tile (
          .clk_i    (clk_i),
          .wr_en_i  (bank_wen),
          .wr_addr_i(wr_m_addr),
          .wr_data_i(wdata_pad[s*M_BITS+:M_BITS]),
          .wr_mask_i(wmask_pad[s*M_BITS+:M_BITS]),
          .rd_en_i  (bank_ren),
          .rd_addr_i(rd_m_addr),
          .rd_data_o(bank_rdata[b][s*M_BITS+:M_BITS])
      );
    end
  end

  // Read bank select and read hold
  acg_ram_asap7_rd #(
      .BANKS(BANKS),
      .PAD_W(PAD_W),
      .WIDTH(WIDTH)
  ) u_rd (
      .clk_i       (clk_i),
      .rd_i        (rd_en_i),
      .rd_bank_i   (rd_bank),
      .bank_rdata_i(bank_rdata),
      .rd_data_o   (rd_data_o)
  );

  // Assertions
`ifndef SYNTHESIS
  if (BANKS > 1) begin : g_assert_bank
    a_wr_bank_range :
    assert property (@(posedge clk_i) wr_en_i |-> (32'(wr_bank) < BANKS))
    else $error("acg_ram_1r1w_asap7: write bank beyond BANKS");

    // The read bank range is checked in acg_ram_asap7_rd.
  end
`endif

endmodule
