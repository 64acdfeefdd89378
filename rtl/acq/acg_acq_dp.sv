// acg_acq_dp: datapath of the group-correlator acquisition engine.
// Function: runs one pass command: the reader (acg_acq_rd) reads and decimates the band's
//   samples into the double-buffered data block (acg_acq_blk); the S code feeders start at
//   the pass command, preload the code holding registers with N replica samples and then
//   shift once per computing cycle (acg_acq_code); S sections (acg_acq_sec) give one partial
//   correlation each a cycle and the bin bank (acg_acq_bin) rotates them for the B bins.
//   A block enters the sections only when it is full, the previous block is done, the code
//   registers are loaded and the free-running parity toggle is 0 in its first cycle. The
//   stream to the post-integrator carries j and the block's flags from the COH and NONCOH
//   counts (formats chapter, section Acquisition engine; unit chapter, internal interfaces).
// Latency: the first pi beat follows the feeders' start, the preload and the reader's fill;
//   pi_o is 4 cycles after the block's computing cycle (2 section stages, 2 rotation stages).
//   pass_done_o 1 cycle after the pass's last pi beat, with rd_end_o.
// Handshakes: pass_valid_i/pass_ready_o (ready only idle, with no feeder request open at
//   the code RAM); abort_i or an overrun word drops the pass, idle in the next cycle (an open
//   read stream is drained in the background and delays only the next pass's reading);
//   sample-buffer read port and code RAM client as in their units; pi_o valid only.
`ifndef ACG_CFG
`define ACG_CFG acg_pkg::ACG_CFG_MAIN
`endif
module acg_acq_dp #(
    parameter acg_pkg::acg_cfg_t CFG = `ACG_CFG,
    parameter type cmd_t = acg_pkg::acg_sbuf_cmd_t,
    parameter type data_t = acg_pkg::acg_sbuf_data_t,
    localparam int unsigned S = CFG.acq_sections,
    localparam int unsigned N = CFG.acq_taps,
    localparam int unsigned B = CFG.acq_bins,
    localparam int unsigned R_W = acg_acq_pkg::R_W,
    localparam int unsigned ADDR_W = $clog2(
        CFG.code_slots * CFG.code_chips / acg_codegen_pkg::MEM_WORD_W
    )
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Pass command and result
    input logic pass_valid_i,
    output logic pass_ready_o,
    input acg_acq_pkg::acg_acq_pass_t pass_i,
    input logic abort_i,
    output logic pass_done_o,
    output acg_acq_pkg::acg_acq_rd_end_t rd_end_o,
    output logic overrun_o,
    output logic wait_o,
    output logic blk_o,
    // Sample-buffer read port (acg_sbuf port num_lanes)
    output logic sb_cmd_valid_o,
    input logic sb_cmd_ready_i,
    output cmd_t sb_cmd_o,
    output logic sb_cmd_cancel_o,
    input logic sb_data_valid_i,
    output logic sb_data_ready_o,
    input data_t sb_data_i,
    // Code RAM client
    output logic mem_req_o,
    output logic [ADDR_W-1:0] mem_addr_o,
    input logic mem_gnt_i,
    input logic mem_rvalid_i,
    input logic [acg_codegen_pkg::MEM_WORD_W-1:0] mem_rdata_i,
    // Post-integrator stream
    output acg_acq_pkg::acg_acq_pi_t pi_o,
    output logic signed [S-1:0][B-1:0][1:0][R_W-1:0] pi_r_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  if (!acg_pkg::cfg_ok(
          CFG
      ) || (S > MAX_SEC) || (B > MAX_BINS) || (N > MAX_TAPS) || (N < 32) ||
          ((N % 2) != 0)) begin : g_cfg_check
    $error("acg_acq_dp: invalid configuration");
  end

  localparam int unsigned W = SMP_PER_WORD;
  localparam int unsigned CNT_W = $clog2(W + 1);
  localparam int unsigned J_W = $clog2(N);
  localparam int unsigned PRE_W = $clog2(N + 1);
  localparam int unsigned P_W = ZQ_W + $clog2(N);
  localparam int unsigned PI_LAT = 4;  // computing cycle to pi_o
  localparam int unsigned SEC_LAT = 2;  // computing cycle to the partial correlations

  typedef enum logic [1:0] {
    DP_IDLE = 2'd0,  // no pass
    DP_PRE  = 2'd1,  // feeders start, code registers preload
    DP_RUN  = 2'd2   // blocks
  } dp_e;

  // Reader fields of the pass, held for the pass.
  typedef struct packed {
    logic [PORT_ID_W-1:0] band;
    logic [SIDX_W-1:0]    start_sidx;
    logic [NCO_W-1:0]     res0;
    logic [NCO_W-1:0]     ds;
    logic [NCO_W-1:0]     fw;
    logic [NCO_W-1:0]     dop_step;
    logic [3:0]           rq_shift;
    logic [7:0]           coh;
    logic [15:0]          noncoh;
    logic                 pbuf;
  } pass_fields_t;

  dp_e                                       state_q;
  dp_e                                       state_d;
  logic                                      par_q;  // free-running parity toggle
  pass_fields_t                              pf_q;
  logic                                      accept;
  logic                                      rd_start_q;
  logic                                      drop;  // abort or overrun
  logic                                      code_ready;
  logic                                      code_busy;
  logic                                      code_shift;
  logic         [PRE_W-1:0]                  pre_q;  // preload shifts done
  logic                                      pre_shift;
  logic                                      done_q;

  logic         [    S-1:0][N-1:0]           code;
  logic                                      rd_valid;
  logic                                      rd_ready;
  logic         [CNT_W-1:0]                  rd_cnt;
  logic signed  [    W-1:0][  1:0][ZQ_W-1:0] rd_smp;
  logic                                      rd_bnd;
  logic         [NCO_W-1:0]                  rd_theta;
  logic                                      rd_ovr;
  logic                                      blk_start;
  logic                                      comp_valid;
  logic         [  J_W-1:0]                  comp_j;
  logic         [    N-1:0][  1:0][ZQ_W-1:0] blk;
  logic         [NCO_W-1:0]                  theta;
  logic signed  [    S-1:0][  1:0][ P_W-1:0] p;

  assign drop         = abort_i || rd_ovr;
  assign accept       = pass_valid_i && pass_ready_o;
  assign pass_ready_o = (state_q == DP_IDLE) && !code_busy;

  // ------------------------------------------------------------------------------------------
  // Pass sequence
  // ------------------------------------------------------------------------------------------
  assign pre_shift    = (state_q == DP_PRE) && code_ready && (pre_q != PRE_W'(N));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DP_IDLE: begin
        if (accept) begin
          state_d = DP_PRE;
        end
      end
      DP_PRE: begin
        if (pre_shift && (pre_q == PRE_W'(N - 1))) begin
          state_d = DP_RUN;
        end
      end
      DP_RUN: begin
        if (pi_o.valid && pi_o.coh_last && pi_o.nc_last && (pi_o.j == $bits(pi_o.j)'(N - 1))) begin
          state_d = DP_IDLE;
        end
      end
      default: state_d = DP_IDLE;
    endcase
    if (drop) begin
      state_d = DP_IDLE;
    end
  end

  // The reader's start is registered (one cycle after the acceptance): an abort in that
  // cycle meets the start in the reader, which then loads no pass (acg_acq_rd).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= DP_IDLE;
      par_q      <= 1'b0;
      rd_start_q <= 1'b0;
      pre_q      <= '0;
    end else begin
      state_q    <= state_d;
      par_q      <= !par_q;
      rd_start_q <= accept && !drop;
      if (accept) begin
        pre_q <= '0;
      end else if (pre_shift) begin
        pre_q <= pre_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      pf_q.band       <= pass_i.band;
      pf_q.start_sidx <= pass_i.start_sidx;
      pf_q.res0       <= pass_i.res0;
      pf_q.ds         <= pass_i.ds;
      pf_q.fw         <= pass_i.fw;
      pf_q.dop_step   <= pass_i.dop_step;
      pf_q.rq_shift   <= pass_i.rq_shift;
      pf_q.coh        <= pass_i.coh;
      pf_q.noncoh     <= pass_i.noncoh;
      pf_q.pbuf       <= pass_i.pbuf;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Reader and data block
  // ------------------------------------------------------------------------------------------
  acg_acq_rd #(
      .CFG   (CFG),
      .cmd_t (cmd_t),
      .data_t(data_t)
  ) u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (rd_start_q),
      .band_i         (pf_q.band),
      .sidx_i         (pf_q.start_sidx),
      .res0_i         (pf_q.res0),
      .ds_i           (pf_q.ds),
      .fw_i           (pf_q.fw),
      .dop_i          (pf_q.dop_step),
      .rq_shift_i     (pf_q.rq_shift),
      .coh_i          (pf_q.coh),
      .noncoh_i       (pf_q.noncoh),
      .abort_i        (abort_i),
      .sb_cmd_valid_o (sb_cmd_valid_o),
      .sb_cmd_ready_i (sb_cmd_ready_i),
      .sb_cmd_o       (sb_cmd_o),
      .sb_cmd_cancel_o(sb_cmd_cancel_o),
      .sb_data_valid_i(sb_data_valid_i),
      .sb_data_ready_o(sb_data_ready_o),
      .sb_data_i      (sb_data_i),
      .out_valid_o    (rd_valid),
      .out_ready_i    (rd_ready),
      .out_cnt_o      (rd_cnt),
      .out_smp_o      (rd_smp),
      .out_bnd_o      (rd_bnd),
      .out_theta_o    (rd_theta),
      .end_o          (rd_end_o),
      .ovr_o          (rd_ovr),
      .wait_o         (wait_o)
  );

  acg_acq_blk #(
      .CFG(CFG)
  ) u_blk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (accept || drop),
      .in_valid_i  (rd_valid),
      .in_ready_o  (rd_ready),
      .in_cnt_i    (rd_cnt),
      .in_smp_i    (rd_smp),
      .in_bnd_i    (rd_bnd),
      .in_theta_i  (rd_theta),
      .go_i        (state_q == DP_RUN),
      .par_i       (par_q),
      .start_o     (blk_start),
      .comp_valid_o(comp_valid),
      .comp_j_o    (comp_j),
      .blk_o       (blk),
      .theta_o     (theta)
  );

  assign overrun_o  = rd_ovr;
  assign blk_o      = comp_valid && (comp_j == '0);

  // ------------------------------------------------------------------------------------------
  // Code feeders and holding registers
  // ------------------------------------------------------------------------------------------
  assign code_shift = pre_shift || comp_valid;

  acg_acq_code #(
      .CFG(CFG)
  ) u_code (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_valid_i(accept),
      .init_i      (pass_i.feed[S-1:0]),
      .sec_i       (pass_i.sec),
      .ready_o     (code_ready),
      .shift_i     (code_shift),
      .code_o      (code),
      .mem_busy_o  (code_busy),
      .mem_req_o   (mem_req_o),
      .mem_addr_o  (mem_addr_o),
      .mem_gnt_i   (mem_gnt_i),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rdata_i (mem_rdata_i)
  );

  if (S < MAX_SEC) begin : g_unused_feed
    logic unused_feed;
    assign unused_feed = ^pass_i.feed[MAX_SEC-1:S];
  end

  // ------------------------------------------------------------------------------------------
  // Sections and bins
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < S; s++) begin : g_sec
    acg_acq_sec #(
        .CFG(CFG)
    ) u_sec (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(comp_valid),
        .blk_i  (blk),
        .code_i (code[s]),
        .p_o    (p[s])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Block flags and the stream control, delayed with the data
  // ------------------------------------------------------------------------------------------
  logic        [       7:0] bi_q;  // block within the coherent interval
  logic        [      15:0] ii_q;  // coherent interval within the pass
  logic        [       3:0] flg_q;  // coh_first, coh_last, nc_first, nc_last of the computing block
  acg_acq_pi_t              ctl;
  acg_acq_pi_t [PI_LAT-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_q <= '0;
      ii_q <= '0;
    end else if (accept) begin
      bi_q <= '0;
      ii_q <= '0;
    end else if (blk_start) begin
      if (bi_q == pf_q.coh - 8'd1) begin
        bi_q <= '0;
        ii_q <= ii_q + 16'd1;
      end else begin
        bi_q <= bi_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_start) begin
      flg_q <= {
        (bi_q == '0), (bi_q == pf_q.coh - 8'd1), (ii_q == '0), (ii_q == pf_q.noncoh - 16'd1)
      };
    end
  end

  always_comb begin
    ctl           = '0;
    ctl.valid     = comp_valid;
    ctl.j         = $bits(ctl.j)'(comp_j);
    ctl.coh_first = flg_q[3];
    ctl.coh_last  = flg_q[2];
    ctl.nc_first  = flg_q[1];
    ctl.nc_last   = flg_q[0];
    ctl.pbuf      = pf_q.pbuf;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (drop) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= {ctl_q[PI_LAT-2:0], ctl};
    end
  end

  acg_acq_bin #(
      .CFG(CFG)
  ) u_bin (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .th_load_i(blk_o),
      .th_i     (theta),
      .p_valid_i(ctl_q[SEC_LAT-1].valid),
      .p_i      (p),
      .r_o      (pi_r_o)
  );

  assign pi_o = ctl_q[PI_LAT-1];

  // ------------------------------------------------------------------------------------------
  // Pass end
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= !drop && pi_o.valid && pi_o.coh_last && pi_o.nc_last &&
          (pi_o.j == $bits(pi_o.j)'(N - 1));
    end
  end

  assign pass_done_o = done_q;

  // Assertions
`ifndef SYNTHESIS
  a_pass_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pass_valid_i && !pass_ready_o) |=> (pass_valid_i && $stable(
      pass_i
  )))
  else $error("acg_acq_dp: pass command changed before it was accepted");

  // The control offers no pass in a cycle of abort or overrun, so that no part (the code
  // feeders included) starts a dropped pass.
  a_accept_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !drop)
  else $error("acg_acq_dp: pass accepted in the cycle of an abort or overrun");

  a_blk_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_o |-> !par_q)
  else $error("acg_acq_dp: block started on parity 1");

  a_pi_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(pi_o.valid) |-> (pi_o.j == '0))
  else $error("acg_acq_dp: pi run does not start at j = 0");

  a_pi_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pi_o.valid && (pi_o.j != $bits(
      pi_o.j
  )'(N - 1)) && !drop) |=> (pi_o.valid && (pi_o.j == $past(
      pi_o.j
  ) + 1'b1)))
  else $error("acg_acq_dp: pi run shorter than N or j not counting");

  a_pi_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pi_o.valid && (pi_o.j == $bits(
      pi_o.j
  )'(N - 1))) |=> (!pi_o.valid || (pi_o.j == '0)))
  else $error("acg_acq_dp: pi run longer than N");

  a_pi_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_o.valid |-> (pi_o.j[0] == par_q))
  else $error("acg_acq_dp: pi beat j not presented on parity j mod 2");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_done_o |=> !pass_done_o)
  else $error("acg_acq_dp: pass_done longer than one cycle");

  a_ovr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_o |=> !overrun_o)
  else $error("acg_acq_dp: overrun longer than one cycle");
`endif

endmodule
