// acg_acq_post: post-integrator and pass search of the acquisition engine.
// Function: acg_acq_pi (coherent and non-coherent integration of the datapath's rotated
//   partial correlations into the pass buffers, formats chapter, section Acquisition engine)
//   and acg_acq_peak (search of a pass buffer: top-eight lists per bin, section and job, noise
//   sum and count over the valid cells, verification candidates, correlation-map records).
//   With split_pbuf the search of one pass buffer runs while the other one computes;
//   otherwise the two share every bank and the control keeps searches and computations
//   apart. SAT and NC_SAT collect the flags of every pass searched since the last search with
//   first = 1.
// Latency: pi_done_o 7 cycles after the pass's last beat; srch_done_o N + 8 B + 8 S + 7
//   cycles after the cycle that accepts the search (S N B + 8 B + 8 S + 7 with the map dump,
//   8 to verify).
// Handshakes: pi_i valid only (N consecutive beats a block, phase j in a cycle of parity
//   j mod 2); srch_valid_i / srch_ready_o (ready while idle); srch_done_o and pi_done_o one
//   cycle; map_o valid only, a record's beats back to back; abort_i stops a search.
module acg_acq_post #(
    parameter  acg_pkg::acg_cfg_t CFG = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       S   = CFG.acq_sections,
    localparam int unsigned       B   = CFG.acq_bins,
    localparam int unsigned       R_W = acg_acq_pkg::R_W
) (
    // Clock and reset
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    // Post-integrator stream from the datapath ([s][b][0] I, [1] Q)
    input  acg_acq_pkg::acg_acq_pi_t                                               pi_i,
    input  logic signed                [               S-1:0][B-1:0][1:0][R_W-1:0] pi_r_i,
    output logic                                                                   pi_done_o,
    // Search command and completion
    input  logic                                                                   srch_valid_i,
    output logic                                                                   srch_ready_o,
    input  acg_acq_pkg::acg_acq_srch_t                                             srch_i,
    output logic                                                                   srch_done_o,
    // Job results after the last search
    output acg_pkg::acg_acq_peak_t     [acg_pkg::ACQ_TOP-1:0]                      list_o,
    output logic                       [                63:0]                      sum_o,
    output logic                       [                31:0]                      cnt_o,
    output acg_pkg::acg_acq_peak_t                                                 vbest_o,
    output logic                                                                   sat_o,
    output logic                                                                   nc_sat_o,
    // Correlation-map dump records (DMA ring 2)
    output acg_pkg::acg_rec_beat_t                                                 map_o,
    // Abort of a running search
    input  logic                                                                   abort_i
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned J_W = $clog2(CFG.acq_taps);

  if (!cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_post: invalid configuration");
  end

  logic                              rd_act;
  logic                              rd;
  logic                              rd_pbuf;
  logic [J_W-1:0]                    rd_j;
  logic [  S-1:0][B-1:0][CELL_W-1:0] rd_word;
  logic [    1:0]                    pb_sat;
  logic [    1:0]                    pb_nc_sat;

  acg_acq_pi #(
      .CFG(CFG)
  ) u_pi (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pi_i       (pi_i),
      .pi_r_i     (pi_r_i),
      .pi_done_o  (pi_done_o),
      .sat_o      (pb_sat),
      .nc_sat_o   (pb_nc_sat),
      .srch_act_i (rd_act),
      .srch_rd_i  (rd),
      .srch_pbuf_i(rd_pbuf),
      .srch_j_i   (rd_j),
      .srch_word_o(rd_word)
  );

  acg_acq_peak #(
      .CFG(CFG)
  ) u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srch_valid_i(srch_valid_i),
      .srch_ready_o(srch_ready_o),
      .srch_i      (srch_i),
      .srch_done_o (srch_done_o),
      .abort_i     (abort_i),
      .rd_act_o    (rd_act),
      .rd_o        (rd),
      .rd_pbuf_o   (rd_pbuf),
      .rd_j_o      (rd_j),
      .rd_word_i   (rd_word),
      .pb_sat_i    (pb_sat),
      .pb_nc_sat_i (pb_nc_sat),
      .list_o      (list_o),
      .sum_o       (sum_o),
      .cnt_o       (cnt_o),
      .vbest_o     (vbest_o),
      .sat_o       (sat_o),
      .nc_sat_o    (nc_sat_o),
      .map_o       (map_o)
  );

  // Assertions
`ifndef SYNTHESIS
  // A search command for a pass buffer waits for that buffer's pass to be written: busy from
  // the pass's first beat to pi_done_o of its last beat (a command in the cycle of pi_done_o
  // is in time) (passes are longer than the write
  // latency, so the last beat's buffer is known at pi_done_o).
  localparam int unsigned N = CFG.acq_taps;
  logic [1:0] pb_busy_q;
  logic       last_pbuf_q;
  logic       beat_first;
  logic       beat_last;

  assign beat_first = pi_i.valid && pi_i.nc_first && pi_i.coh_first && (pi_i.j == '0);
  assign beat_last  = pi_i.valid && pi_i.nc_last && pi_i.coh_last && (32'(pi_i.j) == (N - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pbuf_q <= 1'b0;
    end else if (beat_last) begin
      last_pbuf_q <= pi_i.pbuf;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_busy_q <= '0;
    end else begin
      if (pi_done_o) begin
        pb_busy_q[last_pbuf_q] <= 1'b0;
      end
      if (beat_first) begin
        pb_busy_q[pi_i.pbuf] <= 1'b1;
      end
    end
  end

  a_srch_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (srch_valid_i && srch_ready_o) |->
      (!pb_busy_q[srch_i.pbuf] || (pi_done_o && (last_pbuf_q == srch_i.pbuf))))
  else $error("acg_acq_post: search of a pass buffer whose pass is still computing");
`endif

endmodule
