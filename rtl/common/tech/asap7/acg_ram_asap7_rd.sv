// acg_ram_asap7_rd: read-side bank select and read hold of the ASAP7 RAM mappings
//   (acg_ram_sp_asap7, acg_ram_1r1w_asap7).
// Function: the bank index of a read is registered with the read and selects that bank's
//   macro outputs in the next cycle. The macros drive undefined data in cycles that follow no
//   read (a write or an idle cycle), so a hold register keeps the last word read: rd_data_o
//   is the selected macro output in the cycle after a read and the hold register otherwise.
//   The padding bits of the last width slice are dropped.
// Latency: rd_data_o one cycle after rd_i, held until the next read.
// Handshakes: none.
module acg_ram_asap7_rd #(
    parameter  int unsigned BANKS  = 1,
    parameter  int unsigned PAD_W  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    // Clock
    input  logic              clk_i,
    // Read request of this cycle and its bank
    input  logic              rd_i,
    input  logic [BANK_W-1:0] rd_bank_i,
    // Macro outputs per bank (valid in the cycle after a read of that bank)
    input  logic [ PAD_W-1:0] bank_rdata_i[BANKS],
    // Read data
    output logic [ WIDTH-1:0] rd_data_o
);

  if (PAD_W < WIDTH) begin : g_param_check
    $error("acg_ram_asap7_rd: PAD_W below WIDTH");
  end

  logic [BANK_W-1:0] rd_bank_q;
  logic              rd_fire_q;
  logic [ PAD_W-1:0] sel_rdata;
  logic [ WIDTH-1:0] hold_q;

  // Read tracking: loaded every cycle, no reset needed; rd_data_o is undefined until the
  // first read.
  always_ff @(posedge clk_i) begin
    rd_fire_q <= rd_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_bank_q <= rd_bank_i;
    end
  end

  assign sel_rdata = bank_rdata_i[rd_bank_q];

  // The padding bits of the last slice are never read.
  if (PAD_W > WIDTH) begin : g_pad_unused
    logic [PAD_W-WIDTH-1:0] unused_rdata_pad;
    assign unused_rdata_pad = sel_rdata[PAD_W-1:WIDTH];
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire_q) begin
      hold_q <= sel_rdata[WIDTH-1:0];
    end
  end

  assign rd_data_o = rd_fire_q ? sel_rdata[WIDTH-1:0] : hold_q;

  // Assertions
`ifndef SYNTHESIS
  if (BANKS > 1) begin : g_assert_bank
    a_rd_bank_range :
    assert property (@(posedge clk_i) rd_i |-> (32'(rd_bank_i) < BANKS))
    else $error("acg_ram_asap7_rd: read bank beyond BANKS");
  end
`endif

endmodule
