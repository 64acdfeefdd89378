// fakeram_32x46: simulation model of the ASAP7 fakeram_32x46 macro (32 words x 46 bits,
//   single port, no write mask), with the macro's pin names.
// Function and latency: as acg_asap7_sram_model (read data one cycle after the read,
//   undefined after a write or an idle cycle). Simulation only, with ACG_ASAP7.
// Handshakes: none.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  acg_asap7_sram_model #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
