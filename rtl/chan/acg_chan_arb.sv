// acg_chan_arb: RAM port arbitration of the channel unit (core clock).
// Function: grants the state RAM's and the configuration RAM's read and write ports (and the
//   NCO shadow read, with a loader's word-5 read) each cycle to the first requester in order:
//     state read:   host (forced), loaders (oldest load first), init, propagate, host
//     state write:  init, host (forced), write-back, propagate, host
//     config read:  host (forced), loaders (oldest first), init, engine, propagate, host
//     config write: commit copy, init, host
//   The host is forced once its register access has waited HOST_WAIT_MAX cycles in all (6
//   with two or more lanes, 3 with one; INIT cycles not counted). A host read of a word that
//   a writer requests in the same cycle waits one cycle. The engine's reads take the
//   configuration read port only when no loader asks for it, so they never delay a load.
//   The initialization sequencer's reads (START, UPDATE outside RUN) take the read ports
//   that the loads leave, and its configuration writes those the commit copies leave, so an
//   INIT never delays a load; INIT is longer by the cycles the loads take from it.
// Latency: combinational grants; the host wait count and the load age are registered.
// Handshakes: request/grant per requester (a grant only with its request, in the same cycle);
//   commit copies and initialization state writes are always granted.
module acg_chan_arb #(
    parameter  acg_pkg::acg_cfg_t CFG  = acg_pkg::ACG_CFG_MAIN,
    localparam int unsigned       NCH  = CFG.num_chan,
    localparam int unsigned       NL   = CFG.num_lanes,
    localparam int unsigned       IDXW = (NCH > 1) ? $clog2(NCH) : 1,
    localparam int unsigned       BW   = acg_pkg::CTX_BEAT_W,
    localparam int unsigned       SAW  = IDXW + 3,
    localparam int unsigned       CAW  = IDXW + 4
) (
    // Clock and reset
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Initialization sequencer (first on the state write port, behind the loads on the read
    // ports and behind the commit copies on the configuration write port)
    input  logic                     in_st_rd_req_i,
    input  logic [ SAW-1:0]          in_st_rd_addr_i,
    output logic                     in_st_rd_gnt_o,
    input  logic                     in_st_wr_req_i,
    input  logic [ SAW-1:0]          in_st_wr_addr_i,
    input  logic [  BW-1:0]          in_st_wr_data_i,
    input  logic                     in_cf_rd_req_i,
    input  logic [ CAW-1:0]          in_cf_rd_addr_i,
    output logic                     in_cf_rd_gnt_o,
    input  logic                     in_cf_wr_req_i,
    input  logic [ CAW-1:0]          in_cf_wr_addr_i,
    input  logic [  BW-1:0]          in_cf_wr_data_i,
    output logic                     in_cf_wr_gnt_o,
    input  logic                     init_busy_i,
    // Host access
    input  logic                     h_busy_i,
    input  logic                     h_st_rd_req_i,
    input  logic [ SAW-1:0]          h_st_rd_addr_i,
    output logic                     h_st_rd_gnt_o,
    input  logic                     h_st_wr_req_i,
    input  logic [ SAW-1:0]          h_st_wr_addr_i,
    input  logic [  BW-1:0]          h_st_wr_data_i,
    output logic                     h_st_wr_gnt_o,
    input  logic                     h_cf_rd_req_i,
    input  logic [ CAW-1:0]          h_cf_rd_addr_i,
    output logic                     h_cf_rd_gnt_o,
    input  logic                     h_cf_wr_req_i,
    input  logic [ CAW-1:0]          h_cf_wr_addr_i,
    input  logic [  BW-1:0]          h_cf_wr_data_i,
    output logic                     h_cf_wr_gnt_o,
    // Context loaders (load accepted, reads, commit copy writes)
    input  logic [  NL-1:0]          ld_acc_i,
    input  logic [  NL-1:0]          ld_st_req_i,
    input  logic [  NL-1:0][SAW-1:0] ld_st_addr_i,
    output logic [  NL-1:0]          ld_st_gnt_o,
    input  logic [  NL-1:0]          ld_cf_req_i,
    input  logic [  NL-1:0][CAW-1:0] ld_cf_addr_i,
    input  logic [  NL-1:0]          ld_cf_nco_i,
    output logic [  NL-1:0]          ld_cf_gnt_o,
    input  logic [  NL-1:0]          ld_cw_req_i,
    input  logic [  NL-1:0][CAW-1:0] ld_cw_addr_i,
    input  logic [  NL-1:0][ BW-1:0] ld_cw_data_i,
    // Write-back
    input  logic                     wb_wr_req_i,
    input  logic [ SAW-1:0]          wb_wr_addr_i,
    input  logic [  BW-1:0]          wb_wr_data_i,
    output logic                     wb_wr_gnt_o,
    // Engine configuration reads
    input  logic                     er_req_i,
    input  logic [ CAW-1:0]          er_addr_i,
    output logic                     er_gnt_o,
    // Propagation
    input  logic                     pr_st_rd_req_i,
    input  logic [ SAW-1:0]          pr_st_rd_addr_i,
    output logic                     pr_st_rd_gnt_o,
    input  logic                     pr_cf_rd_req_i,
    input  logic [ CAW-1:0]          pr_cf_rd_addr_i,
    output logic                     pr_cf_rd_gnt_o,
    input  logic                     pr_wr_req_i,
    input  logic                     pr_wr_pend_i,
    input  logic [ SAW-1:0]          pr_wr_addr_i,
    input  logic [  BW-1:0]          pr_wr_data_i,
    output logic                     pr_wr_gnt_o,
    // State RAM ports
    output logic                     st_rd_en_o,
    output logic [ SAW-1:0]          st_rd_addr_o,
    output logic                     st_wr_en_o,
    output logic [ SAW-1:0]          st_wr_addr_o,
    output logic [  BW-1:0]          st_wr_data_o,
    // Configuration RAM ports (the NCO shadow is read with a loader's word-5 read)
    output logic                     cf_rd_en_o,
    output logic [ CAW-1:0]          cf_rd_addr_o,
    output logic                     cf_wr_en_o,
    output logic [ CAW-1:0]          cf_wr_addr_o,
    output logic [  BW-1:0]          cf_wr_data_o,
    output logic                     nco_rd_en_o,
    output logic [IDXW-1:0]          nco_rd_addr_o
);

  // Host waiting cycles per register access (outside INIT) before it goes ahead of the loads.
  // One lane: a load alone has slack for a host read every fourth cycle.
  localparam int unsigned HOST_WAIT_MAX = (NL > 1) ? 6 : 3;
  localparam int unsigned HWW = $clog2(HOST_WAIT_MAX + 1);

  if (!acg_pkg::cfg_ok(CFG)) begin : g_cfg_check
    $error("acg_chan_arb: invalid configuration");
  end

  logic [HWW-1:0]         h_wait_q;
  logic                   h_waiting;
  logic                   h_force;
  logic [ NL-1:0][NL-1:0] older;
  logic [ NL-1:0]         st_first;
  logic [ NL-1:0]         cf_first;
  logic                   h_st_rd_ok;
  logic                   h_st_rd_hit;
  logic                   h_cf_rd_ok;
  logic                   h_cf_rd_hit;
  logic                   ld_cf_any;

  // ------------------------------------------------------------------------------------------
  // Host priority. A host RAM access takes a port that no load (or engine read) asks for; it
  // goes ahead of them only once its register access has waited HOST_WAIT_MAX cycles in all
  // (the count restarts with every access and stops during INIT). Taking a port from a load
  // delays that load and the younger ones by at most a cycle, and the host does so only after
  // HOST_WAIT_MAX waiting cycles of an access; a load's bound then holds with the other lane's
  // load and the host interleaved. The host waits at most HOST_WAIT_MAX cycles plus INIT, plus
  // a cycle per word read while that word is written (and commit copies, for a shadow write).
  // ------------------------------------------------------------------------------------------
  assign h_waiting = (h_st_rd_req_i && !h_st_rd_gnt_o) || (h_st_wr_req_i && !h_st_wr_gnt_o) ||
      (h_cf_rd_req_i && !h_cf_rd_gnt_o) || (h_cf_wr_req_i && !h_cf_wr_gnt_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_wait_q <= '0;
    end else if (!h_busy_i) begin
      h_wait_q <= '0;
    end else if (h_waiting && !init_busy_i && !h_force) begin
      h_wait_q <= h_wait_q + HWW'(1);
    end
  end

  assign h_force = (h_wait_q == HWW'(HOST_WAIT_MAX));

  // ------------------------------------------------------------------------------------------
  // Load age: older[k][l] when loader k accepted its current load before loader l (the lower
  // index on the same cycle). Every acceptance of l sets both bits of each pair with l, so the
  // relation is a strict order among the loaders with a load in progress.
  // ------------------------------------------------------------------------------------------
  // One loader has no load age to keep: its acceptance is not needed.
  if (NL == 1) begin : g_one_lane
    logic unused_ld_acc;
    assign unused_ld_acc = ^ld_acc_i;
  end

  for (genvar k = 0; k < NL; k++) begin : g_age_row
    for (genvar l = 0; l < NL; l++) begin : g_age_col
      if (k == l) begin : g_diag
        assign older[k][l] = 1'b0;
      end else begin : g_pair
        logic older_q;
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            older_q <= 1'b0;
          end else if (ld_acc_i[k] && ld_acc_i[l]) begin
            older_q <= (k < l);
          end else if (ld_acc_i[l]) begin
            older_q <= 1'b1;
          end else if (ld_acc_i[k]) begin
            older_q <= 1'b0;
          end
        end
        assign older[k][l] = older_q;
      end
    end
  end

  // Oldest load first: a loader wins a read port when no older load asks for the same port.
  // The younger load then reads its other phase in parallel on the other port (state beats
  // against configuration beats), so two loads overlap instead of alternating beat by beat.
  always_comb begin
    st_first = ld_st_req_i;
    cf_first = ld_cf_req_i;
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned k = 0; k < NL; k++) begin
        if (older[k][l] && ld_st_req_i[k]) begin
          st_first[l] = 1'b0;
        end
        if (older[k][l] && ld_cf_req_i[k]) begin
          cf_first[l] = 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // State RAM write port: init, forced host, write-back, propagate, host
  // ------------------------------------------------------------------------------------------
  always_comb begin
    wb_wr_gnt_o   = 1'b0;
    h_st_wr_gnt_o = 1'b0;
    pr_wr_gnt_o   = 1'b0;
    st_wr_en_o    = 1'b0;
    st_wr_addr_o  = in_st_wr_addr_i;
    st_wr_data_o  = in_st_wr_data_i;
    if (in_st_wr_req_i) begin
      st_wr_en_o = 1'b1;
    end else if (h_st_wr_req_i && (h_force || (!wb_wr_req_i && !pr_wr_req_i))) begin
      st_wr_en_o    = 1'b1;
      h_st_wr_gnt_o = 1'b1;
      st_wr_addr_o  = h_st_wr_addr_i;
      st_wr_data_o  = h_st_wr_data_i;
    end else if (wb_wr_req_i) begin
      st_wr_en_o   = 1'b1;
      wb_wr_gnt_o  = 1'b1;
      st_wr_addr_o = wb_wr_addr_i;
      st_wr_data_o = wb_wr_data_i;
    end else if (pr_wr_req_i) begin
      st_wr_en_o   = 1'b1;
      pr_wr_gnt_o  = 1'b1;
      st_wr_addr_o = pr_wr_addr_i;
      st_wr_data_o = pr_wr_data_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // State RAM read port: forced host, loaders (oldest first), init, propagate, host
  // ------------------------------------------------------------------------------------------
  // As on the configuration read port, the host read's address is compared per write source,
  // not after the write-port multiplexer: a writer that loses the write port in that cycle
  // also holds the read back (one cycle, never an early read). Every source is a register
  // (the write-back beats are held in acg_chan_wb), so no input port reaches the read address;
  // the propagation write is taken before its channel check (pr_wr_pend_i, a superset).
  assign h_st_rd_hit = (in_st_wr_req_i && (in_st_wr_addr_i == h_st_rd_addr_i)) ||
      (wb_wr_req_i && (wb_wr_addr_i == h_st_rd_addr_i)) ||
      (pr_wr_pend_i && (pr_wr_addr_i == h_st_rd_addr_i));
  assign h_st_rd_ok = h_st_rd_req_i && !h_st_rd_hit;

  always_comb begin
    ld_st_gnt_o    = '0;
    in_st_rd_gnt_o = 1'b0;
    h_st_rd_gnt_o  = 1'b0;
    pr_st_rd_gnt_o = 1'b0;
    st_rd_en_o     = 1'b0;
    st_rd_addr_o   = in_st_rd_addr_i;
    if (h_st_rd_ok &&
        (h_force || ((ld_st_req_i == '0) && !in_st_rd_req_i && !pr_st_rd_req_i))) begin
      st_rd_en_o    = 1'b1;
      h_st_rd_gnt_o = 1'b1;
      st_rd_addr_o  = h_st_rd_addr_i;
    end else if (ld_st_req_i != '0) begin
      st_rd_en_o  = 1'b1;
      ld_st_gnt_o = st_first;
      for (int unsigned l = 0; l < NL; l++) begin
        if (st_first[l]) begin
          st_rd_addr_o = ld_st_addr_i[l];
        end
      end
    end else if (in_st_rd_req_i) begin
      st_rd_en_o     = 1'b1;
      in_st_rd_gnt_o = 1'b1;
    end else if (pr_st_rd_req_i) begin
      st_rd_en_o     = 1'b1;
      pr_st_rd_gnt_o = 1'b1;
      st_rd_addr_o   = pr_st_rd_addr_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Configuration RAM write port: commit copy (never waits), init, host
  // ------------------------------------------------------------------------------------------
  always_comb begin
    in_cf_wr_gnt_o = 1'b0;
    h_cf_wr_gnt_o  = 1'b0;
    cf_wr_en_o     = 1'b0;
    cf_wr_addr_o   = in_cf_wr_addr_i;
    cf_wr_data_o   = in_cf_wr_data_i;
    if (ld_cw_req_i != '0) begin
      cf_wr_en_o = 1'b1;
      for (int unsigned l = 0; l < NL; l++) begin
        if (ld_cw_req_i[l]) begin
          cf_wr_addr_o = ld_cw_addr_i[l];
          cf_wr_data_o = ld_cw_data_i[l];
        end
      end
    end else if (in_cf_wr_req_i) begin
      cf_wr_en_o     = 1'b1;
      in_cf_wr_gnt_o = 1'b1;
    end else if (h_cf_wr_req_i) begin
      cf_wr_en_o    = 1'b1;
      h_cf_wr_gnt_o = 1'b1;
      cf_wr_addr_o  = h_cf_wr_addr_i;
      cf_wr_data_o  = h_cf_wr_data_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Configuration RAM read port: forced host, loaders (oldest first), init, engine,
  // propagate, host. The NCO shadow is read with a loader's word-5 read.
  // ------------------------------------------------------------------------------------------
  // A host read waits while a writer of the same cycle requests its address. The address is
  // compared per write source, not after the write-port multiplexer, whose output fans out to
  // every macro tile: a writer that loses the write port in that cycle also holds the read
  // back (one cycle, never an early read). The host's own write is never requested together
  // with its read.
  always_comb begin
    h_cf_rd_hit = in_cf_wr_req_i && (in_cf_wr_addr_i == h_cf_rd_addr_i);
    for (int unsigned l = 0; l < NL; l++) begin
      if (ld_cw_req_i[l] && (ld_cw_addr_i[l] == h_cf_rd_addr_i)) begin
        h_cf_rd_hit = 1'b1;
      end
    end
  end

  assign h_cf_rd_ok = h_cf_rd_req_i && !h_cf_rd_hit;
  assign ld_cf_any  = (ld_cf_req_i != '0);

  // Loads (with their commit reads) go ahead of the initialization's and the engine's reads:
  // those take the port only in a cycle in which no loader asks for it, so they never add a
  // cycle to a load.
  always_comb begin
    ld_cf_gnt_o    = '0;
    in_cf_rd_gnt_o = 1'b0;
    er_gnt_o       = 1'b0;
    h_cf_rd_gnt_o  = 1'b0;
    pr_cf_rd_gnt_o = 1'b0;
    cf_rd_en_o     = 1'b0;
    cf_rd_addr_o   = in_cf_rd_addr_i;
    nco_rd_en_o    = 1'b0;
    nco_rd_addr_o  = '0;
    if (h_cf_rd_ok &&
        (h_force || (!ld_cf_any && !in_cf_rd_req_i && !er_req_i && !pr_cf_rd_req_i))) begin
      cf_rd_en_o    = 1'b1;
      h_cf_rd_gnt_o = 1'b1;
      cf_rd_addr_o  = h_cf_rd_addr_i;
    end else if (ld_cf_any) begin
      cf_rd_en_o  = 1'b1;
      ld_cf_gnt_o = cf_first;
      for (int unsigned l = 0; l < NL; l++) begin
        if (cf_first[l]) begin
          cf_rd_addr_o  = ld_cf_addr_i[l];
          nco_rd_en_o   = ld_cf_nco_i[l];
          nco_rd_addr_o = ld_cf_addr_i[l][3+:IDXW];
        end
      end
    end else if (in_cf_rd_req_i) begin
      cf_rd_en_o     = 1'b1;
      in_cf_rd_gnt_o = 1'b1;
    end else if (er_req_i) begin
      cf_rd_en_o   = 1'b1;
      er_gnt_o     = 1'b1;
      cf_rd_addr_o = er_addr_i;
    end else if (pr_cf_rd_req_i) begin
      cf_rd_en_o     = 1'b1;
      pr_cf_rd_gnt_o = 1'b1;
      cf_rd_addr_o   = pr_cf_rd_addr_i;
    end
  end


  // Assertions
`ifndef SYNTHESIS
  a_copy_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ld_cw_req_i))
  else $error("acg_chan_arb: two commit copy writes in one cycle");

  // The initialization's reads and configuration writes wait only for the loads, their
  // commit copies and a forced host access; a load's read waits only for a forced host.
  a_init_rd_behind_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((in_st_rd_req_i && !in_st_rd_gnt_o) -> ((ld_st_gnt_o != '0) || h_st_rd_gnt_o)) &&
      ((in_cf_rd_req_i && !in_cf_rd_gnt_o) -> ((ld_cf_gnt_o != '0) || h_cf_rd_gnt_o)))
  else $error("acg_chan_arb: initialization read waited without a load or forced host read");

  a_init_wr_behind_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (in_cf_wr_req_i && !in_cf_wr_gnt_o) |-> (ld_cw_req_i != '0))
  else $error("acg_chan_arb: initialization write waited without a commit copy");

  a_ld_rd_not_behind_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (((ld_st_req_i != '0) && !h_force) -> (ld_st_gnt_o != '0)) &&
      ((ld_cf_any && !h_force) -> (ld_cf_gnt_o != '0)))
  else $error("acg_chan_arb: a load read waited without a forced host access");

  a_cf_rd_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {in_cf_rd_gnt_o, h_cf_rd_gnt_o, ld_cf_gnt_o, er_gnt_o, pr_cf_rd_gnt_o}
  ))
  else $error("acg_chan_arb: configuration read port granted twice");

  a_er_behind_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) er_gnt_o |-> !ld_cf_any)
  else $error("acg_chan_arb: engine read granted ahead of a load");

  a_pr_wr_pend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pr_wr_req_i |-> pr_wr_pend_i)
  else $error("acg_chan_arb: propagation write requested without its pending flag");

  a_ld_st_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ld_st_gnt_o))
  else $error("acg_chan_arb: state read grant not one-hot");

  a_ld_cf_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ld_cf_gnt_o))
  else $error("acg_chan_arb: configuration read grant to two loaders");

  // A waiting host access is served within 8 cycles outside initialization.
  logic [3:0] h_wait_cnt_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_wait_cnt_q <= '0;
    end else if (((h_st_rd_req_i && !h_st_rd_gnt_o) || (h_st_wr_req_i && !h_st_wr_gnt_o) ||
                  (h_cf_rd_req_i && !h_cf_rd_gnt_o) || (h_cf_wr_req_i && !h_cf_wr_gnt_o)) &&
                 !init_busy_i) begin
      h_wait_cnt_q <= h_wait_cnt_q + 4'd1;
    end else begin
      h_wait_cnt_q <= '0;
    end
  end

  a_host_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_wait_cnt_q < 4'd8)
  else $error("acg_chan_arb: host RAM access waited 8 cycles");

  // Per register access, outside INIT: at most HOST_WAIT_MAX waiting cycles on the read ports
  // and the state write port, plus one per word read while a write to the same word goes on.
  logic [3:0] h_acc_wait_q;
  logic       h_rd_st_wr_wait;
  assign h_rd_st_wr_wait = (h_st_rd_req_i && !h_st_rd_gnt_o) ||
      (h_st_wr_req_i && !h_st_wr_gnt_o) || (h_cf_rd_req_i && !h_cf_rd_gnt_o);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_acc_wait_q <= '0;
    end else if (!h_busy_i) begin
      h_acc_wait_q <= '0;
    end else if (h_rd_st_wr_wait && !init_busy_i && (h_acc_wait_q != 4'hF)) begin
      h_acc_wait_q <= h_acc_wait_q + 4'd1;
    end
  end

  a_host_access_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_acc_wait_q <= 4'(HOST_WAIT_MAX + 2))
  else $error("acg_chan_arb: host register access waited more than its bound");
`endif

endmodule
