// acg_sched_bank: one bank of the channel scheduler's per-channel storage.
// Function: WORDS x WIDTH storage with one write port and one read port: an acg_ram_1r1w
//   whose depth is padded to the smallest power of two above 4,096 bits, so that the RAM
//   wrapper maps it onto a RAM macro instead of flops (the words above WORDS are never
//   addressed).
// Latency: read data one cycle after rd_en_i, held until the next read. Contents are
//   undefined until written.
// Handshakes: none. The caller never reads the address written in the same cycle.
module acg_sched_bank #(
    parameter  int unsigned WORDS  = 16,
    parameter  int unsigned WIDTH  = 48,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    // Clock
    input  logic              clk_i,
    // Write port
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    // Read port
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Arrays up to this size stay flops in the RAM wrapper.
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Smallest power of two of at least WORDS words and more than FLOP_MAX_BITS bits.
  function automatic int unsigned ram_words(int unsigned words, int unsigned width);
    int unsigned n;
    n = 2;
    while ((n < words) || ((n * width) <= FLOP_MAX_BITS)) begin
      n = n * 2;
    end
    return n;
  endfunction

  if ((WIDTH < 1) || (WORDS < 2)) begin : g_param_check
    $error("acg_sched_bank: WIDTH of at least 1 and WORDS of at least 2");
  end

  if (WORDS > 1) begin : g_ram
    localparam int unsigned RAM_WORDS = ram_words(WORDS, WIDTH);
    localparam int unsigned RAM_AW = $clog2(RAM_WORDS);

    acg_ram_1r1w #(
        .WORDS(RAM_WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(RAM_AW'(wr_addr_i)),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(RAM_AW'(rd_addr_i)),
        .rd_data_o(rd_data_o)
    );
  end

  // Assertions
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge clk_i) wr_en_i |-> (32'(wr_addr_i) < WORDS))
  else $error("acg_sched_bank: write address beyond WORDS");

  a_rd_addr_range :
  assert property (@(posedge clk_i) rd_en_i |-> (32'(rd_addr_i) < WORDS))
  else $error("acg_sched_bank: read address beyond WORDS");
`endif

endmodule
