// acg_fml_reset_first: formal harness cell shared by the proofs of dv/formal.
// Function: assumes rst_ni low in the first step of clk_i (the solver's initial state of the
//   step flop), free after it, so that every proof starts from reset.
// Latency: none (harness).
// Handshakes: none.
module acg_fml_reset_first (
    // Clock and the reset it constrains
    input logic clk_i,
    input logic rst_ni
);

  // Formal only: the first step is in reset (the solver's initial state of this flop).
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

endmodule
