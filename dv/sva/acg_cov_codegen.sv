// acg_cov_codegen: per-element bins of the code generator's cover points (test plan, code
//   generator chapter), bound into acg_codegen by the bind statement below; coverage builds
//   only. The RTL writes cp_epoch_rollover_pos and cp_spacing as cover properties in
//   generate loops, whose elements the coverage data merges into one point; these bins
//   count each element.
// Function: cp_epoch_rollover_pos bin e<k>: a boundary word whose last epoch sample is at
//   position k (k + 1 samples of the word in the epoch); cp_spacing bin e<s>: a word
//   correlated at delay-line spacing s.
// Latency: none (observer).
// Handshakes: none.
module acg_cov_codegen (
    // Core clock and reset
    input logic       clk_i,
    input logic       rst_ni,
    // Stage-1 word
    input logic       valid_i,
    input logic       bnd_i,
    input logic [3:0] m_i,
    input logic [2:0] spacing_i
);

  covergroup cg_codegen_word @(posedge clk_i);
    option.per_instance = 0;
    cp_epoch_rollover_pos: coverpoint m_i iff (rst_ni && valid_i && bnd_i) {
      bins e0 = {1};
      bins e1 = {2};
      bins e2 = {3};
      bins e3 = {4};
      bins e4 = {5};
      bins e5 = {6};
      bins e6 = {7};
      bins e7 = {8};
    }
    cp_spacing: coverpoint spacing_i iff (rst_ni && valid_i) {
      bins e0 = {0}; bins e1 = {1}; bins e2 = {2}; bins e3 = {3}; bins e4 = {4};
    }
  endgroup

  cg_codegen_word cg_codegen_word_i = new();

endmodule

bind acg_codegen acg_cov_codegen u_cov_codegen (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (c1_valid_q),
    .bnd_i    (c1_bnd_q),
    .m_i      (4'(c1_m_q)),
    .spacing_i(c1_spacing)
);
