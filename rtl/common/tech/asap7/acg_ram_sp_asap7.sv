// acg_ram_sp_asap7: WORDS x WIDTH single-port RAM built from ASAP7 single-port macros
//   (fakeram7_*, fakeram_*).
// Function: the shape from acg_asap7_pkg::sp_choose is tiled as BANKS depth banks (upper
//   address bits select the bank; only that bank is enabled) by SLICES width slices (the
//   last slice padded). acg_ram_asap7_rd selects the read bank's outputs in the cycle after
//   a read and holds the last read word otherwise (the macros drive undefined data in cycles
//   after a write or an idle cycle).
// Latency: read data one cycle after the read request, held until the next read (as the
//   behavioral model in acg_ram_sp).
// Handshakes: none (always ready).
module acg_ram_sp_asap7 #(
    parameter  int unsigned WORDS  = 2048,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    // Clock
    input  logic              clk_i,
    // Access request: write when we_i, else read
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    // Read data, one cycle after the read request
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned SHAPE = acg_asap7_pkg::sp_choose(WORDS, WIDTH);
  localparam int unsigned M_WORDS = acg_asap7_pkg::SP[SHAPE].words;
  localparam int unsigned M_BITS = acg_asap7_pkg::SP[SHAPE].bits;
  localparam int unsigned M_ADDR_W = $clog2(M_WORDS);
  localparam int unsigned BANKS = acg_asap7_pkg::ceil_div(WORDS, M_WORDS);
  localparam int unsigned SLICES = acg_asap7_pkg::ceil_div(WIDTH, M_BITS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PAD_W = SLICES * M_BITS;

  typedef logic [PAD_W-1:0] word_t;

  logic  [  BANK_W-1:0] bank;
  logic  [M_ADDR_W-1:0] m_addr;
  word_t                wdata_pad;
  word_t                bank_rdata[BANKS];

  if (BANKS > 1) begin : g_banked
    assign bank   = addr_i[ADDR_W-1:M_ADDR_W];
    assign m_addr = addr_i[M_ADDR_W-1:0];
  end else begin : g_single
    assign bank   = '0;
    assign m_addr = M_ADDR_W'(addr_i);
  end

  assign wdata_pad = word_t'(wdata_i);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_ce;

    assign bank_ce = req_i & (bank == BANK_W'(b));

    for (genvar s = 0; s < SLICES; s++) begin : g_slice
      acg_ram_sp_asap7_tile #(
          .SHAPE(SHAPE)
      ) u_tile (
          .clk_i  (clk_i),
          .ce_i   (bank_ce),
          .we_i   (we_i),
          .addr_i (m_addr),
          .wdata_i(wdata_pad[s*M_BITS+:M_BITS]),
          .rdata_o(bank_rdata[b][s*M_BITS+:M_BITS])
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
      .rd_i        (req_i & ~we_i),
      .rd_bank_i   (bank),
      .bank_rdata_i(bank_rdata),
      .rd_data_o   (rdata_o)
  );

  // Assertions
`ifndef SYNTHESIS
  if (BANKS > 1) begin : g_assert_bank
    a_bank_range :
    assert property (@(posedge clk_i) req_i |-> (32'(bank) < BANKS))
    else $error("acg_ram_sp_asap7: bank beyond BANKS");
  end
`endif

endmodule
