// acg_acq_pseq: pass and search sequencing of the acquisition control (acg_acq_ctl).
// Function: builds the job's search passes in order (acg_acq_pcmd; window start and carrier
//   word by recurrence), then the verification pass on vp_start_i, and issues each to the
//   datapath as soon as it is ready and the pass buffer is free: pass p uses buffer pb_base ^
//   (p mod 2), pb_base the buffer after the previous job's last search pass; with split_pbuf
//   the search of pass p - 2 must be done, otherwise every earlier search, and a pass never
//   goes into the buffer being dumped (any buffer while a dump runs with shared banks).
//   Issues the search of each pass, in order, once its last post-integrator write is done.
//   Counts passes issued, last writes done, searches started and done; keeps the reader end
//   state of the first pass. The window's secondary index is kept per code group (each group's
//   SL, SEC_START and (G N div LC) mod SL).
// Latency: a pass command S cycles after its build starts; a search command the cycle after
//   its pi_done.
// Handshakes: pass and search valid/ready with the payload held until accepted (a pass is
//   offered only while the datapath is ready); flush_i drops a command being built or held.
module acg_acq_pseq #(
    parameter  acg_pkg::acg_cfg_t CFG    = acg_pkg::ACG_CFG_MAIN,
    parameter  type               job_t  = acg_pkg::acg_acq_job_t,
    localparam int unsigned       S      = CFG.acq_sections,
    localparam int unsigned       SW     = acg_pkg::SIDX_W,
    localparam int unsigned       NCO_W  = acg_pkg::NCO_W,
    localparam int unsigned       LC_W   = 16,
    localparam int unsigned       GN_W   = ((S > 1) ? $clog2(S) : 0) + $clog2(CFG.acq_taps) + 1,
    localparam int unsigned       NW_W   = 17,
    localparam int unsigned       PASS_W = 9
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Job, its latched settings and its derived sizes (stable during the job)
    input logic job_start_i,
    input job_t job_i,
    input logic [SW-1:0] start_sidx_i,
    input logic [S-1:0][13:0] grp_l2_init_i,
    input logic [S-1:0][13:0] grp_l2_out_i,
    input logic [S-1:0][127:0] sec_code_i,
    input logic [LC_W-1:0] lc,
    input logic [31:0] ds,
    input logic [NW_W-1:0] nw,
    input logic [GN_W-1:0] gn,
    input logic [3:0] rmask,
    input logic [PASS_W-1:0] npass,
    input logic [LC_W-1:0] nmod,
    input logic [LC_W-1:0] gnmod,
    input logic [S-1:0][7:0] sl,  // per code group
    input logic [S-1:0][6:0] sstart,
    input logic [S-1:0][6:0] nq,
    input logic [S-1:0][6:0] gnq,
    input logic [NCO_W-1:0] bstep,
    // Job state
    input logic chk2_i,  // derived sizes valid
    input logic run_i,  // search passes
    input logic vrun_i,  // verification pass
    input logic active_i,  // a job runs
    input logic count_i,  // events count
    input logic flush_i,  // abort or overrun
    // Verification pass (from acg_acq_fin and the search's best entry)
    input logic vp_start_i,
    input logic [LC_W-1:0] u0_i,
    input logic [6:0] u0_sec_i,
    input logic [NCO_W-1:0] fwv_i,
    input logic [acg_pkg::ACQ_PH_W-1:0] best_phase_i,
    input logic [3:0] best_section_i,
    // Datapath
    output logic pass_valid_o,
    input logic pass_ready_i,
    output acg_acq_pkg::acg_acq_pass_t pass_o,
    input logic pass_done_i,
    input acg_acq_pkg::acg_acq_rd_end_t rd_end_i,
    input acg_acq_pkg::acg_acq_pi_t pi_i,
    input logic pi_done_i,
    // Search and map dump
    output logic srch_valid_o,
    input logic srch_ready_i,
    output acg_acq_pkg::acg_acq_srch_t srch_o,
    input logic srch_done_i,
    input logic dump_busy_i,
    input logic dump_pbuf_i,
    // Bookkeeping
    output logic pass_acc_o,
    output logic [PASS_W-1:0] srch_done_cnt_o,
    output logic srch_busy_o,
    output logic pi_empty_o,
    output logic [SW-1:0] sv_o,
    output logic [NCO_W-1:0] resv_o,
    output logic [7:0] cur_pass_o
);

  import acg_pkg::*;
  import acg_acq_pkg::*;

  localparam int unsigned N = CFG.acq_taps;
  localparam int unsigned LOG2S = (S > 1) ? $clog2(S) : 0;

  typedef logic [LC_W-1:0] ph_t;
  typedef logic [PASS_W-1:0] pcnt_t;

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_acq_pseq: invalid configuration");
  end

  // ------------------------------------------------------------------------------------------
  // Pass bookkeeping: n_iss passes issued, n_pid last writes done, n_sst searches started,
  // n_sdn searches done. Pass p uses pass buffer p mod 2.
  // ------------------------------------------------------------------------------------------
  pcnt_t             n_iss_q;
  pcnt_t             n_pid_q;
  pcnt_t             n_sst_q;
  pcnt_t             n_sdn_q;
  logic              srch_busy_q;
  logic              pass_acc;
  logic              srch_acc;
  logic              issue_ok;
  logic              pi_last;
  logic  [      1:0] pi_out_q;  // passes whose last partial correlation went out, write not done
  logic              pass0_done_q;
  logic  [   SW-1:0] sv_q;  // reader end state of the first pass
  logic  [NCO_W-1:0] resv_q;
  logic              in_pass_phase;

  assign in_pass_phase = run_i || vrun_i;
  assign pass_acc = pass_valid_o && pass_ready_i;
  assign srch_acc = srch_valid_o && srch_ready_i;
  assign pi_last = pi_i.valid && pi_i.coh_last && pi_i.nc_last && (pi_i.j == $bits(pi_i.j)'(N - 1));

  // The control counts partial-correlation cycles and the passes' last beats only.
  logic unused_pi;
  assign unused_pi = ^{pi_i.coh_first, pi_i.nc_first, pi_i.pbuf};

  // Pass buffers: pass p of a job uses buffer pb_base ^ (p mod 2), where pb_base is the buffer
  // after the previous job's last search pass. That pass's map dump may still run after its
  // job's result; the next job then computes its first pass into the other buffer.
  logic pb_base_q;
  logic pb_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_base_q <= 1'b0;
      pb_next_q <= 1'b0;
    end else begin
      if (job_start_i) begin
        pb_base_q <= pb_next_q;
      end
      if (pass_acc && run_i) begin
        pb_next_q <= !pass_o.pbuf;
      end
    end
  end

  // A pass is not issued into the pass buffer being dumped (into any buffer while a dump runs
  // when the buffers share the banks); the dump ends by itself.
  logic dump_free;

  if (split_pbuf(CFG)) begin : g_dump_split
    assign dump_free = !dump_busy_i || (pass_o.pbuf != dump_pbuf_i);
  end else begin : g_dump_shared
    logic unused_dump_pbuf;
    assign unused_dump_pbuf = dump_pbuf_i;
    assign dump_free        = !dump_busy_i;
  end

  // A held pass command is offered only in a cycle in which the datapath is ready (ready does
  // not depend on valid), so it is accepted at once and an abort or an overrun never has to
  // withdraw an offered command (the datapath requires an offered command to stay).
  // The next pass may go when its buffer is free: with split pass buffers the search of pass
  // p - 2 is done; otherwise every earlier search is done (no search overlaps a computation).
  if (split_pbuf(CFG)) begin : g_split
    assign issue_ok = ((n_iss_q < pcnt_t'(2)) || (n_sdn_q + pcnt_t'(1) >= n_iss_q)) && dump_free;
  end else begin : g_shared
    assign issue_ok = (n_sdn_q == n_iss_q) && dump_free;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_iss_q      <= '0;
      n_pid_q      <= '0;
      n_sst_q      <= '0;
      n_sdn_q      <= '0;
      srch_busy_q  <= 1'b0;
      pass0_done_q <= 1'b0;
    end else if (job_start_i) begin
      n_iss_q      <= '0;
      n_pid_q      <= '0;
      n_sst_q      <= '0;
      n_sdn_q      <= '0;
      srch_busy_q  <= 1'b0;
      pass0_done_q <= 1'b0;
    end else if (flush_i) begin
      srch_busy_q <= 1'b0;
    end else if (count_i) begin
      if (pass_acc) begin
        n_iss_q <= n_iss_q + 1'b1;
      end
      if (pi_done_i) begin
        n_pid_q <= n_pid_q + 1'b1;
      end
      if (srch_acc) begin
        n_sst_q     <= n_sst_q + 1'b1;
        srch_busy_q <= 1'b1;
      end else if (srch_done_i) begin
        n_sdn_q     <= n_sdn_q + 1'b1;
        srch_busy_q <= 1'b0;
      end
      if (pass_done_i) begin
        pass0_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_i && pass_done_i && !pass0_done_q) begin
      sv_q   <= rd_end_i.next_sidx;
      resv_q <= rd_end_i.res;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pi_out_q <= '0;
    end else if (pi_last && !pi_done_i) begin
      pi_out_q <= pi_out_q + 1'b1;
    end else if (!pi_last && pi_done_i && (pi_out_q != '0)) begin
      pi_out_q <= pi_out_q - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pass commands (acg_acq_pcmd): search passes in order, then the verification pass
  // ------------------------------------------------------------------------------------------
  logic                   pb_start;
  logic                   pb_verify;
  ph_t                    pb_ws;
  logic  [    S-1:0][6:0] pb_wss;
  logic  [   SW-1:0]      pb_sidx;
  logic  [NCO_W-1:0]      pb_res0;
  logic  [NCO_W-1:0]      pb_fw;
  logic                   pb_pbuf;
  logic  [      3:0]      pb_gbest;
  logic                   pb_ready;
  pcnt_t                  b_cnt_q;  // search passes built
  logic  [ NW_W-1:0]      b_w_q;  // window of the next search pass
  ph_t                    b_ws_q;  // its first replica sample, (PHASE_START + W) mod LC
  logic  [    S-1:0][6:0] b_wss_q;  // its secondary index, per code group
  logic  [NCO_W-1:0]      b_fw_q;  // its carrier word
  logic  [   LC_W:0]      b_ws_sum;

  assign b_ws_sum = (LC_W + 1)'(b_ws_q) + (LC_W + 1)'(gnmod);
  // Per code group g, every term below SL_g: one conditional subtraction. The sum with the
  // window start's wrap added is formed beside the one without, and the wrap selects.
  logic [S-1:0][6:0] b_wss_nowrap;
  logic [S-1:0][6:0] b_wss_wrap;

  for (genvar g = 0; g < S; g++) begin : g_wss
    logic [7:0] b_wss_sum;

    assign b_wss_sum = 8'(b_wss_q[g]) + 8'(gnq[g]);
    assign b_wss_nowrap[g] = (b_wss_sum >= sl[g]) ? 7'(b_wss_sum - sl[g]) : 7'(b_wss_sum);
    assign b_wss_wrap[g] = (b_wss_sum + 8'd1 >= sl[g]) ? 7'(b_wss_sum + 8'd1 - sl[g]) :
        7'(b_wss_sum + 8'd1);
  end

  always_comb begin
    pb_start  = 1'b0;
    pb_verify = 1'b0;
    pb_ws     = b_ws_q;
    pb_wss    = b_wss_q;
    pb_sidx   = start_sidx_i;
    pb_res0   = '0;
    pb_fw     = b_fw_q;
    pb_pbuf   = pb_base_q ^ b_cnt_q[0];
    pb_gbest  = '0;
    if (vp_start_i) begin
      pb_start  = 1'b1;
      pb_verify = 1'b1;
      pb_ws     = u0_i;
      pb_wss    = {S{u0_sec_i}};
      pb_sidx   = sv_q;
      pb_res0   = resv_q;
      pb_fw     = fwv_i;
      pb_pbuf   = pb_base_q ^ npass[0];
      pb_gbest  = best_section_i;
    end else if (run_i && pb_ready && (b_cnt_q < npass) && !pass_valid_o) begin
      pb_start = 1'b1;
    end
  end

  acg_acq_pcmd #(
      .CFG  (CFG),
      .job_t(job_t)
  ) u_pcmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .ds_i         (ds),
      .lc_i         (lc),
      .nmod_i       (nmod),
      .rmask_i      (rmask),
      .grp_l2_init_i(grp_l2_init_i),
      .grp_l2_out_i (grp_l2_out_i),
      .sec_code_i   (sec_code_i),
      .sl_i         (sl),
      .nq_i         (nq),
      .start_i      (pb_start),
      .verify_i     (pb_verify),
      .ws_i         (pb_ws),
      .wss_i        (pb_wss),
      .start_sidx_i (pb_sidx),
      .res0_i       (pb_res0),
      .fw_i         (pb_fw),
      .pbuf_i       (pb_pbuf),
      .gbest_i      (pb_gbest),
      .flush_i      (flush_i || !active_i),
      .idle_o       (pb_ready),
      .cmd_valid_o  (pass_valid_o),
      .issue_ok_i   (issue_ok && in_pass_phase && !flush_i && pass_ready_i),
      .cmd_ready_i  (pass_ready_i),
      .cmd_o        (pass_o)
  );

  // Window and carrier word of the next search pass.
  always_ff @(posedge clk_i) begin
    if (chk2_i) begin
      b_cnt_q <= '0;
      b_w_q   <= '0;
      b_ws_q  <= job_i.phase_start;
      b_wss_q <= sstart;
      b_fw_q  <= job_i.dop_centre;
    end else if (pb_start && !pb_verify) begin
      b_cnt_q <= b_cnt_q + 1'b1;
      if (b_w_q + 1'b1 == nw) begin
        b_w_q   <= '0;
        b_ws_q  <= job_i.phase_start;
        b_wss_q <= sstart;
        b_fw_q  <= b_fw_q + bstep;
      end else begin
        b_w_q <= b_w_q + 1'b1;
        b_ws_q <= (b_ws_sum >= (LC_W + 1)'(lc)) ? LC_W'(b_ws_sum - (LC_W + 1)'(lc)) :
            LC_W'(b_ws_sum);
        b_wss_q <= (b_ws_sum >= (LC_W + 1)'(lc)) ? b_wss_wrap : b_wss_nowrap;
      end
    end
  end

  logic [7:0] cur_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_pass_q <= '0;
    end else if (job_start_i) begin
      cur_pass_q <= '0;
    end else if (pass_acc) begin
      cur_pass_q <= n_iss_q[7:0];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Searches: in pass order, each once its pass's last write is done
  // ------------------------------------------------------------------------------------------
  logic [    NW_W-1:0] s_w_q;
  logic [ACQ_PH_W-1:0] s_win_q;
  logic [         7:0] s_d_q;  // Doppler pass of the next search pass
  logic                s_verify;

  assign s_verify     = (n_sst_q == npass);
  assign srch_valid_o = in_pass_phase && !srch_busy_q && (n_sst_q < n_pid_q) && !flush_i;

  always_comb begin
    srch_o             = '0;
    srch_o.pbuf        = pb_base_q ^ n_sst_q[0];
    srch_o.pass        = n_sst_q[7:0];
    srch_o.win         = s_verify ? (best_phase_i - 1'b1) : s_win_q;
    srch_o.group       = s_verify ? 3'(LOG2S) : job_i.group;
    srch_o.phase_count = (ACQ_PH_W + 1)'(job_i.phase_count);
    srch_o.verify      = s_verify;
    srch_o.first       = (n_sst_q == '0);
    srch_o.map_dump    = job_i.map_dump && !s_verify;
    srch_o.job_id      = job_i.job_id;
    srch_o.dpass       = s_d_q;
  end

  always_ff @(posedge clk_i) begin
    if (chk2_i) begin
      s_w_q   <= '0;
      s_win_q <= '0;
      s_d_q   <= '0;
    end else if (srch_acc && !s_verify) begin
      if (s_w_q + 1'b1 == nw) begin
        s_w_q   <= '0;
        s_win_q <= '0;
        s_d_q   <= s_d_q + 8'd1;
      end else begin
        s_w_q   <= s_w_q + 1'b1;
        s_win_q <= s_win_q + ACQ_PH_W'(gn);
      end
    end
  end

  assign pass_acc_o      = pass_acc;
  assign srch_done_cnt_o = n_sdn_q;
  assign srch_busy_o     = srch_busy_q;
  assign pi_empty_o      = (pi_out_q == '0) && !pi_last;
  assign sv_o            = sv_q;
  assign resv_o          = resv_q;
  assign cur_pass_o      = cur_pass_q;

  // Assertions
`ifndef SYNTHESIS
  a_pass_offer_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_valid_o |-> pass_ready_i)
  else $error("acg_acq_pseq: pass command offered while the datapath is busy");

  a_srch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      (srch_valid_o && !srch_ready_i) |=> (srch_valid_o && $stable(
      srch_o
  )))
  else $error("acg_acq_pseq: search command withdrawn or changed before it was accepted");

  a_srch_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (srch_done_i && count_i) |-> srch_busy_q)
  else $error("acg_acq_pseq: search done without a search");

  a_pi_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_done_i |-> (pi_out_q != '0))
  else $error("acg_acq_pseq: last write done without a last partial correlation");

  a_pi_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pi_out_q <= 2'd2)
  else $error("acg_acq_pseq: more than two passes in the post-integrator");

  // A search of pass buffer X never overlaps a computation into X; with shared pass buffers a
  // search never overlaps any computation. Passes n_pid .. n_iss - 1 are computing.
  if (split_pbuf(CFG)) begin : g_chk_split
    logic srch_pbuf_q;  // pass buffer of the running search

    always_ff @(posedge clk_i) begin
      if (srch_acc) begin
        srch_pbuf_q <= srch_o.pbuf;
      end
    end

    a_buffer_conflict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (active_i && srch_busy_q && (n_iss_q > n_pid_q)) |->
        ((n_iss_q == n_pid_q + 1'b1) && ((pb_base_q ^ n_pid_q[0]) != srch_pbuf_q)))
    else $error("acg_acq_pseq: a search overlaps a computation into its pass buffer");
  end else begin : g_chk_shared
    a_buffer_conflict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(active_i && srch_busy_q && (n_iss_q > n_pid_q)))
    else $error("acg_acq_pseq: a search overlaps a computation with shared pass buffers");
  end

  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_i |-> ((n_sdn_q <= n_sst_q) && (n_sst_q <= n_pid_q) && (n_pid_q <= n_iss_q)))
  else $error("acg_acq_pseq: pass bookkeeping out of order");
`endif

endmodule
