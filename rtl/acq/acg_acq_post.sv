// acg_acq_post: post-integrator, pass search and map dump of the acquisition engine.
// Function: acg_acq_pi (coherent and non-coherent integration of the datapath's rotated
//   partial correlations into the pass buffers, formats chapter, section Acquisition engine),
//   acg_acq_peak (search of a pass buffer: top-eight lists per bin, section and job, noise
//   sum and count over the valid cells, verification candidates) and acg_acq_dump (the
//   correlation-map records of a search pass with MAP_DUMP, read from the pass buffer after
//   its search has taken it; the search has the read port first). With split_pbuf the search
//   or the dump of one pass buffer runs while the other one computes; otherwise the two
//   share every bank and the control keeps searches and dumps apart from computations. SAT
//   and NC_SAT collect the flags of every pass searched since the last search with first = 1.
// Latency: pi_done_o 7 cycles after the pass's last beat; srch_done_o at least 2 N + S + 7
//   cycles after the cycle that accepts a search pass (two cycles a step, then drain and
//   fold; more with candidates, see acg_acq_peak), 8 to verify; a dump S (N / 4) (1 + B)
//   cycles plus the cycles the searches hold the read port.
// Handshakes: pi_i valid only (N consecutive beats a block, phase j in a cycle of parity
//   j mod 2); srch_valid_i / srch_ready_o (ready while the search is idle and, for a search
//   with MAP_DUMP, no dump runs); srch_done_o, pi_done_o and dump_done_o one cycle; map_o
//   valid only, a record's beats back to back; abort_i stops a search (not a dump).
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
    output logic                       [                 3:0]                      peaks_o,
    output acg_pkg::acg_acq_peak_t     [               S-1:0]                      gbest_o,
    output acg_pkg::acg_acq_peak_t                                                 best_o,
    output logic                       [                31:0]                      stall_o,
    output logic                       [                63:0]                      sum_o,
    output logic                       [                31:0]                      cnt_o,
    output acg_pkg::acg_acq_peak_t                                                 vbest_o,
    output logic                                                                   sat_o,
    output logic                                                                   nc_sat_o,
    // Correlation-map dump records (DMA ring 2) and the dump's state
    output acg_pkg::acg_rec_beat_t                                                 map_o,
    output logic                                                                   dump_busy_o,
    output logic                                                                   dump_pbuf_o,
    output logic                                                                   dump_done_o,
    output logic                       [                 7:0]                      dump_job_o,
    output logic                       [                 7:0]                      dump_pass_o,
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
  logic                              pk_act;
  logic                              pk_rd;
  logic                              pk_pbuf;
  logic [J_W-1:0]                    pk_j;
  logic                              pk_sel;
  logic                              pk_ready;
  logic                              dp_act;
  logic                              dp_rd;
  logic                              dp_pbuf;
  logic [J_W-1:0]                    dp_j;
  logic                              sel_pbuf;  // bank shown on the read data
  logic                              sel_par;
  logic                              dp_show_q;  // the dump's read data is due
  logic                              dp_sel_pbuf_q;
  logic                              dp_sel_par_q;
  logic                              dump_cmd;
  logic                              dump_srch;  // the offered search has a map dump
  logic [  S-1:0][B-1:0][CELL_W-1:0] rd_word;
  logic [    1:0]                    pb_sat;
  logic [    1:0]                    pb_nc_sat;

  acg_acq_pi #(
      .CFG(CFG)
  ) u_pi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pi_i           (pi_i),
      .pi_r_i         (pi_r_i),
      .pi_done_o      (pi_done_o),
      .sat_o          (pb_sat),
      .nc_sat_o       (pb_nc_sat),
      .srch_act_i     (rd_act),
      .srch_rd_i      (rd),
      .srch_pbuf_i    (rd_pbuf),
      .srch_j_i       (rd_j),
      .srch_sel_pbuf_i(sel_pbuf),
      .srch_sel_par_i (sel_par),
      .srch_word_o    (rd_word)
  );

  // The search scans a pass buffer at its full rate (all sections at once); the map dump is
  // the dump unit's (the search ignores MAP_DUMP). A search with MAP_DUMP waits while a dump
  // runs (one dump at a time); any other search may run during a dump, which then pauses.

  assign dump_srch    = srch_i.map_dump && !srch_i.verify;
  assign srch_ready_o = pk_ready && !(dump_srch && dump_busy_o);
  assign dump_cmd     = srch_valid_i && srch_ready_o && !abort_i && dump_srch;

  acg_acq_peak #(
      .CFG(CFG)
  ) u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .srch_valid_i(srch_valid_i && srch_ready_o),
      .srch_ready_o(pk_ready),
      .srch_i      (srch_i),
      .srch_done_o (srch_done_o),
      .abort_i     (abort_i),
      .rd_act_o    (pk_act),
      .rd_o        (pk_rd),
      .rd_pbuf_o   (pk_pbuf),
      .rd_j_o      (pk_j),
      .rd_sel_o    (pk_sel),
      .rd_word_i   (rd_word),
      .pb_sat_i    (pb_sat),
      .pb_nc_sat_i (pb_nc_sat),
      .list_o      (list_o),
      .peaks_o     (peaks_o),
      .gbest_o     (gbest_o),
      .best_o      (best_o),
      .stall_o     (stall_o),
      .sum_o       (sum_o),
      .cnt_o       (cnt_o),
      .vbest_o     (vbest_o),
      .sat_o       (sat_o),
      .nc_sat_o    (nc_sat_o)
  );

  acg_acq_dump #(
      .CFG(CFG)
  ) u_dump (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(dump_cmd),
      .cmd_i      (srch_i),
      .busy_o     (dump_busy_o),
      .pbuf_o     (dump_pbuf_o),
      .active_o   (dp_act),
      .done_o     (dump_done_o),
      .done_job_o (dump_job_o),
      .done_pass_o(dump_pass_o),
      .hold_i     (pk_act),
      .rd_o       (dp_rd),
      .rd_pbuf_o  (dp_pbuf),
      .rd_j_o     (dp_j),
      .rd_word_i  (rd_word),
      .map_o      (map_o)
  );

  // Read port of the pass buffers: the search while it is active, else the dump. The dump
  // reads only while the search is inactive, and the search's read data is taken while it is
  // still active, so neither replaces the other's held read data. Every request is a
  // register or a decode of registers: the search's rd_o and rd_j_o are registers (it reads
  // one word ahead), the dump's request a compare of its cycle counter and the search's state.
  assign rd_act  = pk_act || dp_act;
  assign rd      = pk_act ? pk_rd : dp_rd;
  assign rd_pbuf = pk_act ? pk_pbuf : dp_pbuf;
  assign rd_j    = pk_act ? pk_j : dp_j;

  // Bank shown on the read data: the dump's in the cycle after its read (the search is at
  // most preparing then, with no word of its own shown), else the search's presented word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_show_q <= 1'b0;
    end else begin
      dp_show_q <= !pk_act && dp_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!pk_act && dp_rd) begin
      dp_sel_pbuf_q <= dp_pbuf;
      dp_sel_par_q  <= dp_j[0];
    end
  end

  assign sel_pbuf = dp_show_q ? dp_sel_pbuf_q : pk_pbuf;
  assign sel_par  = dp_show_q ? dp_sel_par_q : pk_sel;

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

  // No beat of the pass buffer being dumped enters the post-integrator (any beat with shared
  // banks): the control issues no pass into it until the dump's last read.
  if (split_pbuf(CFG)) begin : g_dump_chk_split
    a_dump_vs_compute :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dump_busy_o && pi_i.valid) |-> (pi_i.pbuf != dump_pbuf_o))
    else $error("acg_acq_post: a computation into the pass buffer being dumped");
  end else begin : g_dump_chk_shared
    a_dump_vs_compute :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(dump_busy_o && pi_i.valid))
    else $error("acg_acq_post: a computation while a dump reads the shared banks");
  end

  // The search reads nothing in the cycle in which the dump's read data is shown.
  a_dump_show_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_show_q |-> !(pk_act && pk_rd))
  else $error("acg_acq_post: a search read in the cycle of the dump's read data");

  a_srch_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (srch_valid_i && srch_ready_o) |->
      (!pb_busy_q[srch_i.pbuf] || (pi_done_o && (last_pbuf_q == srch_i.pbuf))))
  else $error("acg_acq_post: search of a pass buffer whose pass is still computing");
`endif

endmodule
